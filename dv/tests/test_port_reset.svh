// Port reset in mid-traffic on a terminal, a local and a global port, and an input reset while
// its flits still sit in row buffers
`include "fault_helpers.svh"

localparam int ResetMinTime = 96;
localparam int ResetProbeAllotment = 4;
localparam int ResetProbeWait = 200;
localparam int ResetTrafficBefore = 600;
localparam int ResetTrafficAfter = 800;
localparam int ResetDoneLimit = 20000;

// Ports of each role in the mixed fabric that the tables and roles reach. The mixed fabric
// gives every four ports one local and one global port, so the reduced build has ports 2 and 3.
localparam int ResetPortQuads = NUM_PORTS / 4;

function automatic int reset_pick_port(input int role);
  int port;
  case (role)
    ROLE_LOCAL: begin
      do port = 4 * rand_range(0, ResetPortQuads - 1) + 2; while (port == 4 * MIXED_ROUTER + 2);
    end
    ROLE_GLOBAL: begin
      // Odd groups other than ours have two links, local 4g + 2 and global 4g + 3
      if (ResetPortQuads > 2 * 5 + 1) begin
        do port = 4 * (2 * rand_range(0, 5) + 1) + 3; while (port == 4 * MIXED_GROUP + 3);
      end else begin
        port = 4 * (ResetPortQuads - 1) + 3;
      end
    end
    default: port = 4 * rand_range(0, ResetPortQuads - 1) + rand_range(0, 1);
  endcase
  return port;
endfunction

// A group whose entry holds a global port. Group g reaches ports (4g + 2) mod NUM_PORTS and,
// for odd g, the port above it, so with fewer ports than groups group 1 reaches port 3.
function automatic int reset_global_group(input int port);
  return (ResetPortQuads > 2 * 5 + 1) ? (port - 3) / 4 : 1;
endfunction

// A deliverable packet from src that the model sends out on port
function automatic int reset_packet_to(input int src, input int port, input int length);
  int id;
  for (int attempt = 0; attempt < 2000; attempt++) begin
    id = traffic_mixed ? mixed_packet(src, length) :
        pkt_create(src, 0, hdr_make(terminal_address(port), terminal_address(src), length, 0));
    set_ordered(id, 1'b0);
    if (pkt_exp_kind[id] == EXP_DELIVER && pkt_exp_port[id] == port) return id;
  end
  sb_error($sformatf("no packet from %0d routes to port %0d", src, port));
  return 0;
endfunction

// Heads toward a port in reset, ordered and unordered, whose expectation the model gives: a
// terminal or in-group output is unroutable, a group-table pick is ordered dead or moves on
task automatic reset_down_packets(input int src, input int port, input int count);
  logic [HEADER_W-1:0] header;
  int id;
  int dst;
  for (int n = 0; n < count; n++) begin
    for (int attempt = 0; attempt < 500; attempt++) begin
      case (int'(m_role[port]))
        ROLE_TERMINAL: dst = int'(make_address(MIXED_GROUP, MIXED_ROUTER, port));
        ROLE_LOCAL: dst = int'(make_address(MIXED_GROUP, (port - 2) / 4, rand_range(0, 63)));
        default: dst = int'(make_address(reset_global_group(port), rand_range(0, 15),
                                         rand_range(0, 63)));
      endcase
      header = hdr_make(dst, int'(make_address(rand_range(0, 1023), rand_range(0, 15), src)),
                        rand_range(1, 8), 0, rand_range(0, NUM_SCLASSES - 1), n % 2);
      id = pkt_create(src, 0, header);
      if (live_port(id) == port) break;
    end
    pkt_live_port[id] = port;
    pkt_send(id);
  end
endtask

// Called in the first half cycle after ready falls, before the partner has seen it. Packets
// open at the input are truncated with reason link down; a head on the pins now is not taken.
function automatic void reset_count_open(input int port);
  int open;
  int pins_id;
  pins_id = rx_valid[port] ? flit_id(rx_data[port]) : 0;
  open = 0;
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (pkt_src[id] == port && pkt_state[id] == PKT_SENDING && !pkt_done[id] && id != pins_id)
      open++;
  end
  if (pins_id != 0 && rx_head[port]) exp_in_count[port][CNT_IN_PACKETS]--;
  else if (pins_id != 0) open++;
  exp_in_count[port][REASON_LINK_DOWN] += open;
endfunction

// Ready fell: the port is down and everything toward it or from it may be cut
function automatic void reset_went_down(input int port);
  flush_mark(port);
  reset_count_open(port);
  void'(release_toward(port));
  void'(release_from(port));
  port_down_mirror(port, 1'b1);
endfunction

// Wait for RESET_DONE and its interrupt cause
task automatic reset_wait_done(input int port, input string label,
                               inout port_reset_result_t result);
  logic [NUM_INT_CAUSES-1:0] int_status;
  int waited;
  port_status_wait(REG_RESET_DONE_LO, port, 1'b1, ResetDoneLimit, waited);
  result.done_cycle = int'(cycle);
  if (waited < 0) begin
    tb_fail($sformatf("%s: RESET_DONE of port %0d not set after %0d cycles", label, port,
                      ResetDoneLimit));
    return;
  end
  int_status_read(int_status);
  if (!int_status[INT_RESET_DONE]) sb_error($sformatf("%s: INT_STATUS lacks reset done", label));
  exp_int_faults[INT_RESET_DONE] = 1'b1;
  exp_int_faults[INT_DRAIN_DONE] = 1'b1;
  if (ready[port]) sb_error($sformatf("%s: ready rose before the release", label));
endtask

// Timing at the pins and the first cycle after the release
task automatic reset_check_release(input int port, input int read_vc, input string label,
                                   input port_reset_result_t result);
  $display("%s: port %0d reset written %0d, ready low %0d, done seen %0d", label, port,
           result.write_cycle, result.low_cycle, result.done_cycle);
  $display("%s: release written %0d, ready high %0d, %0d stale flits", label,
           result.release_cycle, result.high_cycle, result.stale_flits);
  tb_figure({label, "_ready_fall_after_write"}, real'(result.low_cycle - result.write_cycle),
            "<=", 4.0);
  tb_figure({label, "_ready_low_cycles"}, real'(result.high_cycle - result.low_cycle), ">=",
            real'(m_reset_min_time));
  tb_figure({label, "_ready_rise_after_release"},
            real'(result.high_cycle - result.release_cycle), "<=", 4.0);
  if (result.low_cycle - result.write_cycle < 1 || result.low_cycle - result.write_cycle > 4) begin
    sb_error($sformatf("%s: ready fell %0d cycles after pready of the reset write", label,
                      result.low_cycle - result.write_cycle));
  end
  if (result.high_cycle - result.low_cycle < m_reset_min_time) begin
    sb_error($sformatf("%s: ready low for %0d cycles, minimum %0d", label,
                      result.high_cycle - result.low_cycle, m_reset_min_time));
  end
  if (result.high_cycle - result.release_cycle < 1 || result.high_cycle - result.release_cycle > 4)
  begin
    sb_error($sformatf("%s: ready rose %0d cycles after pready of the release", label,
                      result.high_cycle - result.release_cycle));
  end
  if (result.first_flit_id == 0) sb_error($sformatf("%s: no flit in the first cycle", label));
  if (result.first_read_error || result.first_read != 32'(m_allotment[port][read_vc])) begin
    sb_error($sformatf("%s: first-cycle read of ALLOTMENT 0x%08h pslverr %b, expected %0d",
                      label, result.first_read, result.first_read_error,
                      m_allotment[port][read_vc]));
  end

  // The first-cycle flit is taken on a link with no credit granted yet, so it is a counted drop.
  // The first-cycle credit is taken too, and the partner holds one credit back for it.
  flits_in[port]++;
  exp_in_count[port][REASON_NO_CREDIT]++;
  while (!bfm_link_up[port]) @(negedge clk);
  bfm_router_holds[port][read_vc]++;
  bfm_reclaim[port][read_vc]++;
endtask

// The output may send exactly the partner's fresh grants and the first-cycle credit
task automatic reset_probe_credits(input int port, input int probe_id, input int stray_vc,
                                   input string label);
  int probe_vc;
  int waited;
  int sent_before;
  int sent;
  probe_vc = pkt_exp_vc[probe_id];
  waited = 0;
  while (!bfm_link_up[port] || bfm_owed[port][probe_vc] != 0 ||
         bfm_router_holds[port][probe_vc] != ResetProbeAllotment + (stray_vc == probe_vc)) begin
    @(negedge clk);
    if (++waited > 2000) begin
      tb_fail($sformatf("%s: partner never granted its fresh allotment", label));
      return;
    end
  end
  @(negedge clk);
  bfm_return_mode[port] = RETURN_STOPPED;
  sent_before = flits_out_vc[port][probe_vc];
  pkt_send(probe_id);
  waited = 0;
  while (flits_out_vc[port][probe_vc] - sent_before < ResetProbeAllotment + (stray_vc == probe_vc)
         && waited < ResetDoneLimit) begin
    tb_wait(8);
    waited += 8;
  end
  tb_wait(ResetProbeWait);
  sent = flits_out_vc[port][probe_vc] - sent_before;
  if (sent != ResetProbeAllotment + (stray_vc == probe_vc)) begin
    sb_error($sformatf("%s: output %0d vc %0d sent %0d flits on %0d fresh credits%s", label, port,
                      probe_vc, sent, ResetProbeAllotment,
                      (stray_vc == probe_vc) ? " and the first-cycle credit" : ""));
  end
  @(negedge clk);
  bfm_return_mode[port] = RETURN_IDEAL;
  bfm_set_allotment(port, probe_vc, DS_ALLOTMENT_RESET);
endtask

// One port reset in mid-traffic with the checks common to every role; returns the VC of the
// flit sent in the first cycle after the release and the cycle ready rose
task automatic port_reset_one(input int port, input int probe_src, input string label,
                              output int stray_vc, output int high_cycle);
  port_reset_result_t result;
  int probe_id;
  int stray_dst;

  // Slow downstream credits keep packets queued toward the port when the reset hits
  bfm_return_mode[port] = RETURN_QUARTER;
  tb_wait(ResetTrafficBefore);

  // The probe packet fixes the link VC whose fresh credits are counted after the release. The
  // stray flits and credits use that VC too, which is a legal arrival VC of every role, so the
  // probe also shows that the credit of the first cycle after the release was taken. The stray
  // flits go to a port other than this one.
  probe_id = reset_packet_to(probe_src, port, 12);
  stray_vc = pkt_exp_vc[probe_id];
  stray_dst = port ^ 4;

  // No head toward the port may meet the cycles in which it goes down
  traffic_fence(port);
  port_reset_enter(port, result);
  reset_went_down(port);
  reset_stale_on = 1'b1;
  fork
    reset_stale_feeder(port, stray_vc, stray_dst);
  join_none

  // While the port is down, heads toward it are dropped or take the next live link
  tb_wait(DownSettle);
  traffic_to[port] = 1'b1;
  reset_down_packets(probe_src, port, 6);
  reset_wait_done(port, label, result);

  // Release with no head toward the port in flight, and fresh credits counted on a small
  // allotment
  traffic_fence(port);
  reset_stale_on = 1'b0;
  tb_wait(2);
  result.stale_flits = reset_stale_flits;
  bfm_allotment[port][pkt_exp_vc[probe_id]] = ResetProbeAllotment;
  bfm_return_mode[port] = RETURN_IDEAL;
  port_reset_release(port, stray_vc, stray_dst,
                     16'(REG_ALLOTMENT_BASE + 4 * (VC_STRIDE * port + stray_vc)), result);
  port_down_mirror(port, 1'b0);
  reset_check_release(port, stray_vc, label, result);
  reset_probe_credits(port, probe_id, stray_vc, label);
  traffic_to[port] = 1'b1;
  high_cycle = result.high_cycle;
endtask

// After the release the port carries whole packets both ways again
function automatic void reset_check_resumed(input int port, input int high_cycle,
                                            input string label);
  int sent;
  int received;
  sent = 0;
  received = 0;
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (!pkt_out_done[id] || pkt_out_poison[id] || pkt_out_head_cycle[id] <= high_cycle) continue;
    if (pkt_src[id] == port && pkt_head_cycle[id] > high_cycle) received++;
    if (pkt_out_port[id] == port) sent++;
  end
  $display("%s: after the release input %0d delivered %0d packets, output %0d sent %0d", label,
           port, received, port, sent);
  if (received == 0 || sent == 0) begin
    sb_error($sformatf("%s: port %0d carried no whole packet in one direction after the release",
                      label, port));
  end
endfunction

task automatic port_reset_test(input int role, input string label);
  int port;
  int probe_src;
  int first_cycle_vc;
  int high_cycle;

  cfg_mixed_fabric();
  cfg_reset_min_time(ResetMinTime);
  check_fault_counters = 1'b1;
  port = reset_pick_port(role);
  do probe_src = 4 * rand_range(0, ResetPortQuads - 1) + rand_range(0, 1);
  while (probe_src == port);
  $display("%s: port %0d (role %0d), probe from %0d", label, port, role, probe_src);

  traffic_setup(1'b1);
  traffic_ordered_percent = 25;
  traffic_no_self = 1'b1;
  traffic_start();
  port_reset_one(port, probe_src, label, first_cycle_vc, high_cycle);
  tb_wait(ResetTrafficAfter);
  traffic_end();
  tb_drain(40000);
  drained_book(port);
  reset_check_resumed(port, high_cycle, label);
  exp_discard_either[port] = 1'b1;

  // Counter checks from here on report every mismatch, not only the first
  max_errors = 50;
  flush_book();
  flush_check_discards(first_cycle_vc);
endtask

task automatic test_port_reset_terminal();
  port_reset_test(ROLE_TERMINAL, "port_reset_terminal");
endtask

task automatic test_port_reset_local();
  port_reset_test(ROLE_LOCAL, "port_reset_local");
endtask

task automatic test_port_reset_global();
  port_reset_test(ROLE_GLOBAL, "port_reset_global");
endtask

// Input reset while its packets fill row buffers toward three stalled outputs. The input can
// only end them once the outputs move again, and its row-bus credits must all come back.
localparam int RowbufTargets = (TILE_COLS > 3) ? 3 : TILE_COLS - 1;
localparam int RowbufStallAllotment = 2;
localparam int RowbufHoldLow = 300;

task automatic test_port_reset_rowbuf();
  port_reset_result_t result;
  logic [NUM_PORTS-1:0] done_bits;
  logic [HEADER_W-1:0] header;
  int port;
  int targets[RowbufTargets];
  int taken[$];
  int ids[$];
  int id;
  int stream_id;
  int stream_cycles;
  int stray_dst;
  int truncated;
  int complete;
  int vanished;

  cfg_terminal_fabric();
  cfg_reset_min_time(ResetMinTime);
  check_fault_counters = 1'b1;
  traffic_setup(1'b0);
  port = rand_range(0, NUM_PORTS - 1);
  taken.push_back(port);

  // Targets in three other columns, so each has its own row buffer in the input's row
  for (int k = 0; k < RowbufTargets; k++) begin
    int candidate;
    bit clash;
    do begin
      candidate = rand_range(0, NUM_PORTS - 1);
      clash = 1'b0;
      foreach (taken[i]) if (taken[i] % TILE_COLS == candidate % TILE_COLS) clash = 1'b1;
    end while (clash);
    targets[k] = candidate;
    taken.push_back(candidate);
  end
  stray_dst = draw_free_port(taken);
  $display("port_reset_rowbuf: input %0d, targets %p", port, targets);

  // Stalled outputs; two 33-flit packets per target on the two terminal VCs
  for (int k = 0; k < RowbufTargets; k++) begin
    bfm_set_allotment(targets[k], 0, RowbufStallAllotment);
    bfm_set_allotment(targets[k], NUM_LEVELS, RowbufStallAllotment);
  end
  tb_wait(20);
  @(negedge clk);
  for (int k = 0; k < RowbufTargets; k++) bfm_return_mode[targets[k]] = RETURN_STOPPED;
  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < RowbufTargets; k++) begin
      for (int mclass = 0; mclass < 2; mclass++) begin
        header = hdr_make(terminal_address(targets[k]), terminal_address(port), MAX_PKT_LEN,
                          mclass);
        id = pkt_create(port, mclass * NUM_LEVELS, header);
        ids.push_back(id);
        pkt_send(id);
      end
    end
  end
  partner_wait_quiet(64);

  // Reset the input; it cannot end its packets in the row buffers until the outputs move
  port_reset_enter(port, result);
  reset_went_down(port);
  reset_stale_on = 1'b1;
  fork
    reset_stale_feeder(port, 0, stray_dst);
  join_none
  tb_wait(RowbufHoldLow);
  port_bits_read(REG_RESET_DONE_LO, done_bits);
  if (done_bits[port]) sb_error("RESET_DONE set while the input still had flits in row buffers");
  @(negedge clk);
  for (int k = 0; k < RowbufTargets; k++) begin
    bfm_return_mode[targets[k]] = RETURN_IDEAL;
    bfm_set_allotment(targets[k], 0, DS_ALLOTMENT_RESET);
    bfm_set_allotment(targets[k], NUM_LEVELS, DS_ALLOTMENT_RESET);
  end
  reset_wait_done(port, "port_reset_rowbuf", result);
  reset_stale_on = 1'b0;
  tb_wait(2);
  result.stale_flits = reset_stale_flits;
  port_reset_release(port, 0, stray_dst, 16'(REG_ALLOTMENT_BASE + 4 * VC_STRIDE * port), result);
  port_down_mirror(port, 1'b0);
  reset_check_release(port, 0, "port_reset_rowbuf", result);
  tb_drain(20000);
  flush_book();

  // Every packet whose head left the input ended with a tail, whole or as an error tail
  truncated = 0;
  complete = 0;
  vanished = 0;
  foreach (ids[i]) begin
    id = ids[i];
    if (pkt_out_head_cycle[id] < 0) vanished++;
    else if (!pkt_out_done[id]) sb_error($sformatf("%s was left open on its output", pkt_text(id)));
    else if (pkt_out_poison[id]) truncated++;
    else complete++;
  end
  $display("port_reset_rowbuf: %0d packets whole, %0d truncated, %0d discarded at the input",
           complete, truncated, vanished);
  if (truncated == 0) sb_error("no packet was open in a row buffer at the reset");

  // The input's row-bus credits all came back: a new 33-flit packet streams without a gap
  header = hdr_make(terminal_address(targets[0]), terminal_address(port), MAX_PKT_LEN, 0);
  stream_id = pkt_create(port, 0, header);
  tail_watch_id = stream_id;
  pkt_send(stream_id);
  tb_drain(20000);
  stream_cycles = tail_watch_cycle - pkt_out_head_cycle[stream_id];
  tail_watch_id = 0;
  tb_figure("rowbuf_stream_cycles", real'(stream_cycles), "<=", real'(MAX_PKT_LEN - 1));
  if (stream_cycles != MAX_PKT_LEN - 1) begin
    sb_error($sformatf("a 33-flit packet after the reset took %0d cycles head to tail",
                      stream_cycles));
  end

  // And traffic on both VCs to every target still completes
  for (int k = 0; k < RowbufTargets; k++) begin
    for (int n = 0; n < 4; n++) begin
      header = hdr_make(terminal_address(targets[k]), terminal_address(port), MAX_PKT_LEN, n % 2);
      pkt_send(pkt_create(port, (n % 2) * NUM_LEVELS, header));
    end
  end

  // Counter checks from here on report every mismatch, not only the first
  max_errors = 50;
  if (flits_sum(flush_flits) == 0) sb_error("the flush found no flit in the input buffer");
  flush_check_discards(0);
endtask
