// One input: a VC-0 packet stalls toward a column-3 output with no downstream credit, or drains
// slowly on rare credits, while VC-1 packets of the same input go to another output of that
// column, or to the stalled output itself, and to the other columns
`include "link_fault_helpers.svh"

localparam int Dr15Column = 3 % TILE_COLS;
localparam int Dr15WarmUp = 500;
localparam int Dr15Window = 4000;
localparam int Dr15Quiet = 200;

// The slow owner gets one downstream credit per period, so its 33 flits outlast the window
localparam int Dr15SlowPeriod = 250;

// The input offers one flit per cycle; we allow 1% for flits that sit in the router's buffers
// at the edges of the window
localparam real Dr15FullRate = 1.0;
localparam real Dr15EdgeAllowance = 0.01;

int dr15_input = -1;
int dr15_column_port = -1;
int dr15_watch_port = -1;
int dr15_vc1_out = 0;
int dr15_vc1_column_out = 0;
bit dr15_stop;

// VC-1 flits on every output; only the test input sends on VC 1
always @(posedge clk) begin
  if (dr15_input >= 0) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_valid[p] && int'(tx_vc[p]) == 1) begin
        dr15_vc1_out++;
        if (p == dr15_watch_port) dr15_vc1_column_out++;
      end
    end
  end
end

// Alternately to the other output of the column and to one of the other columns
task automatic dr15_refill(input int outputs[$]);
  logic [HEADER_W-1:0] header;
  int next;
  int id;
  next = 0;
  while (!dr15_stop) begin
    while (queued[dr15_input] < 4) begin
      header = hdr_make(terminal_address(outputs[next]), terminal_address(dr15_input),
                        rand_range(1, MAX_PKT_LEN), 1 / NUM_LEVELS, 0);
      id = pkt_create(dr15_input, 1, header);
      sb_queue_packet(id);
      next = (next + 1) % outputs.size();
    end
    tb_wait(2);
  end
endtask

// With slow set the owner drains on rare credits, and with same_output the VC-1 packets of the
// stalled column go to the owner's own output, where they share its column buffer
task automatic dr15_case(input string name, input bit slow, input bit same_output);
  logic [HEADER_W-1:0] header;
  int input_port;
  int stalled_port;
  int warm_port;
  int outputs[$];
  int others[$];
  int taken[$];
  int stalled_id;
  int waited;
  int start_out;
  int start_column;
  int start_in;
  real rate;
  real column_rate;
  real input_rate;
  real alone_rate;
  int quiet;
  int start_owner;
  int owner_flits;

  // A local input, so that it takes level-1 arrivals; every exit is a terminal port at the
  // arrival level
  cfg_terminal_fabric();
  stalled_port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + Dr15Column;
  taken.push_back(stalled_port);
  do dr15_column_port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + Dr15Column;
  while (dr15_column_port == stalled_port);
  taken.push_back(dr15_column_port);
  for (int c = 0; c < TILE_COLS; c++) begin
    if (c == Dr15Column) continue;
    others.push_back(rand_range(0, TILE_ROWS - 1) * TILE_COLS + c);
    taken.push_back(others[$]);
  end
  input_port = draw_free_port(taken);
  taken.push_back(input_port);

  // The reduced build has no port left for the warm-up packet, so the input sends it itself
  warm_port = (taken.size() < NUM_PORTS) ? draw_free_port(taken) : input_port;
  cfg_role(input_port, ROLE_LOCAL);
  dr15_watch_port = same_output ? stalled_port : dr15_column_port;
  foreach (others[i]) begin
    outputs.push_back(dr15_watch_port);
    outputs.push_back(others[i]);
  end
  $display("%s: input %0d, %s output %0d, column output %0d, column %0d, VC-1 packets to %0d",
           name, input_port, slow ? string'("slow") : string'("stalled"), stalled_port,
           dr15_column_port, Dr15Column, dr15_watch_port);

  // The stalled output has no VC-0 credit left and its partner returns none. The slow one
  // keeps one credit, which its partner returns once per period.
  bfm_set_allotment(stalled_port, 0, slow ? 1 : 0);
  if (slow) bfm_grant_period[stalled_port][0] = Dr15SlowPeriod;
  header = hdr_make(terminal_address(stalled_port), terminal_address(warm_port),
                    DS_ALLOTMENT_RESET, 0);
  pkt_send(pkt_create(warm_port, 0, header));
  tb_drain(20000);

  // With +DR15_BASELINE the same VC-1 traffic first runs alone, so that its rate with the
  // stalled packet can be set against the rate this input reaches without it
  if ($test$plusargs("DR15_BASELINE")) begin
    dr15_input = input_port;
    dr15_stop = 1'b0;
    fork
      dr15_refill(outputs);
    join_none
    tb_wait(Dr15WarmUp);
    start_out = dr15_vc1_out;
    tb_wait(Dr15Window);
    alone_rate = real'(dr15_vc1_out - start_out) / real'(Dr15Window);
    dr15_stop = 1'b1;
    tb_wait(4);
    tb_drain(20000);
    dr15_input = -1;
    $display("%s: VC-1 flits out %0.3f per cycle with no stalled packet", name, alone_rate);
    tb_figure({name, "_vc1_alone_flits_per_cycle"}, alone_rate, ">=",
              Dr15FullRate - Dr15EdgeAllowance);
  end

  // The VC-0 packet goes in as far as the router takes it and stops there. The full build
  // takes it whole. The reduced build holds a few of its flits, and the partner keeps the
  // rest open on VC 0 with no credit.
  header = hdr_make(terminal_address(stalled_port), terminal_address(input_port), MAX_PKT_LEN, 0);
  stalled_id = pkt_create(input_port, 0, header);
  if (pkt_exp_port[stalled_id] != stalled_port || pkt_exp_vc[stalled_id] != 0) begin
    tb_fail($sformatf("model routes %s elsewhere", pkt_text(stalled_id)));
    return;
  end
  pkt_send(stalled_id);
  waited = 0;
  quiet = 0;
  while ((pkt_flits_sent[stalled_id] < MAX_PKT_LEN && quiet < Dr15Quiet) || |rx_valid) begin
    tb_wait(1);
    quiet = rx_valid[input_port] ? 0 : quiet + 1;
    if (++waited > 5000) begin
      tb_fail($sformatf("partner sent only %0d flits of the VC-0 packet",
                        pkt_flits_sent[stalled_id]));
      return;
    end
  end
  tb_wait(100);

  // VC-1 traffic at the input's full rate
  dr15_input = input_port;
  dr15_stop = 1'b0;
  fork
    dr15_refill(outputs);
  join_none
  tb_wait(Dr15WarmUp);
  start_out = dr15_vc1_out;
  start_column = dr15_vc1_column_out;
  start_in = flits_in[input_port];
  start_owner = pkt_flits_out[stalled_id];
  tb_wait(Dr15Window);
  owner_flits = pkt_flits_out[stalled_id] - start_owner;
  rate = real'(dr15_vc1_out - start_out) / real'(Dr15Window);
  column_rate = real'(dr15_vc1_column_out - start_column) / real'(Dr15Window);
  input_rate = real'(flits_in[input_port] - start_in) / real'(Dr15Window);
  dr15_stop = 1'b1;
  tb_wait(4);

  $display("%s", $sformatf({"%s: VC-1 flits out %0.3f per cycle (%0.3f to output %0d), ",
                            "input took %0.3f per cycle, VC-0 packet %0d of %0d flits out, ",
                            "%0d in the window"}, name, rate, column_rate, dr15_watch_port,
                           input_rate, pkt_flits_out[stalled_id], MAX_PKT_LEN, owner_flits));
  $display("%s: %0d flits of the VC-0 packet went in before it stopped", name,
           pkt_flits_sent[stalled_id]);
  tb_figure({name, "_vc1_flits_per_cycle"}, rate, ">=", Dr15FullRate - Dr15EdgeAllowance);
  tb_figure({name, "_vc1_column_flits_per_cycle"}, column_rate, ">", 0.0);
  if (!slow && pkt_flits_out[stalled_id] != 0) begin
    tb_fail($sformatf("%0d flits of the VC-0 packet left without a credit",
                      pkt_flits_out[stalled_id]));
  end
  if (slow && owner_flits == 0) begin
    tb_fail("the slow VC-0 owner sent nothing in the window");
  end
  if (rate < Dr15FullRate - Dr15EdgeAllowance) begin
    tb_fail($sformatf("VC-1 packets left at %0.3f flits per cycle behind the stalled VC-0 packet",
                      rate));
  end

  // Credits again, and everything leaves
  bfm_grant_period[stalled_port][0] = 0;
  bfm_set_allotment(stalled_port, 0, DS_ALLOTMENT_RESET);
  tb_drain(20000);
  dr15_input = -1;
endtask

task automatic test_dr15_vc_past_stalled();
  dr15_case("dr15", 1'b0, 1'b0);
endtask

task automatic test_dr15_slow_owner();
  dr15_case("dr15_slow_owner", 1'b1, 1'b0);
endtask

task automatic test_dr15_stalled_column();
  dr15_case("dr15_stalled_column", 1'b0, 1'b1);
endtask

task automatic test_dr15_slow_column();
  dr15_case("dr15_slow_column", 1'b1, 1'b1);
endtask
