// Every counter kind against the scoreboard after a random run, and reads and clears that meet
// a counted event in their sample cycle
`include "fault_helpers.svh"

localparam int CountersRounds = 12;
localparam int CountersUnroutable = 5;
localparam int CountersStream = 1000;
localparam int CountersLatencyMax = 3;

// An output may count a flit in the cycle before it reaches the pins
localparam int CountersLatencyMin = -2;

// Credit return by port number modulo the lanes: late on lane 1, quarter rate on the quarter
// lane. The reduced build has four ports, so it takes four lanes and the quarter rate on 3.
localparam int CountersLanes = (NUM_PORTS >= 8) ? 8 : 4;
localparam int CountersQuarterLane = (NUM_PORTS >= 8) ? 5 : 3;

function automatic logic [15:0] in_counter_addr(input int port, input int select);
  return 16'(REG_IN_COUNTER_BASE + 128 * port + 4 * select);
endfunction

function automatic logic [15:0] out_counter_addr(input int port, input int select);
  return 16'(REG_OUT_COUNTER_BASE + 128 * port + 4 * select);
endfunction

function automatic logic [15:0] vc_counter_addr(input int port, input int kind, input int vc);
  return 16'(REG_VC_COUNTERS + 256 * port + 32 * kind + 4 * vc);
endfunction

// APB read with the cycle of its pready, bus driven here
task automatic apb_read_timed(input logic [15:0] addr, output logic [31:0] data,
                              output int pready_cycle);
  logic error;
  apb_take_bus();
  u_apb.transfer(1'b0, addr, 32'h0, 4'h0, data, error, 1'b1);
  pready_cycle = int'(cycle);
  if (error) sb_error($sformatf("APB read 0x%04h: pslverr", addr));
  @(negedge clk);
  u_apb.idle();
  apb_busy = 1'b0;
endtask

// Drops that the input checks count whole: a bad length, a class mismatch and a head toward a
// port out of PORT_VALID
function automatic int counters_drop_packet(input int port, input int dead_terminal);
  logic [HEADER_W-1:0] header;
  int vc;
  int id;
  int mclass;
  int length;
  mclass = rand_range(0, 1);
  vc = random_vc(port, mclass);
  length = rand_range(1, 12);
  case (rand_range(0, 2))
    0: begin
      header = hdr_make(terminal_address(dead_terminal), terminal_address(port), 0, mclass);
      id = pkt_create(port, vc, header, length);
    end
    1: begin
      header = hdr_make(terminal_address(dead_terminal ^ 1), terminal_address(port), length,
                        1 - mclass);
      id = pkt_create(port, vc, header);
    end
    default: begin
      header = hdr_make(terminal_address(dead_terminal), terminal_address(port), length, mclass);
      id = pkt_create(port, vc, header);
    end
  endcase
  return id;
endfunction

// Input flits discarded per port and VC: every flit of a packet dropped whole
function automatic int counters_in_discards(input int port, input int vc);
  int total;
  total = 0;
  for (int id = 1; id < next_id; id++) begin
    if (pkt_src[id] == port && pkt_in_vc[id] == vc && pkt_state[id] != PKT_CREATED &&
        pkt_exp_kind[id] == EXP_DROP) begin
      total += pkt_flits_sent[id];
    end
  end
  return total;
endfunction

task automatic counter_value(input logic [15:0] addr, output int value);
  logic [31:0] data;
  logic error;
  apb_read_raw(addr, data, error);
  if (error) sb_error($sformatf("counter read 0x%04h: pslverr", addr));
  value = int'(data);
endtask

task automatic test_counters_random();
  int dead_terminal;
  int id;
  int value;
  int port_stall;
  int vc_stall;
  bit stalls_seen;
  bit full;
  bit quiet_credits[NUM_PORTS];

  cfg_mixed_fabric();
  check_fault_counters = 1'b1;
  dead_terminal = 4 * rand_range(0, NUM_PORTS / 4 - 1);
  cfg_port_valid(dead_terminal, 1'b0);

  // Downstream credits: ideal on most ports, slow on some so that outputs stall
  for (int p = 0; p < NUM_PORTS; p++) begin
    quiet_credits[p] = 1'b0;
    case (p % CountersLanes)
      1: begin
        bfm_return_mode[p] = RETURN_DELAYED;
        bfm_return_delay[p] = 40;
      end
      CountersQuarterLane: bfm_return_mode[p] = RETURN_QUARTER;
      default: begin
        bfm_return_mode[p] = RETURN_IDEAL;
        quiet_credits[p] = 1'b1;
      end
    endcase
    bfm_inject_rate[p] = rand_range(70, 100);
  end

  // Random deliverable traffic with whole-packet drops mixed in
  for (int n = 0; n < CountersRounds; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rand_range(0, 9) == 0) id = counters_drop_packet(p, dead_terminal);
      else id = mixed_packet(p, rand_range(1, MAX_PKT_LEN));
      pkt_send(id);
    end
  end
  tb_drain(60000);

  // Every counter of twelve ports, four of them with quarter-rate and two with late credits.
  // The others get their flit and packet counts and every reason they counted; an APB read
  // takes ten cycles, so reading all 4,096 counters would dominate the run.
  stalls_seen = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    full = (p % CountersLanes == CountersQuarterLane && p < 32) ||
           (p % CountersLanes == 1 && p < 16) || (p % 8 == 3 && p < 48);
    for (int s = 0; s < NUM_REASONS; s++) begin
      if (!full && exp_in_count[p][s] == 0) continue;
      counter_expect(in_counter_addr(p, s), exp_in_count[p][s],
                     $sformatf("IN_COUNTER port %0d reason %0d", p, s));
    end
    counter_expect(in_counter_addr(p, CNT_IN_FLITS), flits_in[p],
                   $sformatf("IN_COUNTER port %0d flits", p));
    counter_expect(in_counter_addr(p, CNT_IN_PACKETS), exp_in_count[p][CNT_IN_PACKETS],
                   $sformatf("IN_COUNTER port %0d packets", p));
    counter_expect(out_counter_addr(p, CNT_OUT_FLITS), flits_out[p],
                   $sformatf("OUT_COUNTER port %0d flits", p));
    counter_expect(out_counter_addr(p, CNT_OUT_PACKETS), packets_out[p],
                   $sformatf("OUT_COUNTER port %0d packets", p));
    if (!full) continue;
    counter_expect(in_counter_addr(p, SEL_IN_NONMINIMAL), 0,
                   $sformatf("IN_COUNTER port %0d non-minimal", p));
    counter_expect(out_counter_addr(p, CNT_OUT_LINK_DOWN), 0,
                   $sformatf("OUT_COUNTER port %0d link-down discards", p));
    counter_expect(out_counter_addr(p, SEL_OUT_DRAIN), 0,
                   $sformatf("OUT_COUNTER port %0d drain discards", p));
    counter_value(out_counter_addr(p, SEL_OUT_STALL), port_stall);
    vc_stall = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      counter_expect(vc_counter_addr(p, KIND_IN_DISCARD, v), counters_in_discards(p, v),
                     $sformatf("VC_COUNTER port %0d vc %0d input discards", p, v));
      counter_expect(vc_counter_addr(p, KIND_OUT_FLITS, v), flits_out_vc[p][v],
                     $sformatf("VC_COUNTER port %0d vc %0d flits", p, v));
      counter_expect(vc_counter_addr(p, KIND_OUT_PACKETS, v), packets_out_vc[p][v],
                     $sformatf("VC_COUNTER port %0d vc %0d packets", p, v));
      counter_expect(vc_counter_addr(p, KIND_OUT_DISCARD, v), 0,
                     $sformatf("VC_COUNTER port %0d vc %0d output discards", p, v));
      counter_value(vc_counter_addr(p, KIND_OUT_STALL, v), value);
      vc_stall += value;
      if (flits_out_vc[p][v] == 0 && value != 0) begin
        sb_error($sformatf("VC_COUNTER port %0d vc %0d: %0d stall cycles on a VC that sent nothing",
                           p, v, value));
      end
    end

    // Stalls: none where credits come back at once, per-VC counts cover the port count
    if (quiet_credits[p] && (port_stall != 0 || vc_stall != 0)) begin
      sb_error($sformatf("port %0d with ideal credit return stalled %0d cycles (%0d per VC)", p,
                         port_stall, vc_stall));
    end
    if (vc_stall < port_stall || (port_stall == 0) != (vc_stall == 0)) begin
      sb_error($sformatf("port %0d: %0d stall cycles, %0d summed over its VCs", p, port_stall,
                         vc_stall));
    end
    if (p % CountersLanes == CountersQuarterLane && port_stall != 0) stalls_seen = 1'b1;
  end
  if (!stalls_seen) sb_error("no output with quarter-rate credits counted a stall");
  tb_skip_counter_checks = 1'b1;
endtask

// Events on the pins, by the cycle the router samples them
int same_in_port = -1;
int same_out_port = -1;
int same_in_cycles[$];
int same_out_cycles[$];

always @(posedge clk) begin
  if (same_in_port >= 0 && rst_n && ready[same_in_port] && partner_ready[same_in_port] &&
      rx_valid[same_in_port]) begin
    same_in_cycles.push_back(int'(cycle));
  end
  if (same_out_port >= 0 && rst_n && ready[same_out_port] && partner_ready[same_out_port] &&
      tx_valid[same_out_port]) begin
    same_out_cycles.push_back(int'(cycle));
  end
end

function automatic int same_count(input int events[$], input int from_cycle, input int to_cycle);
  int total;
  total = 0;
  foreach (events[i]) if (events[i] >= from_cycle && events[i] < to_cycle) total++;
  return total;
endfunction

// Accesses to one counter: the sample cycle, the value read (-1 for a clear) and whether the
// access cleared the counter
typedef struct {
  int sample;
  int value;
  bit clears;
} same_access_t;

// The one latency from pin to counter that explains every read, or -1
function automatic int same_latency(input int events[$], input same_access_t accesses[$],
                                    input string name);
  int since;
  bit fits;
  for (int latency = CountersLatencyMin; latency <= CountersLatencyMax; latency++) begin
    fits = 1'b1;
    since = -1000000;
    foreach (accesses[i]) begin
      if (accesses[i].value >= 0 &&
          accesses[i].value != same_count(events, since, accesses[i].sample - latency)) begin
        fits = 1'b0;
      end
      if (accesses[i].clears) since = accesses[i].sample - latency;
    end
    if (fits) return latency;
  end
  foreach (accesses[i]) begin
    $display("  %s access %0d: sample cycle %0d value %0d clears %0d, %0d events before it",
             name, i, accesses[i].sample, accesses[i].value, accesses[i].clears,
             same_count(events, -1000000, accesses[i].sample));
  end
  sb_error($sformatf("%s: no latency from %0d to %0d cycles explains the reads", name,
                     CountersLatencyMin, CountersLatencyMax));
  return CountersLatencyMin - 1;
endfunction

// Accesses whose sample cycle is the cycle an event reaches the counter
function automatic int same_hits(input int events[$], input same_access_t accesses[$],
                                 input int latency);
  int hits;
  hits = 0;
  foreach (accesses[i]) begin
    if (same_count(events, accesses[i].sample - latency, accesses[i].sample - latency + 1) != 0)
      hits++;
  end
  return hits;
endfunction

task automatic same_read(input logic [15:0] addr, input bit clears,
                         inout same_access_t accesses[$]);
  same_access_t access;
  logic [31:0] data;
  int pready_cycle;
  apb_read_timed(addr, data, pready_cycle);
  access.sample = pready_cycle - 4;
  access.value = int'(data);
  access.clears = clears;
  accesses.push_back(access);
endtask

task automatic same_clear(input logic [15:0] addr, inout same_access_t accesses[$]);
  same_access_t access;
  int pready_cycle;
  apb_write_timed(addr, 32'h0, pready_cycle);
  access.sample = pready_cycle - 4;
  access.value = -1;
  access.clears = 1'b1;
  accesses.push_back(access);
endtask

task automatic test_counters_same_cycle();
  logic [HEADER_W-1:0] header;
  logic [NUM_INT_CAUSES-1:0] int_status;
  same_access_t in_accesses[$];
  same_access_t out_accesses[$];
  int port;
  int target;
  int in_latency;
  int out_latency;
  int hits;
  int total;

  cfg_terminal_fabric();
  check_fault_counters = 1'b1;
  port = rand_range(0, NUM_PORTS - 1);
  do target = rand_range(0, NUM_PORTS - 1); while (target == port);
  $display("counters_same_cycle: stream from %0d to %0d", port, target);

  // Back-to-back 33-flit packets on two VCs keep a flit on rx and on tx nearly every cycle
  same_in_port = port;
  same_out_port = target;
  for (int k = 0; k < CountersStream / MAX_PKT_LEN; k++) begin
    header = hdr_make(terminal_address(target), terminal_address(port), MAX_PKT_LEN, k % 2);
    pkt_send(pkt_create(port, (k % 2) * NUM_LEVELS, header));
  end

  // Reads that clear, then plain reads around explicit clears, all while flits stream
  reg_write(REG_CTRL, 32'h2);
  for (int k = 0; k < 12; k++) begin
    same_read(in_counter_addr(port, CNT_IN_FLITS), 1'b1, in_accesses);
    same_read(out_counter_addr(target, CNT_OUT_FLITS), 1'b1, out_accesses);
  end
  reg_write(REG_CTRL, 32'h0);
  for (int k = 0; k < 6; k++) begin
    same_read(in_counter_addr(port, CNT_IN_FLITS), 1'b0, in_accesses);
    same_clear(in_counter_addr(port, CNT_IN_FLITS), in_accesses);
    same_read(in_counter_addr(port, CNT_IN_FLITS), 1'b0, in_accesses);
    same_clear(out_counter_addr(target, CNT_OUT_FLITS), out_accesses);
    same_read(out_counter_addr(target, CNT_OUT_FLITS), 1'b0, out_accesses);
  end
  tb_drain(20000);
  same_read(in_counter_addr(port, CNT_IN_FLITS), 1'b0, in_accesses);
  same_read(out_counter_addr(target, CNT_OUT_FLITS), 1'b0, out_accesses);
  same_in_port = -1;
  same_out_port = -1;

  // One fixed latency explains every read and clear, and most of them met an event
  in_latency = same_latency(same_in_cycles, in_accesses, "IN_COUNTER flits");
  out_latency = same_latency(same_out_cycles, out_accesses, "OUT_COUNTER flits");
  hits = same_hits(same_in_cycles, in_accesses, in_latency) +
      same_hits(same_out_cycles, out_accesses, out_latency);
  $display("counters_same_cycle: latency %0d in, %0d out; %0d of %0d accesses met an event",
           in_latency, out_latency, hits, in_accesses.size() + out_accesses.size());
  tb_figure("counters_same_cycle_accesses_on_event", real'(hits), ">", 0.0);
  if (hits == 0) sb_error("no access met an event in its sample cycle");

  // With read-clear every flit is returned by exactly one read
  total = 0;
  for (int i = 0; i < 12; i++) total += in_accesses[i].value;
  if (in_latency >= CountersLatencyMin &&
      total != same_count(same_in_cycles, -1000000, in_accesses[11].sample - in_latency)) begin
    sb_error($sformatf("read-clear reads of IN_COUNTER summed to %0d, %0d flits", total,
                       same_count(same_in_cycles, -1000000, in_accesses[11].sample - in_latency)));
  end

  // INT_STATUS clears while the same reason is counted nearly every cycle: the bit stays set
  for (int k = 0; k < 300; k++) begin
    header = hdr_make(terminal_address(target), terminal_address(port), 0, 0);
    pkt_send(pkt_create(port, 0, header, 1));
  end
  tb_wait(40);
  for (int k = 0; k < 4; k++) begin
    int_status_clear(NUM_INT_CAUSES'(1) << REASON_BAD_LENGTH);
    int_status_read(int_status);
    if (!int_status[REASON_BAD_LENGTH]) sb_error("INT_STATUS bad length cleared under events");
  end
  tb_drain(20000);
  int_status_clear(NUM_INT_CAUSES'(1) << REASON_BAD_LENGTH);
  int_status_read(int_status);
  if (int_status[REASON_BAD_LENGTH]) sb_error("INT_STATUS bad length stayed set after its clear");
  tb_skip_counter_checks = 1'b1;
endtask
