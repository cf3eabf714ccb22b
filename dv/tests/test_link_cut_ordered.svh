// A parallel global link is cut under ordered and unordered traffic: ordered flows hashed to it
// are dropped as ordered dead until software re-enables it, unordered packets take the next
// live link, and flows on the live links never move
`include "fault_helpers.svh"

localparam int CutFlows = 48;
localparam int CutGroupA = 7;
localparam int CutBaseA = 40;
localparam int CutCountA = 4;
localparam int CutGroupB = 9;
localparam int CutBaseB = 61;
localparam int CutCountB = 5;
localparam int CutLink = CutBaseA + 2;
localparam int CutWatchdog = 300;
localparam int CutDeclareLimit = 6000;
localparam int CutDownTime = 1500;
localparam int CutUpTime = 1000;

int cut_flow_input[CutFlows];
int cut_flow_vc[CutFlows];
int cut_flow_group[CutFlows];
logic [HEADER_W-1:0] cut_flow_header[CutFlows];
int cut_flow_pick[CutFlows];
int cut_flow_ids[CutFlows][$];
bit cut_flow_paused[CutFlows];
bit cut_running = 1'b0;

function automatic int cut_live_pick(input int flow);
  route_t route;
  logic [NUM_PORTS-1:0] dead;
  dead = m_link_dead;
  m_link_dead = '0;
  route = model_route(header_t'(cut_flow_header[flow]), cut_flow_input[flow], cut_flow_vc[flow],
                      m_bank);
  m_link_dead = dead;
  return (route.kind == ROUTE_OK) ? route.port : -1;
endfunction

// Flow packets and unordered packets to both groups, a few queued per input
task automatic cut_traffic();
  logic [HEADER_W-1:0] header;
  int id;
  int src;
  int mclass;
  int live;
  while (cut_running) begin
    for (int f = 0; f < CutFlows; f++) begin
      if (cut_flow_paused[f] || !traffic_to[cut_flow_pick[f]]) continue;
      if (queued[cut_flow_input[f]] >= 4) continue;
      header = cut_flow_header[f];
      header[LEN_W+39:40] = LEN_W'(rand_range(2, 8));
      id = pkt_create(cut_flow_input[f], cut_flow_vc[f], header);
      pkt_live_port[id] = cut_flow_pick[f];
      cut_flow_ids[f].push_back(id);
      sb_queue_packet(id);
    end
    for (int n = 0; n < 16; n++) begin
      src = rand_range(2, 31);
      if (queued[src] >= 4) continue;
      mclass = rand_range(0, 1);
      header = hdr_make(int'(make_address((n % 2) ? CutGroupA : CutGroupB, rand_range(0, 31),
                                          rand_range(0, 63))),
                        int'(make_address(0, 0, src)), rand_range(2, 8), mclass,
                        rand_range(0, NUM_SCLASSES - 1), 1'b0);
      id = pkt_create(src, mclass * NUM_LEVELS, header);
      live = live_port(id);
      if (live < 0 || !traffic_to[live]) continue;
      pkt_live_port[id] = live;
      sb_queue_packet(id);
    end
    tb_wait(8);
  end
endtask

// Every packet of the flows toward one group has left or been dropped
task automatic cut_quiesce_group(input int group, input int limit = 20000);
  bit busy;
  int waited;
  for (int f = 0; f < CutFlows; f++) if (cut_flow_group[f] == group) cut_flow_paused[f] = 1'b1;
  waited = 0;
  do begin
    tb_wait(8);
    waited += 8;
    busy = 1'b0;
    for (int f = 0; f < CutFlows && !busy; f++) begin
      if (cut_flow_group[f] != group) continue;
      foreach (cut_flow_ids[f][k]) if (!pkt_done[cut_flow_ids[f][k]]) busy = 1'b1;
    end
  end while (busy && waited < limit);
  if (busy) sb_error($sformatf("flows toward group %0d never went quiet", group));
endtask

task automatic test_link_cut_ordered();
  logic [NUM_INT_CAUSES-1:0] int_status;
  int dead_cycle;
  int waited;
  int port;
  int id;
  int on_link;
  int dropped;
  int rerouted;
  int stayed;
  int before_death;

  // Terminal inputs 2 to 31; global links 32 to 63 and 0, 1 so that entry B wraps
  cfg_field_widths(6, 5, 9);
  cfg_router_id(0, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    m_role[p] = (p >= 2 && p < 32) ? 2'(ROLE_TERMINAL) : 2'(ROLE_GLOBAL);
  end
  cfg_roles_write();
  for (int bank = 0; bank < 2; bank++) begin
    cfg_group_entry(CutGroupA, 1'b1, CutBaseA, CutCountA);
    cfg_group_entry(CutGroupB, 1'b1, CutBaseB, CutCountB);
    if (bank == 0) cfg_swap();
  end
  cfg_watchdog(CutWatchdog);
  check_fault_counters = 1'b1;
  traffic_setup(1'b0);

  // Ordered flows, with at least a few on the link that will be cut
  on_link = 0;
  for (int f = 0; f < CutFlows; f++) begin
    int mclass;
    mclass = rand_range(0, 1);
    cut_flow_input[f] = rand_range(2, 31);
    cut_flow_vc[f] = mclass * NUM_LEVELS;
    cut_flow_group[f] = (f % 2 == 0 || f < 8) ? CutGroupA : CutGroupB;
    do begin
      cut_flow_header[f] = hdr_make(int'(make_address(cut_flow_group[f], rand_range(0, 31),
                                                      rand_range(0, 63))),
                                    int'(make_address(0, 0, cut_flow_input[f])), 4, mclass,
                                    rand_range(0, NUM_SCLASSES - 1), 1'b1);
      cut_flow_pick[f] = cut_live_pick(f);
    end while (f < 8 && cut_flow_pick[f] != CutLink);
    if (cut_flow_pick[f] < 0) sb_error($sformatf("flow %0d has no route", f));
    if (cut_flow_pick[f] == CutLink) on_link++;
    cut_flow_paused[f] = 1'b0;
  end
  $display("link_cut: link %0d, %0d of %0d flows on it", CutLink, on_link, CutFlows);

  // Traffic on every link, then the cut link's partner stops returning credits
  cut_running = 1'b1;
  fork
    cut_traffic();
  join_none
  tb_wait(800);
  traffic_fence(CutLink);
  @(negedge clk);
  bfm_return_mode[CutLink] = RETURN_STOPPED;
  before_death = next_id;

  // One 33-flit packet is more than any link VC holds credits for, so the link starves
  do begin
    int src;
    src = rand_range(2, 31);
    id = pkt_create(src, 0, hdr_make(int'(make_address(CutGroupA, rand_range(0, 31),
                                                       rand_range(0, 63))),
                                     int'(make_address(0, 0, src)), MAX_PKT_LEN, 0));
  end while (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != CutLink);
  pkt_live_port[id] = CutLink;
  pkt_send(id);

  // From here every packet on its way to the link may be cut by the death
  while (pkt_state[id] == PKT_QUEUED) tb_wait(1);
  void'(release_toward(CutLink));

  // The watchdog declares it dead; everything routed to it before is drained
  port_status_wait(REG_LINK_DEAD_LO, CutLink, 1'b1, CutDeclareLimit, waited);
  dead_cycle = int'(cycle);
  if (waited < 0) begin
    tb_fail($sformatf("LINK_DEAD of port %0d not set %0d cycles after the cut", CutLink,
                      CutDeclareLimit));
    return;
  end
  port_down_mirror(CutLink, 1'b1);
  $display("link_cut: LINK_DEAD of port %0d read as set in cycle %0d", CutLink, dead_cycle);
  exp_int_faults[INT_LINK_DEAD] = 1'b1;
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  tb_wait(DownSettle);

  // While it is down, its ordered flows are dropped and unordered packets take the next link
  traffic_to[CutLink] = 1'b1;
  tb_wait(CutDownTime);
  int_status_read(int_status);
  if (!int_status[INT_LINK_DEAD] || !int_status[INT_DRAIN_DONE]) begin
    sb_error($sformatf("INT_STATUS 0x%05h lacks link dead or drain done", int_status));
  end

  // Repair, quiesce the ordered flows toward the group behind the link, then re-enable
  @(negedge clk);
  bfm_return_mode[CutLink] = RETURN_IDEAL;
  traffic_fence(CutLink);
  cut_quiesce_group(CutGroupA);
  link_reenable(CutLink);
  tb_wait(DownSettle);
  port_down_mirror(CutLink, 1'b0);
  traffic_to[CutLink] = 1'b1;
  for (int f = 0; f < CutFlows; f++) cut_flow_paused[f] = 1'b0;
  tb_wait(CutUpTime);
  cut_running = 1'b0;
  tb_wait(10);
  tb_drain(40000);
  drained_book(CutLink);

  // The rule, packet by packet: flows on live links stayed, the cut link's flows were dropped
  // only while it was down, and unordered packets never used it then
  dropped = 0;
  rerouted = 0;
  stayed = 0;
  for (int f = 0; f < CutFlows; f++) begin
    foreach (cut_flow_ids[f][k]) begin
      id = cut_flow_ids[f][k];
      port = pkt_out_port[id];
      if (pkt_exp_kind[id] == EXP_ANY) continue;
      if (cut_flow_pick[f] != CutLink) begin
        stayed++;
        if (port != cut_flow_pick[f]) begin
          sb_error($sformatf("flow %0d on live link %0d: %s left on port %0d", f,
                            cut_flow_pick[f], pkt_text(id), port));
        end
      end else if (pkt_exp_kind[id] == EXP_DROP) begin
        dropped++;
        if (pkt_exp_reason[id] != REASON_ORDERED_DEAD || port >= 0) begin
          sb_error($sformatf("flow %0d on the cut link: %s reason %0d left on port %0d", f,
                            pkt_text(id), pkt_exp_reason[id], port));
        end
      end else if (port != CutLink) begin
        sb_error($sformatf("flow %0d: %s left on port %0d", f, pkt_text(id), port));
      end
    end
  end
  for (id = before_death; id < next_id; id++) begin
    if (pkt_live_port.exists(id) && pkt_live_port[id] == CutLink && !pkt_header[id][49] &&
        pkt_exp_kind[id] == EXP_DELIVER && pkt_out_port[id] != CutLink) begin
      rerouted++;
    end
  end
  $display("link_cut: %0d flow packets stayed, %0d dropped as ordered dead, %0d unordered rerouted",
           stayed, dropped, rerouted);
  tb_figure("link_cut_ordered_dead_drops", real'(dropped), ">", 0.0);
  if (dropped == 0 || rerouted == 0 || stayed == 0) begin
    sb_error("the run left one class of packets empty");
  end
endtask
