// A global link dies while the terminals' input queues hold unordered packets whose UGAL
// candidate is that link. Once DRAIN_DONE is set no packet for the port may be left in the
// router, so its drain discards stop moving, and every flit that reached the port after the
// death is counted as a drain discard.
`include "fault_helpers.svh"
`include "age_path_helpers.svh"

localparam int DrainAdWatchdog = 200;
localparam int DrainAdWarmUp = 1500;
localparam int DrainAdAfterDone = 3000;
localparam int DrainAdLimit = 20_000;
localparam int DrainAdFollowers = 6;
localparam int DrainAdFollowerLength = 8;
localparam int DrainAdQueued = 4;

// Intermediate groups with an even number leave on the dying link, the others on the next
// global port, so about half of the draws pick the dying link
localparam int DrainAdPort = AdMinLink + 1;

bit drain_ad_stop;
bit drain_ad_undecided;
int drain_ad_count[AdTerminals];
int drain_ad_undecided_ids[$];

// Each terminal sends on VC 0 in class 0, one ordered 33-flit packet and then unordered
// followers, all toward the remote group whose only minimal link is slow
function automatic int drain_ad_packet(input int port);
  int id;
  bit ordered;
  ordered = drain_ad_count[port] % (DrainAdFollowers + 1) == 0;
  drain_ad_count[port]++;
  id = ad_packet(port, AdDest, ordered ? MAX_PKT_LEN : DrainAdFollowerLength, ordered, 0, 0);
  pkt_header[id][48:47] = 2'd0;
  expect_from_model(id);
  return id;
endfunction

// An unordered packet that may meet the dying port has no fixed outcome; it is still checked
// wherever it leaves, and the discards are booked from what never left
function automatic void drain_ad_undecide(input int id);
  if (pkt_header[id][49] || pkt_out_done[id] || pkt_state[id] == PKT_CREATED) return;
  pkt_exp_kind[id] = EXP_ANY;
  pkt_exp_reason[id] = -1;
  drain_ad_undecided_ids.push_back(id);
  if (pkt_state[id] == PKT_SENT) packet_finished(id);
endfunction

task automatic drain_ad_refill();
  int id;
  while (!drain_ad_stop) begin
    for (int p = 0; p < AdTerminals; p++) begin
      while (queued[p] < DrainAdQueued) begin
        id = drain_ad_packet(p);
        sb_queue_packet(id);
        if (drain_ad_undecided) drain_ad_undecide(id);
      end
    end
    tb_wait(4);
  end
endtask

task automatic drain_ad_tables();
  for (int g = 0; g <= AdDest; g++) begin
    cfg_group_entry(g, g != AdGroup, (g == AdDest) ? AdMinLink : DrainAdPort + g % 2, 1);
  end
endtask

