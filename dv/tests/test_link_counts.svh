// Flits-sent counts of an output around a death and around port resets, with packets open on
// the wire: every flit the partner sees counts, error tails included, and nothing else does
`include "fault_helpers.svh"

localparam int CountWatchdog = 100;
localparam int CountStallCredits = 4;
localparam int CountLimit = 4000;
localparam int CountResetRounds = 3;

// One long packet from each feeder to the port, on the two message classes
task automatic count_streams(input int port, input int feeders[2], output int ids[2]);
  logic [HEADER_W-1:0] header;
  for (int k = 0; k < 2; k++) begin
    header = hdr_make(terminal_address(port), terminal_address(feeders[k]), MAX_PKT_LEN, k);
    ids[k] = pkt_create(feeders[k], k * NUM_LEVELS, header);
    pkt_send(ids[k]);
  end
endtask

function automatic void count_pick(output int port, output int feeders[2]);
  int taken[$];
  port = rand_range(0, NUM_PORTS - 1);
  taken.push_back(port);
  for (int k = 0; k < 2; k++) begin
    feeders[k] = draw_free_port(taken);
    taken.push_back(feeders[k]);
  end
endfunction

// Death with both link VCs open on the wire, so the drain sends two error tails
task automatic test_link_death_counts();
  int port;
  int feeders[2];
  int ids[2];
  int waited;

  cfg_terminal_fabric();
  cfg_watchdog(CountWatchdog);
  check_fault_counters = 1'b1;
  traffic_setup(1'b0);
  count_pick(port, feeders);
  $display("link_death_counts: output %0d, feeders %0d %0d", port, feeders[0], feeders[1]);

  // The downstream grants a few credits per VC and then stops
  for (int k = 0; k < 2; k++) bfm_set_allotment(port, k * NUM_LEVELS, CountStallCredits);
  for (int k = 0; k < 2; k++) output_wait_owed(port, k * NUM_LEVELS);
  @(negedge clk);
  bfm_return_mode[port] = RETURN_STOPPED;
  count_streams(port, feeders, ids);
  for (int k = 0; k < 2; k++) sb_expect_poison(ids[k], -1, -1);

  port_status_wait(REG_LINK_DEAD_LO, port, 1'b1, CountLimit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("LINK_DEAD of port %0d never set", port));
    return;
  end
  port_down_mirror(port, 1'b1);
  exp_int_faults[INT_LINK_DEAD] = 1'b1;
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  port_status_wait(REG_DRAIN_DONE_LO, port, 1'b1, CountLimit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("DRAIN_DONE of port %0d never set", port));
    return;
  end
  tb_drain(CountLimit);

  // Every flit of the two packets that did not leave is a drain discard
  for (int k = 0; k < 2; k++) begin
    if (!pkt_out_done[ids[k]] || !pkt_out_poison[ids[k]]) begin
      sb_error($sformatf("%s was not ended with an error tail", pkt_text(ids[k])));
    end
    exp_drain_discard[port][k * NUM_LEVELS] += pkt_flits_sent[ids[k]] - pkt_flits_out[ids[k]];
  end

  // Repaired and re-enabled, the port carries whole packets again
  @(negedge clk);
  bfm_return_mode[port] = RETURN_IDEAL;
  for (int k = 0; k < 2; k++) bfm_set_allotment(port, k * NUM_LEVELS, DS_ALLOTMENT_RESET);
  link_reenable(port);
  tb_wait(DownSettle);
  port_down_mirror(port, 1'b0);
  count_streams(port, feeders, ids);
endtask

// Port resets while packets stream out of the output at a quarter of the credit rate, so that
// flits meet the cycle in which ready falls
task automatic test_link_reset_counts();
  port_reset_result_t result;
  int port;
  int feeders[2];
  int ids[2];
  int stray_dst;
  int waited;
  int taken[$];

  cfg_terminal_fabric();
  cfg_reset_min_time(ResetMinTime);
  check_fault_counters = 1'b1;
  traffic_setup(1'b0);
  count_pick(port, feeders);
  taken.push_back(port);
  taken.push_back(feeders[0]);
  taken.push_back(feeders[1]);
  stray_dst = draw_free_port(taken);
  $display("link_reset_counts: output %0d, feeders %0d %0d", port, feeders[0], feeders[1]);

  for (int round = 0; round < CountResetRounds; round++) begin
    @(negedge clk);
    bfm_return_mode[port] = RETURN_QUARTER;
    count_streams(port, feeders, ids);
    waited = 0;
    while (pkt_out_head_cycle[ids[0]] < 0 || pkt_out_head_cycle[ids[1]] < 0) begin
      tb_wait(1);
      if (++waited > CountLimit) begin
        tb_fail($sformatf("the streams to port %0d never started", port));
        return;
      end
    end
    tb_wait(rand_range(4, 40));

    port_reset_enter(port, result);
    reset_went_down(port);
    reset_wait_done(port, "link_reset_counts", result);
    @(negedge clk);
    bfm_return_mode[port] = RETURN_IDEAL;
    port_reset_release(port, 0, stray_dst, 16'(REG_ALLOTMENT_BASE + 4 * VC_STRIDE * port),
                       result);
    port_down_mirror(port, 1'b0);
    reset_check_release(port, 0, "link_reset_counts", result);
    tb_drain(CountLimit);
    drained_book(port);
    flush_book();
  end
  exp_discard_either[port] = 1'b1;
  count_streams(port, feeders, ids);
endtask
