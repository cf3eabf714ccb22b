// A link dies while packets for it and for a live output of its column share one input list
// at several inputs
`include "fault_helpers.svh"

localparam int Dr14Inputs = 3;
localparam int Dr14Watchdog = 400;
localparam int Dr14StallCredits = 8;
localparam int Dr14Limit = 6000;
localparam int Dr14VcAllotment = 144;
localparam int Dr14OtherAllotment = 16;
localparam int Dr14AfterLength = 4;

// Lengths in list order: even places go to the dying output, odd places to the live one
localparam int Dr14Lengths[8] = '{MAX_PKT_LEN, 8, 8, MAX_PKT_LEN, 16, 4, MAX_PKT_LEN, 2};

int dr14_watch_port = -1;
int dr14_last_activity = -1;

// Last credit or real flit on the dying output; an error tail is not activity
always @(posedge clk) begin
  if (dr14_watch_port >= 0) begin
    if ((tx_valid[dr14_watch_port] &&
         !(tx_tail[dr14_watch_port] && tx_poison[dr14_watch_port] &&
           tx_data[dr14_watch_port] == '0)) || tx_credit[dr14_watch_port] != '0) begin
      dr14_last_activity = int'(cycle);
    end
  end
end

task automatic test_dr14_dead_in_column();
  string failures[$];
  logic [HEADER_W-1:0] header;
  int dead_port;
  int live_port;
  int warm_port;
  int column;
  int inputs[Dr14Inputs];
  int taken[$];
  int dead_ids[$];
  int live_ids[$];
  int id;
  int wire_id;
  int waited;
  int dead_cycle;
  int done_cycle;
  int last_head;
  int at_done_total;
  int end_total;
  int expected_vc[NUM_VCS];
  int expected_total;
  int queued_at_death;

  // Dying and live output in one column, inputs in other rows
  cfg_terminal_fabric();
  cfg_watchdog(Dr14Watchdog);
  check_fault_counters = 1'b1;
  column = rand_range(0, TILE_COLS - 1);
  dead_port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + column;
  do live_port = rand_range(0, TILE_ROWS - 1) * TILE_COLS + column; while (live_port == dead_port);
  taken.push_back(dead_port);
  taken.push_back(live_port);
  for (int k = 0; k < Dr14Inputs; k++) begin
    do inputs[k] = draw_free_port(taken); while (inputs[k] / TILE_COLS == dead_port / TILE_COLS);
    taken.push_back(inputs[k]);
  end
  warm_port = draw_free_port(taken);
  wire_id = 0;
  $display("dr14: dying output %0d, live output %0d (column %0d), inputs %0d %0d %0d", dead_port,
           live_port, column, inputs[0], inputs[1], inputs[2]);

  // Each input holds its whole sequence, so every head is looked up long before the death.
  // Credits granted before an allotment cut stay with the partner and would keep the total
  // committed at the buffer size, so the link is dropped for a few cycles and granted anew.
  for (int k = 0; k < Dr14Inputs; k++) begin
    for (int v = 1; v < NUM_VCS; v++) cfg_allotment(inputs[k], v, Dr14OtherAllotment);
    cfg_allotment(inputs[k], 0, Dr14VcAllotment);
  end
  @(negedge clk);
  for (int k = 0; k < Dr14Inputs; k++) bfm_partner_ready[inputs[k]] = 1'b0;
  tb_wait(8);
  @(negedge clk);
  for (int k = 0; k < Dr14Inputs; k++) bfm_partner_ready[inputs[k]] = 1'b1;
  tb_wait(2 * Dr14VcAllotment);
  for (int k = 0; k < Dr14Inputs; k++) begin
    if (bfm_credits_held[inputs[k]][0] != Dr14VcAllotment) begin
      tb_fail($sformatf("stimulus: partner of input %0d holds %0d VC-0 credits, allotment %0d",
                        inputs[k], bfm_credits_held[inputs[k]][0], Dr14VcAllotment));
      return;
    end
  end

  // The dying output keeps a few credits, which the first packet to own its VC spends
  bfm_set_allotment(dead_port, 0, Dr14StallCredits);
  header = hdr_make(terminal_address(dead_port), terminal_address(warm_port),
                    DS_ALLOTMENT_RESET - Dr14StallCredits, 0);
  pkt_send(pkt_create(warm_port, 0, header));
  tb_drain(4000);
  output_wait_owed(dead_port, 0);
  @(negedge clk);
  bfm_return_mode[dead_port] = RETURN_STOPPED;
  dr14_watch_port = dead_port;

  // One list per input: VC 0, class 0, the shared column
  for (int k = 0; k < Dr14Inputs; k++) begin
    for (int n = 0; n < $size(Dr14Lengths); n++) begin
      header = hdr_make(terminal_address((n % 2 == 0) ? dead_port : live_port),
                        terminal_address(inputs[k]), Dr14Lengths[n], 0, 0);
      id = pkt_create(inputs[k], 0, header);
      pkt_send(id);
      if (n % 2 == 0) dead_ids.push_back(id);
      else live_ids.push_back(id);
    end
  end

  // The first packet to own the link VC spends the credits and stays open on the wire, so it
  // will end with an error tail
  waited = 0;
  while (wire_id == 0) begin
    tb_wait(1);
    foreach (dead_ids[i]) begin
      if (pkt_out_port[dead_ids[i]] == dead_port && !pkt_out_done[dead_ids[i]] &&
          pkt_flits_out[dead_ids[i]] == Dr14StallCredits) begin
        wire_id = dead_ids[i];
      end
    end
    if (++waited > Dr14Watchdog / 2) begin
      tb_fail($sformatf("no packet spent the %0d credits of port %0d", Dr14StallCredits,
                        dead_port));
      return;
    end
  end
  sb_expect_poison(wire_id, -1, -1);

  // The watchdog declares the link dead
  port_status_wait(REG_LINK_DEAD_LO, dead_port, 1'b1, Dr14Limit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("LINK_DEAD of port %0d not set %0d cycles after the stall", dead_port,
                      Dr14Limit));
    return;
  end
  dead_cycle = int'(cycle);
  last_head = -1;
  for (id = dead_ids[0]; id < next_id; id++) begin
    if (pkt_head_cycle[id] > last_head) last_head = pkt_head_cycle[id];
  end
  queued_at_death = 0;
  foreach (dead_ids[i]) if (pkt_out_port[dead_ids[i]] < 0) queued_at_death++;
  $display("dr14: last activity on %0d at %0d, LINK_DEAD read at %0d, last head in at %0d",
           dead_port, dr14_last_activity, dead_cycle, last_head);
  if (last_head < 0 || last_head >= dr14_last_activity + Dr14Watchdog) begin
    tb_fail("stimulus: a head entered the router after the death could have been declared");
    return;
  end
  port_down_mirror(dead_port, 1'b1);
  sb_port_down(dead_port, dr14_last_activity + Dr14Watchdog);
  exp_int_faults[INT_LINK_DEAD] = 1'b1;

  // Drain completes once every input's queued packets for the port have gone
  port_status_wait(REG_DRAIN_DONE_LO, dead_port, 1'b1, Dr14Limit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("DRAIN_DONE of port %0d not set %0d cycles after the death", dead_port,
                      Dr14Limit));
    return;
  end
  done_cycle = int'(cycle);
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  counter_read(16'(REG_OUT_COUNTER_BASE + 128 * dead_port + 4 * SEL_OUT_DRAIN), at_done_total);

  // Re-enable at once; a packet for the port still in the router would now leave on it
  @(negedge clk);
  bfm_return_mode[dead_port] = RETURN_IDEAL;
  link_reenable(dead_port);
  tb_wait(DownSettle);
  port_down_mirror(dead_port, 1'b0);
  dr14_watch_port = -1;
  for (int k = 0; k < Dr14Inputs; k++) begin
    header = hdr_make(terminal_address(dead_port), terminal_address(inputs[k]), Dr14AfterLength,
                      0, 0);
    pkt_send(pkt_create(inputs[k], 0, header));
  end
  tb_drain(Dr14Limit);

  // What never left on the port was discarded there, counted per VC
  expected_total = 0;
  for (int v = 0; v < NUM_VCS; v++) begin
    expected_vc[v] = sb_down_discards(dead_port, v);
    exp_drain_discard[dead_port][v] += expected_vc[v];
    expected_total += expected_vc[v];
  end
  counter_read(16'(REG_OUT_COUNTER_BASE + 128 * dead_port + 4 * SEL_OUT_DRAIN), end_total);
  $display("%s", $sformatf({"dr14: %0d of %0d packets for port %0d still queued at the death, ",
                            "DRAIN_DONE read at %0d, drain discards %0d then and %0d at the ",
                            "end, %0d expected"}, queued_at_death, dead_ids.size(), dead_port,
                           done_cycle, at_done_total, end_total, expected_total));
  tb_figure("dr14_drain_discards", real'(end_total), "==", real'(expected_total));
  tb_figure("dr14_discards_after_done", real'(end_total - at_done_total), "==", 0.0);

  foreach (live_ids[i]) begin
    if (!pkt_out_done[live_ids[i]]) failures.push_back({pkt_text(live_ids[i]), " never left"});
  end
  if (queued_at_death == 0) failures.push_back("stimulus: no packet for the port was queued");
  if (end_total != expected_total) begin
    failures.push_back($sformatf("port %0d counted %0d drain discards, %0d expected", dead_port,
                                 end_total, expected_total));
  end
  if (end_total != at_done_total) begin
    failures.push_back($sformatf("%0d flits discarded at port %0d after DRAIN_DONE",
                                 end_total - at_done_total, dead_port));
  end
  foreach (failures[i]) $display("dr14: %s", failures[i]);
  if (failures.size() != 0) tb_fail(failures[0]);
endtask