task automatic drain_ad_read(input int port, output int total, output int per_vc[NUM_VCS]);
  counter_read(16'(REG_OUT_COUNTER_BASE + 128 * port + 4 * SEL_OUT_DRAIN), total);
  for (int v = 0; v < NUM_VCS; v++) begin
    counter_read(16'(REG_VC_COUNTERS + 256 * port + 32 * KIND_OUT_DISCARD + 4 * v), per_vc[v]);
  end
endtask

task automatic test_drain_adaptive();
  string failures[$];
  int port;
  int waited;
  int dead_cycle;
  int done_cycle;
  int at_done_total;
  int at_done_vc[NUM_VCS];
  int end_total;
  int end_vc[NUM_VCS];
  int expected_vc[NUM_VCS];
  int expected_total;
  int inside_at_done;
  int vanished;
  int vanished_before_dead;
  int cut_on_port;
  int id;
  int vc;

  port = DrainAdPort;
  ad_fabric();
  drain_ad_tables();
  cfg_swap();
  drain_ad_tables();
  cfg_watchdog(DrainAdWatchdog);
  check_fault_counters = 1'b1;

  // The dying port reads as unloaded whatever its credits, so UGAL keeps picking it
  for (int v = 0; v < NUM_VCS; v++) begin
    reg_write(16'(REG_DS_ALLOTMENT_BASE + 4 * (VC_STRIDE * port + v)), 32'h0);
  end
  for (int p = 0; p < AdTerminals; p++) drain_ad_count[p] = 0;
  cfg_adaptive(1'b1);
  bfm_return_mode[AdMinLink] = RETURN_QUARTER;
  $display("drain_adaptive: terminals 0 to %0d to group %0d, link %0d at quarter rate, %0d dies",
           AdTerminals - 1, AdDest, AdMinLink, port);

  drain_ad_stop = 1'b0;
  drain_ad_undecided = 1'b0;
  drain_ad_undecided_ids.delete();
  fork
    drain_ad_refill();
  join_none
  tb_wait(DrainAdWarmUp);

  // From here on an unordered packet may be discarded at the dying port
  @(negedge clk);
  drain_ad_undecided = 1'b1;
  for (id = 1; id < next_id; id++) drain_ad_undecide(id);
  bfm_return_mode[port] = RETURN_STOPPED;

  port_status_wait(REG_LINK_DEAD_LO, port, 1'b1, DrainAdLimit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("LINK_DEAD of port %0d not set %0d cycles after its credits stopped", port,
                      DrainAdLimit));
    return;
  end
  dead_cycle = int'(cycle);
  m_link_dead[port] = 1'b1;
  exp_int_faults[INT_LINK_DEAD] = 1'b1;

  // Heads looked up from here on see the port down
  tb_wait(DownSettle);
  drain_ad_undecided = 1'b0;

  port_status_wait(REG_DRAIN_DONE_LO, port, 1'b1, DrainAdLimit, waited);
  if (waited < 0) begin
    tb_fail($sformatf("DRAIN_DONE of port %0d not set %0d cycles after the death", port,
                      DrainAdLimit));
    return;
  end
  done_cycle = int'(cycle);
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  drain_ad_read(port, at_done_total, at_done_vc);
  inside_at_done = 0;
  foreach (drain_ad_undecided_ids[i]) begin
    id = drain_ad_undecided_ids[i];
    if (pkt_head_cycle[id] >= 0 && pkt_head_cycle[id] <= done_cycle && !pkt_out_done[id]) begin
      inside_at_done++;
    end
  end
  $display("%s", $sformatf({"drain_adaptive: LINK_DEAD read at %0d, DRAIN_DONE at %0d, %0d ",
                            "drain discards then, %0d unordered packets still inside"},
                           dead_cycle, done_cycle, at_done_total, inside_at_done));

  // The followers behind the ordered packets reach the front of their queues
  tb_wait(DrainAdAfterDone);
  drain_ad_stop = 1'b1;
  tb_wait(5);
  // A packet taken back is counted off as it was counted on
  foreach (drain_ad_undecided_ids[i]) begin
    if (pkt_state[drain_ad_undecided_ids[i]] == PKT_QUEUED) begin
      expect_from_model(drain_ad_undecided_ids[i]);
    end
  end
  for (int p = 0; p < AdTerminals; p++) sb_withdraw_queued(p);
  @(negedge clk);
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(DrainAdLimit * 4);

  // What never left was discarded at the dead port, on the VC of a non-minimal global hop
  for (int v = 0; v < NUM_VCS; v++) expected_vc[v] = 0;
  vanished = 0;
  vanished_before_dead = 0;
  cut_on_port = 0;
  foreach (drain_ad_undecided_ids[i]) begin
    id = drain_ad_undecided_ids[i];
    if (pkt_state[id] == PKT_CREATED) continue;
    if (pkt_out_port[id] < 0) begin
      vc = int'(pkt_header[id][46]) * NUM_LEVELS + clamp_level(1);
      expected_vc[vc] += pkt_flits_sent[id];
      nonminimal_out[pkt_src[id]]++;
      vanished++;
      if (pkt_head_cycle[id] <= dead_cycle) vanished_before_dead++;
    end else if (pkt_out_port[id] == port && pkt_flits_out[id] < pkt_flits_sent[id]) begin
      expected_vc[pkt_out_vc[id]] += pkt_flits_sent[id] - pkt_flits_out[id];
      cut_on_port++;
    end else if (pkt_flits_out[id] != pkt_flits_sent[id] || pkt_out_poison[id]) begin
      failures.push_back($sformatf("%s left port %0d with %0d of %0d flits", pkt_text(id),
                                   pkt_out_port[id], pkt_flits_out[id], pkt_flits_sent[id]));
    end
  end
  expected_total = 0;
  for (int v = 0; v < NUM_VCS; v++) begin
    exp_drain_discard[port][v] += expected_vc[v];
    expected_total += expected_vc[v];
  end
  drain_ad_read(port, end_total, end_vc);
  $display("%s", $sformatf({"drain_adaptive: %0d packets never left (%0d of them arrived ",
                            "before the death was read), %0d cut on port %0d; drain discards ",
                            "%0d, expected %0d, %0d of them after DRAIN_DONE"}, vanished,
                           vanished_before_dead, cut_on_port, port, end_total, expected_total,
                           end_total - at_done_total));
  tb_figure("drain_adaptive_discards_after_done", real'(end_total - at_done_total), "<=", 0.0);
  tb_figure("drain_adaptive_discards_expected", real'(expected_total), ">", 0.0);
  tb_figure("drain_adaptive_discards_counted", real'(end_total), "==", real'(expected_total));

  if (end_total != expected_total) begin
    failures.push_back($sformatf("port %0d counted %0d drain discards, the pins show %0d", port,
                                 end_total, expected_total));
  end
  for (int v = 0; v < NUM_VCS; v++) begin
    if (end_vc[v] != expected_vc[v]) begin
      failures.push_back($sformatf("port %0d vc %0d counted %0d discards, the pins show %0d", port,
                                   v, end_vc[v], expected_vc[v]));
    end
  end
  if (end_total != at_done_total) begin
    failures.push_back($sformatf({"port %0d discarded %0d flits after DRAIN_DONE was read at ",
                                  "cycle %0d"}, port, end_total - at_done_total, done_cycle));
  end
  if (vanished == 0) failures.push_back("no packet reached the dead port; nothing was tested");
  foreach (failures[i]) $display("drain_adaptive: %s", failures[i]);
  if (failures.size() != 0) age_end_checks_then_fail(failures[0]);
endtask
