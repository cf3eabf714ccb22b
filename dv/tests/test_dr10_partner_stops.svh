// A partner stops in the middle of a packet and keeps its credits while three other inputs
// wait for the same output VC; the input timeout must end the packet and free the VC
`include "link_fault_helpers.svh"

localparam int Dr10Timeout = 200;
localparam int Dr10SentBefore = 12;
localparam int Dr10Waiters = 3;

int dr10_out_port = -1;
int dr10_stalled_id = 0;
bit dr10_stalled_open = 1'b0;
int dr10_error_tail_cycle = -1;

// Cycle of the poisoned tail that ends the stalled packet on its output
always @(posedge clk) begin
  if (dr10_out_port >= 0 && tx_valid[dr10_out_port] && int'(tx_vc[dr10_out_port]) == 0) begin
    if (tx_head[dr10_out_port])
      dr10_stalled_open = flit_id(tx_data[dr10_out_port]) == dr10_stalled_id;
    if (tx_tail[dr10_out_port] && dr10_stalled_open) begin
      dr10_stalled_open = 1'b0;
      if (tx_poison[dr10_out_port]) dr10_error_tail_cycle = int'(tb_cycle);
    end
  end
end

task automatic test_dr10_partner_stops();
  logic [HEADER_W-1:0] header;
  int stalled_port;
  int output_port;
  int waiter_ports[Dr10Waiters];
  int waiter_ids[Dr10Waiters];
  int taken[$];
  int last_flit_cycle;
  int waited;
  int after;
  int late;
  int id;
  bit clash;

  // Ports in different rows where the draw allows, then different ports. With fewer ports
  // than the draw needs, the last waiter sends from the output's own port.
  cfg_terminal_fabric();
  reg_write(REG_INPUT_TIMEOUT, Dr10Timeout);
  for (int k = 0; k < Dr10Waiters + 2; k++) begin
    int port;
    if (taken.size() >= NUM_PORTS) begin
      taken.push_back(taken[1]);
      continue;
    end
    do begin
      port  = rand_range(0, NUM_PORTS - 1);
      clash = 1'b0;
      foreach (taken[i]) begin
        if (taken.size() < TILE_ROWS ? taken[i] / TILE_COLS == port / TILE_COLS
                                     : taken[i] == port) clash = 1'b1;
      end
    end while (clash);
    taken.push_back(port);
  end
  stalled_port = taken[0];
  output_port  = taken[1];
  for (int k = 0; k < Dr10Waiters; k++) waiter_ports[k] = taken[k+2];
  $display("dr10: stalled input %0d, output %0d, waiting inputs %0d %0d %0d", stalled_port,
           output_port, waiter_ports[0], waiter_ports[1], waiter_ports[2]);

  // The stalled packet owns the output VC; its partner stops after a few flits
  partner_hold(stalled_port);
  header = hdr_make(terminal_address(output_port), terminal_address(stalled_port), MAX_PKT_LEN, 0);
  dr10_stalled_id = pkt_create(stalled_port, 0, header);
  sb_expect_poison(dr10_stalled_id, REASON_INPUT_TIMEOUT, Dr10SentBefore);
  pkt_send(dr10_stalled_id);
  dr10_out_port = output_port;
  partner_release(stalled_port, Dr10SentBefore);
  last_flit_cycle = int'(tb_cycle);
  waited = 0;
  while (pkt_out_head_cycle[dr10_stalled_id] < 0) begin
    tb_wait(1);
    if (++waited > 1000) tb_fail("the stalled packet never reached its output");
  end

  // Three more inputs want the same output VC
  for (int k = 0; k < Dr10Waiters; k++) begin
    header = hdr_make(terminal_address(output_port), terminal_address(waiter_ports[k]),
                      rand_range(4, 33), 0);
    waiter_ids[k] = pkt_create(waiter_ports[k], 0, header);
    pkt_send(waiter_ids[k]);
  end

  // The partner still holds credits, so the timeout must fire and the three must finish
  waited = 0;
  while (!(pkt_done[waiter_ids[0]] && pkt_done[waiter_ids[1]] && pkt_done[waiter_ids[2]])) begin
    tb_wait(1);
    if (++waited > 4 * Dr10Timeout) begin
      tb_fail($sformatf("waiting packets unfinished %0d cycles after the stall", waited));
      return;
    end
  end
  if (bfm_credits_held[stalled_port][0] == 0) tb_fail("the stalled partner ran out of credits");
  if (dr10_error_tail_cycle < 0) tb_fail("no error tail ended the stalled packet");
  after = dr10_error_tail_cycle - last_flit_cycle;
  $display("dr10: error tail %0d cycles after the last flit, waiting packets done %0d cycles later",
           after, waited);
  tb_figure("dr10_timeout_to_error_tail", real'(after), ">=", real'(Dr10Timeout));
  if (after < Dr10Timeout) begin
    tb_fail($sformatf("error tail %0d cycles after the last flit, timeout %0d", after,
                      Dr10Timeout));
  end
  late = after - Dr10Timeout;
  if (late > 48) tb_fail($sformatf("error tail %0d cycles after the timeout ran out", late));

  // The rest of the stalled packet is discarded, then its partner is heard again
  partner_release(stalled_port, MAX_PKT_LEN - Dr10SentBefore);
  tb_wait(20);
  counter_expect(16'(REG_VC_COUNTERS + 256 * stalled_port + 32 * KIND_IN_DISCARD),
                 MAX_PKT_LEN - Dr10SentBefore,
                 $sformatf("VC_COUNTER port %0d vc 0 input discards", stalled_port));
  @(negedge clk);
  bfm_inject_rate[stalled_port] = 100;
  header = hdr_make(terminal_address(output_port), terminal_address(stalled_port), 5, 0);
  id = pkt_create(stalled_port, 0, header);
  pkt_send(id);
  tb_drain(20000);
  dr10_out_port = -1;
endtask
