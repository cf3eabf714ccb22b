// A link declared dead mid-packet while three inputs wait on its link VC, with a permutation
// of full-rate traffic on every other port
`include "fault_helpers.svh"

localparam int DeadWatchdog = 200;
localparam int DeadAllotment = 8;
localparam int DeadWaiters = 3;
localparam int DeadBaseline = 1000;
localparam int DeadDeclareLimit = 4000;
localparam int DeadOwnSent = 10;

// Declaration within 4 cycles of the watchdog count, drain mode within 4 more; the error tail
// may follow up to 3 flits picked before
localparam int DeadTailSlack = 11;

// A permutation of the ports outside the fault, so that no two inputs share an output
function automatic void dead_permutation(input int excluded[$]);
  int others[$];
  bit skip;
  for (int p = 0; p < NUM_PORTS; p++) begin
    skip = 1'b0;
    foreach (excluded[i]) if (excluded[i] == p) skip = 1'b1;
    traffic_from[p] = !skip;
    traffic_to[p] = !skip;
    if (!skip) others.push_back(p);
  end
  for (int i = others.size() - 1; i > 0; i--) begin
    int j;
    int swap;
    j = rand_range(0, i);
    swap = others[i];
    others[i] = others[j];
    others[j] = swap;
  end
  foreach (others[i]) traffic_fixed_dst[others[i]] = others[(i + 1) % others.size()];
endfunction

// Activity on the dying output and the first error tail and irq after it
int dead_watch_port = -1;
int dead_last_activity = -1;
int dead_error_tail_cycle = -1;
int dead_irq_cycle = -1;

always @(posedge clk) begin
  if (dead_watch_port >= 0) begin
    if (tx_valid[dead_watch_port] && tx_tail[dead_watch_port] && tx_poison[dead_watch_port] &&
        tx_data[dead_watch_port] == '0) begin
      if (dead_error_tail_cycle < 0) dead_error_tail_cycle = int'(cycle);
    end else if (tx_valid[dead_watch_port] || tx_credit[dead_watch_port] != '0) begin
      dead_last_activity = int'(cycle);
    end
    if (irq && dead_irq_cycle < 0) dead_irq_cycle = int'(cycle);
  end
end

task automatic test_link_dead_three_waiting();
  logic [HEADER_W-1:0] header;
  logic [NUM_INT_CAUSES-1:0] int_status;
  logic [NUM_PORTS-1:0] bits;
  real baseline[NUM_PORTS];
  real baseline_total;
  real window_total;
  real ratio;
  int taken[$];
  int dead_port;
  int feeder;
  int own_target;
  int waiters[DeadWaiters];
  int waiter_ids[DeadWaiters];
  int feeder_id;
  int own_id;
  int unordered_id;
  int ordered_id;
  int dead_cycle;
  int drained_cycle;
  int waited;
  int discarded;
  int after;
  bit clash;

  // Fault ports in different rows where the draw allows
  cfg_terminal_fabric();
  cfg_watchdog(DeadWatchdog);
  reg_write(REG_INT_ENABLE, 32'(1) << INT_LINK_DEAD);
  check_fault_counters = 1'b1;
  for (int k = 0; k < DeadWaiters + 3; k++) begin
    int port;
    do begin
      port = rand_range(0, NUM_PORTS - 1);
      clash = 1'b0;
      foreach (taken[i]) if (taken[i] / TILE_COLS == port / TILE_COLS) clash = 1'b1;
    end while (clash);
    taken.push_back(port);
  end
  dead_port = taken[0];
  feeder = taken[1];
  own_target = taken[2];
  for (int k = 0; k < DeadWaiters; k++) waiters[k] = taken[k+3];
  $display("link_dead: dead output %0d, feeder %0d, waiting inputs %0d %0d %0d, own input to %0d",
           dead_port, feeder, waiters[0], waiters[1], waiters[2], own_target);

  // The dead port's downstream gives a small allotment: a packet uses up the difference
  bfm_set_allotment(dead_port, 0, DeadAllotment);
  header = hdr_make(terminal_address(dead_port), terminal_address(feeder),
                    DS_ALLOTMENT_RESET - DeadAllotment, 0);
  pkt_send(pkt_create(feeder, 0, header));
  tb_drain(4000);

  // Full-rate permutation traffic elsewhere and its baseline
  traffic_setup(1'b0);
  dead_permutation(taken);
  traffic_start();
  tb_wait(500);
  rate_mark();
  tb_wait(DeadBaseline);
  for (int p = 0; p < NUM_PORTS; p++) baseline[p] = rate_out(p);

  // The dead port's own input has a packet open when the link dies
  partner_hold(dead_port);
  header = hdr_make(terminal_address(own_target), terminal_address(dead_port), MAX_PKT_LEN, 0);
  own_id = pkt_create(dead_port, 0, header);
  pkt_send(own_id);
  sb_expect_poison(own_id, -1, -1);
  partner_release(dead_port, DeadOwnSent);

  // The downstream stops returning credits
  output_wait_owed(dead_port, 0);
  @(negedge clk);
  bfm_return_mode[dead_port] = RETURN_STOPPED;
  dead_watch_port = dead_port;

  // The feeder's packet takes the link VC and stalls on the wire, three more wait behind it
  header = hdr_make(terminal_address(dead_port), terminal_address(feeder), MAX_PKT_LEN, 0);
  feeder_id = pkt_create(feeder, 0, header);
  pkt_send(feeder_id);
  sb_expect_poison(feeder_id, -1, -1);
  for (int k = 0; k < DeadWaiters; k++) begin
    header = hdr_make(terminal_address(dead_port), terminal_address(waiters[k]), MAX_PKT_LEN, 0);
    waiter_ids[k] = pkt_create(waiters[k], 0, header);
    pkt_send(waiter_ids[k]);
    sb_expect_drop(waiter_ids[k], -1, 0);
  end
  rate_mark();

  // The watchdog declares the link dead
  port_status_wait(REG_LINK_DEAD_LO, dead_port, 1'b1, DeadDeclareLimit, waited);
  dead_cycle = int'(cycle);
  if (waited < 0) begin
    tb_fail($sformatf("LINK_DEAD of port %0d not set %0d cycles after the stall", dead_port,
                      DeadDeclareLimit));
    return;
  end
  port_down_mirror(dead_port, 1'b1);
  exp_int_faults[INT_LINK_DEAD] = 1'b1;
  exp_in_count[dead_port][REASON_LINK_DOWN]++;
  after = dead_irq_cycle - dead_last_activity;
  $display("link_dead: last credit or flit %0d, irq %0d, error tail %0d, LINK_DEAD read %0d",
           dead_last_activity, dead_irq_cycle, dead_error_tail_cycle, dead_cycle);
  tb_figure("link_dead_irq_after_last_activity", real'(after), "<=", real'(DeadWatchdog + 8));
  if (after < DeadWatchdog || after > DeadWatchdog + 8) begin
    sb_error($sformatf("irq for the death %0d cycles after the last credit or flit, watchdog %0d",
                      after, DeadWatchdog));
  end
  after = dead_error_tail_cycle - dead_last_activity;
  if (dead_error_tail_cycle < 0 || after < DeadWatchdog || after > DeadWatchdog + DeadTailSlack)
  begin
    sb_error($sformatf("error tail on the dead link %0d cycles after the last credit or flit",
                      after));
  end

  // A head looked up once the port is down is dropped at its input, ordered or not, because a
  // terminal route has no other candidate
  tb_wait(DownSettle);
  header = hdr_make(terminal_address(dead_port), terminal_address(waiters[0]), 4, 0);
  unordered_id = pkt_create(waiters[0], 0, header);
  header = hdr_make(terminal_address(dead_port), terminal_address(waiters[1]), 4, 0, 0, 1'b1);
  ordered_id = pkt_create(waiters[1], 0, header);
  if (pkt_exp_reason[unordered_id] != REASON_UNROUTABLE || pkt_exp_kind[ordered_id] != EXP_DROP)
  begin
    sb_error("the model does not drop heads toward the dead port");
  end
  pkt_send(unordered_id);
  pkt_send(ordered_id);

  // Drain completes, the waiting packets are gone and nothing else stopped
  port_status_wait(REG_DRAIN_DONE_LO, dead_port, 1'b1, DeadDeclareLimit, waited);
  drained_cycle = int'(cycle);
  if (waited < 0) begin
    tb_fail($sformatf("DRAIN_DONE of port %0d not set %0d cycles after the death", dead_port,
                      DeadDeclareLimit));
    return;
  end
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  baseline_total = 0.0;
  window_total = 0.0;
  ratio = 1.0e9;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!traffic_from[p] || baseline[p] <= 0.0) continue;
    baseline_total += baseline[p];
    window_total += rate_out(p);
    if (rate_out(p) / baseline[p] < ratio) ratio = rate_out(p) / baseline[p];
  end
  $display("link_dead: drained at %0d, other ports at %0.3f of their rate, worst port %0.3f",
           drained_cycle, window_total / baseline_total, ratio);
  tb_figure("link_dead_other_ports_rate", window_total / baseline_total, ">=", 0.95);
  if (window_total / baseline_total < 0.95 || ratio < 0.5) begin
    sb_error($sformatf("ports outside the fault slowed to %0.3f (worst %0.3f) of their rate",
                      window_total / baseline_total, ratio));
  end
  int_status_read(int_status);
  if (!int_status[INT_LINK_DEAD] || !int_status[INT_DRAIN_DONE]) begin
    sb_error($sformatf("INT_STATUS 0x%05h lacks link dead or drain done", int_status));
  end
  if (!pkt_out_done[feeder_id] || !pkt_out_poison[feeder_id]) begin
    sb_error($sformatf("%s on the wire was not ended with an error tail", pkt_text(feeder_id)));
  end
  if (!pkt_out_done[own_id] || !pkt_out_poison[own_id]) begin
    sb_error($sformatf("%s open at the dead port's input was not ended with an error tail",
                      pkt_text(own_id)));
  end

  // Every flit of the four packets that did not leave is a drain discard on the link VC
  discarded = pkt_flits_sent[feeder_id] - pkt_flits_out[feeder_id];
  for (int k = 0; k < DeadWaiters; k++) begin
    discarded += pkt_flits_sent[waiter_ids[k]];
    if (pkt_flits_out[waiter_ids[k]] != 0) sb_error("a waiting packet left on the dead link");
  end
  exp_drain_discard[dead_port][0] += discarded;
  $display("link_dead: %0d flits discarded at output %0d", discarded, dead_port);

  // The rest of the open packet is discarded at the dead port's own input
  partner_release(dead_port, MAX_PKT_LEN - DeadOwnSent);
  tb_wait(20);
  counter_expect(16'(REG_VC_COUNTERS + 256 * dead_port + 32 * KIND_IN_DISCARD),
                 MAX_PKT_LEN - DeadOwnSent,
                 $sformatf("VC_COUNTER port %0d vc 0 input discards", dead_port));

  // The link is repaired and software re-enables the port; it carries traffic both ways
  @(negedge clk);
  bfm_return_mode[dead_port] = RETURN_IDEAL;
  output_wait_owed(dead_port, 0);
  link_reenable(dead_port);
  tb_wait(DownSettle);
  port_bits_read(REG_LINK_DEAD_LO, bits);
  if (bits[dead_port]) sb_error("LINK_DEAD still set after the re-enable");
  port_bits_read(REG_DRAIN_DONE_LO, bits);
  if (bits[dead_port]) sb_error("DRAIN_DONE still set after the re-enable");
  port_down_mirror(dead_port, 1'b0);
  dead_watch_port = -1;
  @(negedge clk);
  bfm_inject_rate[dead_port] = 100;
  traffic_to[dead_port] = 1'b1;
  traffic_from[dead_port] = 1'b1;
  for (int k = 0; k < DeadWaiters; k++) begin
    header = hdr_make(terminal_address(dead_port), terminal_address(waiters[k]), MAX_PKT_LEN, 0);
    pkt_send(pkt_create(waiters[k], 0, header));
  end
  tb_wait(1000);
  traffic_end();
  reg_write(REG_INT_ENABLE, 32'h0);
endtask
