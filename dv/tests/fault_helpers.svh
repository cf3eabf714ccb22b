// Background traffic, packet bookkeeping around faults and the port reset sequence
`ifndef FAULT_HELPERS_SVH
`define FAULT_HELPERS_SVH
`include "link_fault_helpers.svh"

// A down port reaches every route lookup within this many cycles; heads near a change are
// kept out of that window
localparam int DownSettle = 8;

// Background traffic
bit traffic_stop = 1'b1;
bit traffic_mixed = 1'b0;
bit traffic_from[NUM_PORTS];
bit traffic_to[NUM_PORTS];
int traffic_fixed_dst[NUM_PORTS];
int traffic_min_length = 8;
int traffic_max_length = MAX_PKT_LEN;
int traffic_depth = 3;
int traffic_ordered_percent = 0;
int traffic_first_id = 1;
bit traffic_no_self = 1'b0;

// Port each packet takes with no port down, -1 when it is dropped anyway
int pkt_live_port[int];

function automatic void traffic_setup(input bit mixed);
  traffic_mixed = mixed;
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_from[p] = 1'b1;
    traffic_to[p] = 1'b1;
    traffic_fixed_dst[p] = -1;
  end
  traffic_first_id = next_id;
endfunction

function automatic int live_port(input int id);
  route_t route;
  logic [NUM_PORTS-1:0] dead;
  logic [NUM_PORTS-1:0] in_reset;
  dead = m_link_dead;
  in_reset = m_port_in_reset;
  m_link_dead = '0;
  m_port_in_reset = '0;
  route = model_head(header_t'(pkt_header[id]), pkt_src[id], pkt_in_vc[id], m_bank);
  m_link_dead = dead;
  m_port_in_reset = in_reset;
  return (route.kind == ROUTE_OK) ? route.port : -1;
endfunction

function automatic void set_ordered(input int id, input bit ordered);
  logic [HEADER_W-1:0] header;
  header = pkt_header[id];
  if (header[49] == ordered) return;
  header[49] = ordered;
  pkt_header[id] = header;
  expect_from_model(id);
endfunction

// A packet from one port whose live route is an allowed output, or 0 when none was found.
// While ports are down it may be a drop that the model expects.
function automatic int traffic_packet(input int port);
  logic [HEADER_W-1:0] header;
  int id;
  int dst;
  int mclass;
  int length;
  int live;
  length = rand_range(traffic_min_length, traffic_max_length);
  for (int attempt = 0; attempt < 40; attempt++) begin
    if (traffic_mixed) begin
      id = mixed_packet(port, length);
      set_ordered(id, rand_range(0, 99) < traffic_ordered_percent);
    end else begin
      dst = (traffic_fixed_dst[port] >= 0) ? traffic_fixed_dst[port] : rand_range(0, NUM_PORTS - 1);
      if (!traffic_to[dst]) continue;
      mclass = rand_range(0, 1);
      header = hdr_make(terminal_address(dst), terminal_address(port), length, mclass,
                        rand_range(0, NUM_SCLASSES - 1),
                        rand_range(0, 99) < traffic_ordered_percent);
      id = pkt_create(port, mclass * NUM_LEVELS, header);
    end
    live = live_port(id);
    if (live < 0 || !traffic_to[live]) continue;
    if (traffic_no_self && live == port) continue;
    if (pkt_exp_kind[id] == EXP_DELIVER && !traffic_to[pkt_exp_port[id]]) continue;
    pkt_live_port[id] = live;
    return id;
  end
  return 0;
endfunction

task automatic traffic_run();
  int id;
  traffic_stop = 1'b0;
  while (!traffic_stop) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!traffic_from[p]) continue;
      while (queued[p] < traffic_depth) begin
        id = traffic_packet(p);
        if (id == 0) break;
        sb_queue_packet(id);
      end
    end
    tb_wait(4);
  end
endtask

task automatic traffic_start();
  fork
    traffic_run();
  join_none
  tb_wait(1);
endtask

task automatic traffic_end();
  traffic_stop = 1'b1;
  tb_wait(5);
endtask

// Packet bookkeeping
function automatic bit pkt_toward(input int id, input int port);
  if (pkt_live_port.exists(id) && pkt_live_port[id] == port) return 1'b1;
  return pkt_exp_port[id] == port || pkt_alt_port[id] == port || pkt_out_port[id] == port;
endfunction

// Heads toward a port that the partners still hold
function automatic int pending_toward(input int port);
  int count;
  count = 0;
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (pkt_state[id] == PKT_QUEUED && pkt_toward(id, port)) count++;
  end
  return count;
endfunction

// Stop new traffic toward a port and wait until every queued head toward it has gone out, so
// that no head is looked up while the port goes down or up
task automatic traffic_fence(input int port, input int limit = 20000);
  int waited;
  traffic_to[port] = 1'b0;
  waited = 0;
  while (pending_toward(port) != 0) begin
    tb_wait(4);
    waited += 4;
    if (waited > limit) begin
      tb_fail($sformatf("packets toward port %0d still queued after %0d cycles", port, limit));
      return;
    end
  end
  tb_wait(DownSettle);
endtask

// The port goes down or up in the mirror; queued packets take the new expectation
function automatic void port_down_mirror(input int port, input bit down);
  m_link_dead[port] = down;
  sb_reexpect_queued();
endfunction

// A started packet that a fault may discard or cut anywhere in the router. Its flits are still
// checked if it leaves, and it no longer holds up the drain.
function automatic void pkt_release(input int id);
  if (pkt_done[id] || pkt_state[id] == PKT_CREATED || pkt_state[id] == PKT_QUEUED) return;
  pkt_exp_kind[id] = EXP_ANY;
  pkt_exp_reason[id] = -1;
  if (pkt_state[id] == PKT_SENT) packet_finished(id);
endfunction

// Packets routed to an output that is going down; their flits that never leave on it are
// discards there
int drained_ids[NUM_PORTS][$];

function automatic int release_toward(input int port);
  int count;
  count = 0;
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (pkt_done[id] && pkt_out_done[id]) continue;
    if (pkt_state[id] < PKT_SENDING || pkt_src[id] == port) continue;
    if (pkt_exp_kind[id] == EXP_DROP) continue;
    if (!pkt_toward(id, port)) continue;
    pkt_release(id);
    drained_ids[port].push_back(id);
    count++;
  end
  return count;
endfunction

function automatic int release_from(input int port);
  int count;
  count = 0;
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (!pkt_done[id] && pkt_state[id] >= PKT_SENDING && pkt_src[id] == port) begin
      pkt_release(id);
      count++;
    end
  end
  return count;
endfunction

function automatic int drained_flits(input int port, input int vc);
  int total;
  int id;
  total = 0;
  foreach (drained_ids[port][i]) begin
    id = drained_ids[port][i];
    if (pkt_exp_vc[id] == vc) total += pkt_flits_sent[id] - pkt_flits_out[id];
  end
  return total;
endfunction

function automatic void drained_book(input int port);
  for (int v = 0; v < NUM_VCS; v++) exp_drain_discard[port][v] += drained_flits(port, v);
  drained_ids[port].delete();
endfunction

// Port-reset flush. The buffer is not visible at the pins, so we work out its contents at the
// flush from what is: a flit that input p took before ready fell and that never left on any tx
// was still in the input buffer at the flush, as long as every output that its packet can take
// stays up. Port reset runs therefore send nothing from a port to itself.
localparam int ReasonPortResetFlush = NUM_REASONS - 1;

int flush_port = -1;
int flush_taken[int];
bit flush_truncated[int];
int flush_flits[NUM_VCS];
int flush_packets = 0;

// Called in the first half cycle after ready falls; the flit on the pins now is not taken
function automatic void flush_mark(input int port);
  int pins_id;
  pins_id = rx_valid[port] ? flit_id(rx_data[port]) : 0;
  flush_port = port;
  flush_taken.delete();
  flush_truncated.delete();
  for (int id = traffic_first_id; id < next_id; id++) begin
    if (pkt_src[id] != port || pkt_state[id] < PKT_SENDING) continue;
    flush_taken[id] = pkt_flits_sent[id] - ((id == pins_id) ? 1 : 0);
    // A packet whose tail the input has not taken is cut at the link down and
    // counted there. That includes one whose tail is on the pins now, which the
    // partner has already sent.
    flush_truncated[id] = flush_taken[id] < pkt_flits[id];
    if (flush_taken[id] <= pkt_flits_out[id]) flush_taken.delete(id);
  end
endfunction

function automatic int flits_sum(input int flits[NUM_VCS]);
  int total;
  total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += flits[v];
  return total;
endfunction

// Once everything taken before the reset has left, book what the flush discarded: its packets
// under reason port reset flush and its flits per VC as input discards
function automatic void flush_book();
  int left;
  for (int v = 0; v < NUM_VCS; v++) flush_flits[v] = 0;
  flush_packets = 0;
  foreach (flush_taken[id]) begin
    left = flush_taken[id] - pkt_flits_out[id];
    if (left < 0) begin
      sb_error($sformatf("port reset flush: %0d flits of %s left, %0d taken", pkt_flits_out[id],
                         pkt_text(id), flush_taken[id]));
    end else if (left > 0) begin
      // Every flit still held is discarded once. The error tail of a cut
      // packet is its last held flit, marked, so it adds nothing, and the
      // packet was counted as link down instead of as a flush, as a packet
      // with a poisoned tail was counted as poison in.
      flush_flits[pkt_in_vc[id]] += left;
      if (!flush_truncated[id] && !pkt_tail_poison[id]) flush_packets++;
      $display("port reset flush: %s, %0d flits held, %s", pkt_text(id), left,
               flush_truncated[id] ? "cut at the link down" : "tail held");
    end
  end
  exp_in_count[flush_port][ReasonPortResetFlush] += flush_packets;
  $display("port reset flush: input %0d held %0d flits of %0d packets", flush_port,
           flits_sum(flush_flits), flush_packets);
endfunction

// Input discards per VC of the reset port: the flush, plus the first-cycle flit that came
// without a credit. Checked on the regression lines that set +FLUSH_DISCARDS.
task automatic flush_check_discards(input int first_cycle_vc);
  int expected;
  if (!$test$plusargs("FLUSH_DISCARDS")) begin
    $display("port reset flush: per-VC input discards not checked (+FLUSH_DISCARDS unset)");
    return;
  end
  for (int v = 0; v < NUM_VCS; v++) begin
    expected = flush_flits[v] + ((v == first_cycle_vc) ? 1 : 0);
    counter_expect(16'(REG_VC_COUNTERS + 256 * flush_port + 32 * KIND_IN_DISCARD + 4 * v),
                   expected, $sformatf("VC_COUNTER port %0d vc %0d input discards", flush_port, v));
  end
endtask

// Per-port throughput over a window
int rate_start_out[NUM_PORTS];
int rate_start_in[NUM_PORTS];
int rate_start_cycle;

function automatic void rate_mark();
  for (int p = 0; p < NUM_PORTS; p++) begin
    rate_start_out[p] = flits_out[p];
    rate_start_in[p] = flits_in[p];
  end
  rate_start_cycle = int'(cycle);
endfunction

function automatic real rate_out(input int port);
  return real'(flits_out[port] - rate_start_out[port]) / real'(int'(cycle) - rate_start_cycle);
endfunction

// Cycle of the tail of one watched packet on any output
int tail_watch_id = 0;
int tail_watch_cycle = -1;

always @(posedge clk) begin
  if (tail_watch_id != 0) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_valid[p] && tx_tail[p] && flit_id(tx_data[p]) == tail_watch_id) begin
        tail_watch_cycle = int'(cycle);
      end
    end
  end
end

// Stray stimulus: a one-flit packet that must never leave the router
function automatic int stray_packet(input int port, input int vc, input int dst);
  logic [HEADER_W-1:0] header;
  int id;
  header = hdr_make(terminal_address(dst), terminal_address(port), 1, vc / NUM_LEVELS);
  id = pkt_create(port, vc, header);
  sb_expect_drop(id, -1, 0);
  return id;
endfunction

function automatic void stray_arm(input int port, input int vc, input int dst);
  bfm_stray_flit_id[port] = stray_packet(port, vc, dst);
  bfm_stray_flit_vc[port] = vc;
  bfm_stray_credit[port] = '0;
  bfm_stray_credit[port][vc] = 1'b1;
endfunction

// Port reset. The stale feeder puts a flit and a credit on the port every few cycles while
// ready is low; none of them may reach the restarted link.
int reset_stale_flits = 0;
int reset_stale_gap = 7;
bit reset_stale_on = 1'b0;

task automatic reset_stale_feeder(input int port, input int vc, input int dst);
  reset_stale_flits = 0;
  while (reset_stale_on) begin
    @(negedge clk);
    if (!reset_stale_on) break;
    if (!ready[port] && int'(cycle) % reset_stale_gap == 0) begin
      stray_arm(port, vc, dst);
      reset_stale_flits++;
    end
  end
endtask

typedef struct {
  int write_cycle;
  int low_cycle;
  int done_cycle;
  int release_cycle;
  int high_cycle;
  int stale_flits;
  int first_flit_id;
  logic [31:0] first_read;
  logic first_read_error;
} port_reset_result_t;

// Take the bus for transfers driven here. The request process may still idle the bus on the
// falling edge after its last transfer, so we start a little after that edge.
task automatic apb_take_bus();
  wait (!apb_busy);
  apb_busy = 1'b1;
  @(negedge clk);
  #0.1;
endtask

// APB write whose pready cycle is returned, with the bus driven here
task automatic apb_write_timed(input logic [15:0] addr, input logic [31:0] data,
                               output int pready_cycle);
  logic [31:0] unused;
  logic error;
  bit expected;
  apb_take_bus();
  expected = model_reg_write(int'(addr), data, 4'hF);
  u_apb.transfer(1'b1, addr, data, 4'hF, unused, error, 1'b1);
  pready_cycle = int'(cycle);
  if (error !== expected) begin
    sb_error($sformatf("APB write 0x%04h = 0x%08h: pslverr %b, expected %b", addr, data, error,
                       expected));
  end
  @(negedge clk);
  u_apb.idle();
  apb_busy = 1'b0;
endtask

// Hold the port in reset and wait for ready to fall; records the cycles
task automatic port_reset_enter(input int port, inout port_reset_result_t result);
  logic [NUM_PORTS-1:0] bits;
  logic [63:0] both;
  bits = m_port_reset;
  bits[port] = 1'b1;
  both = 64'(bits);
  apb_write_timed((port < 32) ? REG_PORT_RESET_LO : REG_PORT_RESET_HI,
                  (port < 32) ? both[31:0] : both[63:32], result.write_cycle);
  while (ready[port] && int'(cycle) - result.write_cycle < 1000) @(negedge clk);
  result.low_cycle = int'(cycle);
  if (ready[port]) sb_error($sformatf("port %0d: ready never fell", port));
endtask

// Write the release and, in the first cycle that ready is high again, put a flit and a credit
// on the port and start an APB read. We drive the bus ourselves so that the read's setup
// phase lands in exactly that cycle.
task automatic port_reset_release(input int port, input int vc, input int dst,
                                  input logic [15:0] read_addr,
                                  inout port_reset_result_t result);
  logic [NUM_PORTS-1:0] bits;
  logic [63:0] both;
  logic [15:0] addr;
  logic [31:0] unused;
  logic error;
  int waited;

  bits = m_port_reset;
  bits[port] = 1'b0;
  both = 64'(bits);
  addr = (port < 32) ? REG_PORT_RESET_LO : REG_PORT_RESET_HI;
  apb_take_bus();
  void'(model_reg_write(int'(addr), (port < 32) ? both[31:0] : both[63:32], 4'hF));
  u_apb.transfer(1'b1, addr, (port < 32) ? both[31:0] : both[63:32], 4'hF, unused, error, 1'b1);
  result.release_cycle = int'(cycle);
  if (error) sb_error($sformatf("port reset release of port %0d: pslverr", port));

  waited = 0;
  result.first_flit_id = 0;
  forever begin
    @(negedge clk);
    if (ready[port]) break;
    u_apb.idle();
    stray_arm(port, vc, dst);
    result.first_flit_id = bfm_stray_flit_id[port];
    if (++waited > 10000) begin
      sb_error($sformatf("port %0d: ready still low %0d cycles after the release", port, waited));
      break;
    end
  end
  result.high_cycle = int'(cycle);
  u_apb.transfer(1'b0, read_addr, 32'h0, 4'h0, result.first_read, result.first_read_error, 1'b1);
  @(negedge clk);
  u_apb.idle();
  apb_busy = 1'b0;
endtask

// Re-enable a dead port whose partner kept its link state
task automatic link_reenable(input int port);
  port_status_pulse(REG_LINK_DEAD_LO, port);
endtask

`endif
