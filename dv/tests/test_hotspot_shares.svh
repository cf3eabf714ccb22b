// Hotspots whose senders differ in row population, arrival level, packet length and VC count;
// every input must still get an equal share of the output
`include "hotspot_helpers.svh"

// A sender on a local port, which takes every arrival level; the terminal exit keeps it
function automatic void hs_local_sender(input int port, input int vc);
  m_role[port] = 2'(ROLE_LOCAL);
  hs_vc[port] = vc;
endfunction

// A random port of a row that sends, or -1
function automatic int hs_row_sender(input int row);
  int ports[$];
  for (int col = 0; col < TILE_COLS; col++) begin
    if (hs_sender[row * TILE_COLS + col]) ports.push_back(row * TILE_COLS + col);
  end
  if (ports.size() == 0) return -1;
  return ports[rand_range(0, ports.size() - 1)];
endfunction

// A row other than the output's
function automatic int hs_other_row();
  int row;
  do row = rand_range(0, TILE_ROWS - 1);
  while (row == hs_output / TILE_COLS);
  return row;
endfunction

// Rows of 1 to TILE_COLS senders in random order, each sender on a random arrival level
task automatic test_hotspot_row_sizes();
  int population[TILE_ROWS];
  int output_row;
  int other;
  int swap;
  int ports[$];
  int pick;
  string levels;

  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  output_row = hs_output / TILE_COLS;
  for (int row = 0; row < TILE_ROWS; row++) population[row] = row % TILE_COLS + 1;
  for (int row = TILE_ROWS - 1; row > 0; row--) begin
    other = rand_range(0, row);
    swap = population[row];
    population[row] = population[other];
    population[other] = swap;
  end

  // The output's own port does not send, so its row cannot hold a full row of senders
  if (population[output_row] == TILE_COLS) begin
    other = hs_other_row();
    population[output_row] = population[other];
    population[other] = TILE_COLS;
  end

  for (int row = 0; row < TILE_ROWS; row++) begin
    ports.delete();
    for (int col = 0; col < TILE_COLS; col++) begin
      hs_sender[row * TILE_COLS + col] = 1'b0;
      if (row * TILE_COLS + col != hs_output) ports.push_back(row * TILE_COLS + col);
    end
    levels = "";
    for (int n = 0; n < population[row]; n++) begin
      pick = rand_range(0, ports.size() - 1);
      hs_sender[ports[pick]] = 1'b1;
      hs_local_sender(ports[pick], rand_range(0, NUM_LEVELS - 1));
      levels = {levels, $sformatf(" %0d:L%0d", ports[pick], hs_vc[ports[pick]])};
      ports.delete(pick);
    end
    $display("hotspot_row_sizes: row %0d, %0d senders:%s", row, population[row], levels);
  end
  cfg_roles_write();

  // The scale follows the fan-in, as software programs it for a hotspot of this many inputs
  cfg_vtime_scale(hs_senders());
  $display("hotspot_row_sizes: %0d inputs to output %0d, VTIME_SCALE %0d", hs_senders(),
           hs_output, hs_senders());
  hs_run("hotspot_row_sizes");
  hs_check_inputs("hotspot_row_sizes");
  hs_finish();
endtask

// Every packet is 1 or 33 flits at random, so inputs differ in flits per packet sent
task automatic test_hotspot_mixed_lengths();
  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  hs_length = '{1, MAX_PKT_LEN};
  $display("hotspot_mixed_lengths: %0d inputs to output %0d, packets of 1 and %0d flits",
           hs_senders(), hs_output, MAX_PKT_LEN);
  hs_run("hotspot_mixed_lengths");
  hs_check_inputs("hotspot_mixed_lengths");
  hs_finish();
endtask

// One row sends only 33-flit packets, every other input only 1-flit packets
task automatic test_hotspot_long_row();
  int long_row;

  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  hs_length = '{1, 1};
  long_row = hs_other_row();
  for (int col = 0; col < TILE_COLS; col++) begin
    hs_port_length[long_row * TILE_COLS + col] = '{MAX_PKT_LEN, MAX_PKT_LEN};
  end
  $display("hotspot_long_row: %0d inputs to output %0d, %0d-flit packets from row %0d, 1 elsewhere",
           hs_senders(), hs_output, MAX_PKT_LEN, long_row);
  hs_run("hotspot_long_row");
  hs_check_inputs("hotspot_long_row");
  hs_finish();
endtask

// Half the inputs send on two arrival VCs at once, the others on one
task automatic test_hotspot_two_vcs();
  int second;
  int ports[$];
  int pick;
  int doubled;

  // The reduced build has one level per message class, so its second VC is the other class
  second = (NUM_LEVELS > 1) ? NUM_LEVELS - 1 : NUM_LEVELS;
  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!hs_sender[p]) continue;
    hs_local_sender(p, 0);
    ports.push_back(p);
  end
  cfg_roles_write();
  doubled = ports.size() / 2;
  for (int n = 0; n < doubled; n++) begin
    pick = rand_range(0, ports.size() - 1);
    hs_second_vc[ports[pick]] = second;
    ports.delete(pick);
  end
  $display("hotspot_two_vcs: %0d inputs to output %0d, %0d of them also on VC %0d", hs_senders(),
           hs_output, doubled, second);
  for (int row = 0; row < TILE_ROWS; row++) begin
    string line;
    line = $sformatf("hotspot_two_vcs: row %0d VCs:", row);
    for (int col = 0; col < TILE_COLS; col++) begin
      int p;
      p = row * TILE_COLS + col;
      if (!hs_sender[p]) line = {line, "   -"};
      else if (hs_second_vc[p] < 0) line = {line, $sformatf("   %0d", hs_vc[p])};
      else line = {line, $sformatf(" %0d+%0d", hs_vc[p], hs_second_vc[p])};
    end
    $display("%s", line);
  end
  hs_run("hotspot_two_vcs");
  hs_check_inputs("hotspot_two_vcs");
  hs_finish();
endtask

// 1-flit packets at the reset age threshold, with one input alone on arrival level 1
task automatic test_hotspot_one_flit();
  int lone;

  cfg_terminal_fabric();
  reg_expect(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_RESET));
  hs_setup(rand_range(0, NUM_PORTS - 1));
  hs_length = '{1, 1};
  lone = hs_row_sender(hs_other_row());
  hs_local_sender(lone, (NUM_LEVELS > 1) ? 1 : 0);
  cfg_roles_write();
  $display("hotspot_one_flit: %0d inputs to output %0d, input %0d alone on VC %0d, threshold %0d",
           hs_senders(), hs_output, lone, hs_vc[lone], AGE_THRESHOLD_RESET);
  hs_run("hotspot_one_flit");
  hs_check_inputs("hotspot_one_flit");
  hs_finish();
endtask
