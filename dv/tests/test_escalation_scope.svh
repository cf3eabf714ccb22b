// Escalation beyond the front where a head waits, at the minimum age threshold: a head escalated
// at a row-buffer front against a next owner of its link VC, and a head escalated at its input
// against the packet that holds the row-buffer slots it needs
`include "age_path_helpers.svh"

localparam int ScopeWarmUp = 400;
localparam int ScopeLimit = 20_000;

// Loaders send class 1, so a class-3 packet gets 1/129 of the output. At the input, class 0
// (the measured head) has a small weight and class 2 a smaller one, so that a class-0 flow of
// the same input leaves class 0 without deficit while a class-2 head waits.
localparam int ScopeWeight[NUM_SCLASSES] = '{4, 128, 2, 1};

// The next owner's partner sends its body at 10% of the link. It does not slow the next owner's
// head, which is all that makes it the next owner, but it makes any wait behind it obvious.
localparam int ScopeSlowInject = 10;
localparam int ScopeNextOwnerDelay = 300;

// The younger blocking packet is queued this long after the measured head, so that without a
// lift the head would wait this much past its own threshold
localparam int ScopeBlockerDelay = 300;
localparam int ScopeBlockerLength = 8;

// Draw the output, then inputs in rows of their own or in one named row
function automatic int scope_row_port(input int row, input int taken[$]);
  int port;
  bit clash;
  int free;
  free = 0;
  for (int c = 0; c < TILE_COLS; c++) if (!((row * TILE_COLS + c) inside {taken})) free++;
  if (free == 0) begin
    max_errors = 1;
    sb_error($sformatf("no port left in row %0d", row));
    return 0;
  end
  do begin
    port = row * TILE_COLS + rand_range(0, TILE_COLS - 1);
    clash = 1'b0;
    foreach (taken[i]) if (taken[i] == port) clash = 1'b1;
  end while (clash);
  return port;
endfunction

function automatic int scope_column_port(input int column, input int taken[$],
                                         input int rows_out[$]);
  int port;
  bit clash;
  int free;
  free = 0;
  for (int r = 0; r < TILE_ROWS; r++) begin
    if (!((r * TILE_COLS + column) inside {taken}) && !(r inside {rows_out})) free++;
  end
  if (free == 0) begin
    max_errors = 1;
    sb_error($sformatf("no port left in column %0d outside the rows taken", column));
    return 0;
  end
  do begin
    port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + column;
    clash = 1'b0;
    foreach (taken[i]) if (taken[i] == port) clash = 1'b1;
    foreach (rows_out[i]) if (rows_out[i] == port / TILE_COLS) clash = 1'b1;
  end while (clash);
  return port;
endfunction

function automatic int scope_sized_packet(input int port, input int vc, input int sclass,
                                          input int dst, input int length);
  int id;
  id = pkt_create(port, vc, hdr_make(terminal_address(dst), terminal_address(port), length,
                                     vc / NUM_LEVELS, sclass));
  if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != dst || pkt_exp_vc[id] != vc) begin
    max_errors = 1;
    sb_error($sformatf("model does not deliver %s to port %0d vc %0d", pkt_text(id), dst, vc));
  end
  return id;
endfunction

task automatic scope_head_report(input string name, input int head);
  $display("%s: head %0d arrived at %0d, left at %0d, waited %0d cycles from its input-queue front",
           name, head, pkt_head_cycle[head], pkt_out_head_cycle[head], age_head_wait_of(head));
  tb_figure({name, "_head_wait_from_front"}, real'(age_head_wait_of(head)),
            "<=", real'(AGE_THRESHOLD_MIN + 64));
endtask

// Row-buffer front. Owner B and head H are row-mates, so H waits at its row-buffer front for
// the column VC that B holds while B trickles out at 1/129. N, from another row, arrives later
// and becomes the next owner of link VC 0 behind B. When H escalates it lifts B, and it must
// then take the link VC ahead of N, although H reaches its column-buffer front only after B's
// tail has left and N was chosen.
task automatic test_escalation_row_front();
  string name;
  int taken[$];
  int rows[$];
  int senders[$];
  int output_port;
  int row;
  int owner_port;
  int head_port;
  int next_port;
  int loader[2];
  int owner;
  int head;
  int next_owner;
  bit order_broken;

  name = "escalation_row_front";
  hs_class_weights(ScopeWeight);
  age_wait_start(AGE_THRESHOLD_MIN);
  output_port = age_draw(taken, rows);
  taken.push_back(output_port);
  rows.push_back(output_port / TILE_COLS);
  owner_port = age_draw(taken, rows);
  taken.push_back(owner_port);
  row = owner_port / TILE_COLS;
  rows.push_back(row);
  head_port = scope_row_port(row, taken);
  taken.push_back(head_port);
  next_port = age_draw(taken, rows);
  taken.push_back(next_port);
  rows.push_back(next_port / TILE_COLS);
  for (int k = 0; k < 2; k++) begin
    loader[k] = age_draw(taken, rows);
    taken.push_back(loader[k]);
  end
  senders = '{owner_port, head_port, next_port, loader[0], loader[1]};
  age_fabric(senders);
  $display("%s", $sformatf({"%s: output %0d, owner from %0d, head from its row-mate %0d, next ",
                            "owner from %0d, loaders %0d %0d"}, name, output_port, owner_port,
                           head_port, next_port, loader[0], loader[1]));

  age_flow_add(loader[0], 1, 1, output_port);
  age_flow_add(loader[1], 2, 1, output_port);
  age_flows_start();
  tb_wait(ScopeWarmUp);

  owner = age_packet(owner_port, 0, 3, output_port);
  sb_queue_packet(owner);
  age_wait_head_out(owner, ScopeLimit, name);
  head = scope_sized_packet(head_port, 0, 0, output_port, ScopeBlockerLength);
  sb_queue_packet(head);
  tb_wait(ScopeNextOwnerDelay);

  @(negedge clk);
  bfm_inject_rate[next_port] = ScopeSlowInject;
  next_owner = age_packet(next_port, 0, 3, output_port);
  sb_queue_packet(next_owner);

  age_wait_head_out(head, ScopeLimit, name);
  age_wait_head_out(next_owner, ScopeLimit, name);
  scope_head_report(name, head);
  $display("%s: owner's tail left at %0d, next owner's head arrived at %0d and left at %0d", name,
           pkt_out_end_cycle[owner],
           pkt_head_cycle[next_owner], pkt_out_head_cycle[next_owner]);
  order_broken = pkt_out_head_cycle[next_owner] < pkt_out_head_cycle[head];

  @(negedge clk);
  bfm_inject_rate[next_port] = 100;
  age_flows_stop();
  tb_drain(ScopeLimit);
  age_check(name);
  if (order_broken) begin
    age_end_checks_then_fail($sformatf("%s: the next owner took link VC 0 before the escalated head",
                                       name));
  end
endtask

// Input. Owner X and the measured input are row-mates. X holds the column VC toward the output
// and trickles out at 1/129. At the measured input, P holds the (column, VC 0) pair while its
// own output grants nothing, H (class 0) waits behind it, and W (class 2, younger) arrives
// later. A class-0 flow of the same input leaves class 0 without deficit, so the pair picks W
// when P's output grants again. W waits at its row-buffer front for X's column VC with all its
// flits there, and H then waits at the input for row-buffer slots that W holds. H escalates
// before W does, and it must lift W, and with W the holder of the column VC.
task automatic test_escalation_row_slots();
  string name;
  int taken[$];
  int rows[$];
  int senders[$];
  int output_port;
  int row;
  int column;
  int owner_port;
  int input_port;
  int pause_output;
  int free_output;
  int flow_output;
  int loader[2];
  int owner;
  int pause;
  int head;
  int blocker;
  int warm_port;
  int waited;
  int any_row[$];

  name = "escalation_row_slots";
  hs_class_weights(ScopeWeight);
  output_port = age_draw(taken, rows);
  taken.push_back(output_port);
  rows.push_back(output_port / TILE_COLS);
  column = output_port % TILE_COLS;
  owner_port = age_draw(taken, rows);
  taken.push_back(owner_port);
  row = owner_port / TILE_COLS;
  rows.push_back(row);
  input_port = scope_row_port(row, taken);
  taken.push_back(input_port);

  // P and H go to other outputs of the output's column, the class-0 flow to another column
  pause_output = scope_column_port(column, taken, rows);
  taken.push_back(pause_output);
  rows.push_back(pause_output / TILE_COLS);
  free_output = scope_column_port(column, taken, rows);
  taken.push_back(free_output);
  rows.push_back(free_output / TILE_COLS);
  do flow_output = age_draw(taken, any_row);
  while (flow_output % TILE_COLS == column);
  taken.push_back(flow_output);
  for (int k = 0; k < 2; k++) begin
    loader[k] = age_draw(taken, rows);
    taken.push_back(loader[k]);
  end
  warm_port = draw_free_port(taken);
  taken.push_back(warm_port);
  senders = '{owner_port, input_port, loader[0], loader[1]};
  age_fabric(senders);
  $display("%s", $sformatf({"%s: output %0d, owner from %0d, input %0d (pause to %0d, head to ",
                            "%0d, class-0 flow to %0d), loaders %0d %0d"}, name, output_port,
                           owner_port, input_port, pause_output, free_output, flow_output,
                           loader[0], loader[1]));

  // The pause output uses up its VC-0 credits and grants no more until W is in
  bfm_set_allotment(pause_output, 0, 0);
  sb_queue_packet(scope_sized_packet(warm_port, 0, 0, pause_output, DS_ALLOTMENT_RESET));
  tb_drain(ScopeLimit);

  age_wait_start(AGE_THRESHOLD_MIN);
  age_flow_add(loader[0], 1, 1, output_port);
  age_flow_add(loader[1], 2, 1, output_port);
  age_flow_add(input_port, 1, 0, flow_output);
  age_flows_start();
  tb_wait(ScopeWarmUp);

  owner = age_packet(owner_port, 0, 3, output_port);
  sb_queue_packet(owner);
  age_wait_head_out(owner, ScopeLimit, name);

  // P goes in whole and holds the pair, then H queues behind it
  pause = scope_sized_packet(input_port, 0, 3, pause_output, MAX_PKT_LEN);
  sb_queue_packet(pause);
  waited = 0;
  while (pkt_flits_sent[pause] < MAX_PKT_LEN && waited++ < ScopeLimit) @(posedge clk);
  head = scope_sized_packet(input_port, 0, 0, free_output, 1);
  sb_queue_packet(head);
  tb_wait(ScopeBlockerDelay);

  // W arrives while P still holds the pair, and P's output grants again once W is in
  blocker = scope_sized_packet(input_port, 0, 2, output_port, ScopeBlockerLength);
  sb_queue_packet(blocker);
  waited = 0;
  while (pkt_flits_sent[blocker] < ScopeBlockerLength && waited++ < ScopeLimit) @(posedge clk);
  tb_wait(16);
  bfm_set_allotment(pause_output, 0, DS_ALLOTMENT_RESET);

  age_wait_head_out(head, ScopeLimit, name);
  age_wait_head_out(blocker, ScopeLimit, name);
  scope_head_report(name, head);
  $display("%s: P's head left at %0d, W arrived at %0d and its head left at %0d", name,
           pkt_out_head_cycle[pause], pkt_head_cycle[blocker], pkt_out_head_cycle[blocker]);

  // H leaves first where the pair picked H ahead of W, and then nothing held it
  if (pkt_out_head_cycle[head] < pkt_out_head_cycle[blocker]) begin
    age_flows_stop();
    tb_drain(ScopeLimit);
    tb_fail($sformatf("%s: the pair picked H before W, so H never waited for W's slots", name));
    return;
  end

  age_flows_stop();
  tb_drain(ScopeLimit);
  age_check(name);
endtask
