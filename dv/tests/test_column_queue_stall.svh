// One input on one VC sends alternately to an output that returns no credit and to one output
// in each of the other seven columns
`include "link_fault_helpers.svh"

localparam int ColqWarmUp = 500;
localparam int ColqWindow = 4000;
localparam int ColqLimit = 40_000;

// The stalled packets pile up in the input buffer, one flit each per pair of packets, so the
// input's VC-0 allotment takes all of the buffer that the other VCs' minimum allotments leave.
// Free packets are 16 to 33 flits, which keeps the pile under 200 flits over the warm-up and
// the window.
localparam int ColqStalledLength = 1;
localparam int ColqFreeMin = 16;
localparam int ColqOtherAllotment = 2;
localparam int ColqAllotment = IBUF_DEPTH - ColqOtherAllotment * (NUM_VCS - 1);

// We allow 1% for flits that sit in the router at the edges of the window
localparam real ColqEdgeAllowance = 0.01;

int colq_input = -1;
int colq_stalled_port = -1;
int colq_free_in = 0;
int colq_free_out = 0;
int colq_stalled_out = 0;
bit colq_stop;

// Flits of the test input's packets, in on rx and out on tx, apart from the stalled output
always @(posedge clk) begin
  int id;
  if (colq_input >= 0) begin
    if (rx_valid[colq_input]) begin
      id = flit_id(rx_data[colq_input]);
      if (id > 0 && id < next_id && pkt_exp_port[id] != colq_stalled_port) colq_free_in++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!tx_valid[p]) continue;
      id = flit_id(tx_data[p]);
      if (id <= 0 || id >= next_id || pkt_src[id] != colq_input) continue;
      if (p == colq_stalled_port) colq_stalled_out++;
      else colq_free_out++;
    end
  end
end

// Stalled and free packets alternate, the free ones taking the seven columns in turn
task automatic colq_refill(input int free_outputs[$]);
  logic [HEADER_W-1:0] header;
  int next;
  int length;
  bit stalled_turn;
  next = 0;
  stalled_turn = 1'b1;
  while (!colq_stop) begin
    while (queued[colq_input] < 4) begin
      if (stalled_turn) begin
        header = hdr_make(terminal_address(colq_stalled_port), terminal_address(colq_input),
                          ColqStalledLength, 0, 0);
      end else begin
        length = rand_range(ColqFreeMin, MAX_PKT_LEN);
        header = hdr_make(terminal_address(free_outputs[next]), terminal_address(colq_input),
                          length, 0, 0);
        next = (next + 1) % free_outputs.size();
      end
      sb_queue_packet(pkt_create(colq_input, 0, header));
      stalled_turn = !stalled_turn;
    end
    tb_wait(2);
  end
endtask

task automatic test_column_queue_stall();
  logic [HEADER_W-1:0] header;
  int stalled_column;
  int free_outputs[$];
  int taken[$];
  int warm_port;
  int start_in;
  int start_out;
  int start_rx;
  int stuck;
  real free_in_rate;
  real free_out_rate;
  real input_rate;

  cfg_terminal_fabric();
  stalled_column = rand_range(0, TILE_COLS - 1);
  colq_stalled_port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + stalled_column;
  taken.push_back(colq_stalled_port);
  for (int c = 0; c < TILE_COLS; c++) begin
    if (c == stalled_column) continue;
    free_outputs.push_back(rand_range(0, TILE_ROWS - 1) * TILE_COLS + c);
    taken.push_back(free_outputs[$]);
  end
  colq_input = -1;
  warm_port = draw_free_port(taken);
  taken.push_back(warm_port);
  $display("column_queue_stall: stalled output %0d in column %0d, free outputs %p",
           colq_stalled_port, stalled_column, free_outputs);

  // The stalled output uses up its VC-0 credits and its partner grants no more
  bfm_set_allotment(colq_stalled_port, 0, 0);
  header = hdr_make(terminal_address(colq_stalled_port), terminal_address(warm_port),
                    DS_ALLOTMENT_RESET, 0);
  pkt_send(pkt_create(warm_port, 0, header));
  tb_drain(20_000);

  // The other VCs give up their allotments first, because the allotments of a port may not
  // sum above the buffer. Their partner still holds the credits granted before the cut, which
  // count against the buffer until they are used, so one packet per VC uses them up. The input
  // is a local port, which takes every arrival level.
  colq_input = draw_free_port(taken);
  cfg_role(colq_input, ROLE_LOCAL);
  for (int v = 1; v < NUM_VCS; v++) begin
    int id;
    cfg_allotment(colq_input, v, ColqOtherAllotment);
    header = hdr_make(terminal_address(free_outputs[0]), terminal_address(colq_input),
                      ALLOTMENT_RESET, v / NUM_LEVELS);
    id = pkt_create(colq_input, v, header);
    if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != free_outputs[0]) begin
      tb_fail($sformatf("model does not deliver %s", pkt_text(id)));
      return;
    end
    pkt_send(id);
  end
  tb_drain(20_000);
  cfg_allotment(colq_input, 0, ColqAllotment);
  tb_wait(2 * ColqAllotment);
  $display("column_queue_stall: input %0d on VC 0, allotment %0d", colq_input, ColqAllotment);

  colq_stop = 1'b0;
  fork
    colq_refill(free_outputs);
  join_none
  tb_wait(ColqWarmUp);
  start_in = colq_free_in;
  start_out = colq_free_out;
  start_rx = flits_in[colq_input];
  tb_wait(ColqWindow);
  free_in_rate = real'(colq_free_in - start_in) / real'(ColqWindow);
  free_out_rate = real'(colq_free_out - start_out) / real'(ColqWindow);
  input_rate = real'(flits_in[colq_input] - start_rx) / real'(ColqWindow);
  colq_stop = 1'b1;
  tb_wait(4);
  stuck = colq_stalled_out;

  $display("%s", $sformatf({"column_queue_stall: input took %0.3f flits per cycle, free ",
                            "outputs offered %0.3f and sent %0.3f, %0d flits out on the ",
                            "stalled output"}, input_rate, free_in_rate, free_out_rate, stuck));
  tb_figure("colq_stall_input_flits_per_cycle", input_rate, ">=", 1.0 - ColqEdgeAllowance);
  tb_figure("colq_stall_free_out_less_offered", free_out_rate - free_in_rate, ">=",
            -ColqEdgeAllowance);
  if (stuck != 0) begin
    tb_fail($sformatf("%0d flits left on output %0d, which has no credit", stuck,
                      colq_stalled_port));
  end
  if (input_rate < 1.0 - ColqEdgeAllowance) begin
    tb_fail($sformatf("the input took %0.3f flits per cycle, not its full rate", input_rate));
  end
  if (free_out_rate < free_in_rate - ColqEdgeAllowance) begin
    tb_fail($sformatf("free outputs sent %0.3f flits per cycle of %0.3f offered",
                      free_out_rate, free_in_rate));
  end

  // Credits again, and the stalled packets leave
  bfm_set_allotment(colq_stalled_port, 0, DS_ALLOTMENT_RESET);
  tb_drain(ColqLimit);
  colq_input = -1;
endtask
