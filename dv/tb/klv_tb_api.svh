// Test API of klv_tb_top: reset, registers, packets, drain and end checks

bit tb_skip_end_checks = 1'b0;
bit tb_skip_counter_checks = 1'b0;
bit tb_skip_credit_checks = 1'b0;
int tb_drain_limit = 200_000;

// Time
task automatic tb_wait(input int cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic tb_fail(input string message);
  max_errors = 1;
  sb_error(message);
endtask

function automatic void tb_figure(input string name, input real value, input string op,
                                  input real target);
  $display("FIGURE %s %0.3f target %s %0.3f", name, value, op, target);
endfunction

// Global reset; the mirror, counts and partner controls return to their reset state
task automatic tb_reset(input int cycles = 8);
  @(posedge clk);
  rst_n <= 1'b0;
  tb_wait(cycles);
  model_reset();
  sb_clear_counts();
  sb_recount_queued();
  bfm_defaults();
  @(posedge clk);
  rst_n <= 1'b1;
  wait (ready == '1);
  @(posedge clk);
endtask

// APB requests are served by one process, so the transfer code is built once and not at
// every call site
bit apb_busy = 1'b0;
int apb_requested = 0;
int apb_served = 0;
bit apb_request_write;
logic [15:0] apb_request_addr;
logic [31:0] apb_request_data;
logic [3:0] apb_request_strb;
logic [31:0] apb_result_data;
logic apb_result_error;

initial begin
  bit chained;
  chained = 1'b0;
  forever begin
    wait (apb_requested != apb_served);
    u_apb.transfer(apb_request_write, apb_request_addr, apb_request_data, apb_request_strb,
                   apb_result_data, apb_result_error, chained);
    apb_served++;

    // Half a cycle later either the next request is waiting or the bus goes idle
    @(negedge clk);
    chained = apb_requested != apb_served;
    if (!chained) u_apb.idle();
  end
end

task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] read_data,
                          output logic error);
  wait (!apb_busy);
  apb_busy = 1'b1;
  apb_request_write = write;
  apb_request_addr = addr;
  apb_request_data = data;
  apb_request_strb = strb;
  apb_requested++;
  wait (apb_served == apb_requested);
  read_data = apb_result_data;
  error = apb_result_error;
  apb_busy = 1'b0;
endtask

// Raw APB access without checks
task automatic apb_write_raw(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic error);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, strb, unused, error);
endtask

task automatic apb_read_raw(input logic [15:0] addr, output logic [31:0] data,
                            output logic error);
  apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
endtask

// Checked APB access: PSLVERR and known read values come from the register model
task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
  logic error;
  bit expected;
  expected = model_reg_write(int'(addr), data, strb);
  apb_write_raw(addr, data, strb, error);
  if (error !== expected) begin
    sb_error($sformatf("APB write 0x%04h = 0x%08h strb %h: pslverr %b, expected %b", addr, data,
                       strb, error, expected));
  end
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  logic error;
  logic [31:0] expected_data;
  bit known;
  bit expected;
  expected = model_reg_read(int'(addr), expected_data, known);
  apb_read_raw(addr, data, error);
  if (error !== expected) begin
    sb_error($sformatf("APB read 0x%04h: pslverr %b, expected %b", addr, error, expected));
  end else if (known && data !== expected_data) begin
    sb_error($sformatf("APB read 0x%04h: 0x%08h, expected 0x%08h", addr, data, expected_data));
  end
endtask

task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected_data,
                          input logic expected_error = 1'b0);
  logic [31:0] data;
  logic error;
  apb_read_raw(addr, data, error);
  if (error !== expected_error || data !== expected_data) begin
    sb_error($sformatf("APB read 0x%04h: 0x%08h pslverr %b, expected 0x%08h pslverr %b", addr,
                       data, error, expected_data, expected_error));
  end
endtask

// Configuration
task automatic cfg_field_widths(input int tw, input int rw, input int gw);
  reg_write(REG_FIELD_WIDTHS, {12'b0, 4'(gw), 5'b0, 3'(rw), 5'b0, 3'(tw)});
endtask

task automatic cfg_router_id(input int group, input int router);
  reg_write(REG_ROUTER_ID, {10'b0, 6'(router), 6'b0, 10'(group)});
endtask

task automatic cfg_roles_write();
  logic [31:0] data;
  for (int k = 0; k < (NUM_PORTS + 15) / 16; k++) begin
    data = '0;
    for (int i = 0; i < 16 && 16 * k + i < NUM_PORTS; i++) data[2*i+:2] = m_role[16*k+i];
    reg_write(16'(REG_PORT_ROLE_BASE + 4 * k), data);
  end
endtask

// Role of one port; with commit clear, several changes go out in one cfg_roles_write
task automatic cfg_role(input int port, input int role, input bit commit = 1'b1);
  m_role[port] = 2'(role);
  if (commit) cfg_roles_write();
endtask

task automatic cfg_port_valid(input int port, input bit valid);
  logic [NUM_PORTS-1:0] mask;
  mask = m_port_valid;
  mask[port] = valid;
  reg_write(REG_PORT_VALID_LO, 32'(mask));
  if (NUM_PORTS > 32) reg_write(REG_PORT_VALID_HI, 32'(mask >> 32));
endtask

task automatic cfg_group_entry(input int index, input bit valid, input int base, input int count);
  reg_write(16'(REG_GROUP_TABLE_BASE + 4 * index),
            {16'b0, valid, 3'b0, 6'(count), 6'(base)});
endtask

task automatic cfg_ingroup_entry(input int index, input bit valid, input int port);
  reg_write(16'(REG_INGROUP_TABLE_BASE + 4 * index), {25'b0, valid, 6'(port)});
endtask

task automatic cfg_swap();
  reg_write(REG_CTRL, {23'b0, 1'b1, 7'b0, m_adaptive});
endtask

task automatic cfg_adaptive(input bit enable);
  reg_write(REG_CTRL, {31'b0, enable});
endtask

task automatic cfg_allotment(input int port, input int vc, input int credits);
  reg_write(16'(REG_ALLOTMENT_BASE + 4 * (VC_STRIDE * port + vc)), 32'(credits));
  bfm_grants_since_cfg[port][vc] = 0;
endtask

task automatic cfg_vtime_scale(input int scale);
  reg_write(REG_VTIME_SCALE, 32'(scale));
endtask

task automatic cfg_reservation(input int port, input int vc, input int slots);
  reg_write(16'(REG_RESERVATION_BASE + 4 * (VC_STRIDE * port + vc)), 32'(slots));
endtask

// All ports terminal, the terminal field is the output port, router 0 of group 0
task automatic cfg_terminal_fabric();
  cfg_field_widths(6, 5, 9);
  cfg_router_id(0, 0);
  for (int p = 0; p < NUM_PORTS; p++) m_role[p] = 2'(ROLE_TERMINAL);
  cfg_roles_write();
endtask

// Mixed roles by port number (0, 1 terminal, 2 local, 3 global), group 3 router 2
localparam int MIXED_GROUP = 3;
localparam int MIXED_ROUTER = 2;
localparam int MIXED_GROUPS = 12;

task automatic cfg_mixed_fabric();
  cfg_field_widths(6, 4, 10);
  cfg_router_id(MIXED_GROUP, MIXED_ROUTER);
  for (int p = 0; p < NUM_PORTS; p++) begin
    case (p % 4)
      0, 1: m_role[p] = 2'(ROLE_TERMINAL);
      2: m_role[p] = 2'(ROLE_LOCAL);
      default: m_role[p] = 2'(ROLE_GLOBAL);
    endcase
  end
  cfg_roles_write();

  // In-group routers reach local ports; other groups one or two links
  for (int r = 0; r < 16; r++) cfg_ingroup_entry(r, r != MIXED_ROUTER, 4 * r + 2);
  for (int g = 0; g < MIXED_GROUPS; g++) begin
    if (g != MIXED_GROUP) cfg_group_entry(g, 1'b1, (4 * g + 2) % NUM_PORTS, 1 + g % 2);
  end
  cfg_swap();
  for (int g = 0; g < MIXED_GROUPS; g++) begin
    if (g != MIXED_GROUP) cfg_group_entry(g, 1'b1, (4 * g + 2) % NUM_PORTS, 1 + g % 2);
  end
  for (int r = 0; r < 16; r++) cfg_ingroup_entry(r, r != MIXED_ROUTER, 4 * r + 2);
endtask

// Headers and packets
function automatic logic [HEADER_W-1:0] hdr_make(input int dst, input int src, input int length,
                                                 input int mclass, input int sclass = 0,
                                                 input bit ordered = 1'b0,
                                                 input bit nonminimal = 1'b0,
                                                 input int inter_group = 0);
  header_t header;
  header.reserved_high = {rand32(), rand32()};
  header.reserved_low = 3'(rand32());
  header.inter_group = GROUP_FIELD_W'(inter_group);
  header.nonminimal = nonminimal;
  header.ordered = ordered;
  header.sclass = sclass_t'(sclass);
  header.mclass = mclass[0];
  header.length = LEN_W'(length);
  header.src = ADDR_W'(src);
  header.dst = ADDR_W'(dst);
  return HEADER_W'(header);
endfunction

// A packet whose expectation follows the model; num_flits 0 sends the header length
function automatic int pkt_create(input int port, input int vc, input logic [HEADER_W-1:0] header,
                                  input int num_flits = 0);
  return sb_new_packet(port, vc, header, num_flits);
endfunction

// Framing faults; the expectation is recomputed from them
function automatic void pkt_set_faults(input int id, input bit no_head, input bit no_tail,
                                       input bit tail_poison, input bit ignore_credit = 1'b0);
  pkt_no_head[id] = no_head;
  pkt_no_tail[id] = no_tail;
  pkt_tail_poison[id] = tail_poison;
  pkt_ignore_credit[id] = ignore_credit;
  expect_from_model(id);
endfunction

task automatic pkt_send(input int id);
  while (sb_queue_full(pkt_src[id], pkt_in_vc[id])) @(posedge clk);
  sb_queue_packet(id);
endtask

task automatic pkt_new_send(input int port, input int vc, input logic [HEADER_W-1:0] header,
                            output int id);
  id = pkt_create(port, vc, header);
  pkt_send(id);
endtask

// Address of terminal port q of this router
function automatic int terminal_address(input int port);
  return int'(make_address(int'(m_group), int'(m_router), port));
endfunction

// A random legal arrival VC of a port
function automatic int random_vc(input int port, input int mclass);
  int level;
  case (int'(m_role[port]))
    ROLE_TERMINAL: level = 0;
    ROLE_GLOBAL: level = rand_range(1, 2);
    default: level = rand_range(0, NUM_LEVELS - 1);
  endcase
  return mclass * NUM_LEVELS + clamp_level(level);
endfunction

// A deliverable packet of the mixed fabric from one port, drawn until the model routes it
function automatic int mixed_packet(input int port, input int length, input int sclass = -1);
  logic [HEADER_W-1:0] header;
  route_t route;
  int vc;
  int mclass;
  int dst;
  int kind;
  bit nonminimal;
  int inter_group;
  for (int attempt = 0; attempt < 100; attempt++) begin
    mclass = rand_range(0, 1);
    vc = random_vc(port, mclass);
    kind = rand_range(0, 9);
    nonminimal = 1'b0;
    inter_group = 0;
    if (kind < 5) begin
      dst = int'(make_address(MIXED_GROUP, MIXED_ROUTER, rand_range(0, NUM_PORTS - 1)));
    end else if (kind < 7) begin
      dst = int'(make_address(MIXED_GROUP, rand_range(0, 15), rand_range(0, 63)));
    end else begin
      dst = int'(make_address(rand_range(0, MIXED_GROUPS - 1), rand_range(0, 15),
                              rand_range(0, 63)));
      if (kind == 9) begin
        nonminimal = 1'b1;
        inter_group = rand_range(0, 1) ? MIXED_GROUP : rand_range(0, MIXED_GROUPS - 1);
      end
    end
    header = hdr_make(dst, int'(make_address(rand_range(0, 1023), rand_range(0, 15), port)),
                      length, mclass, (sclass < 0) ? rand_range(0, 3) : sclass,
                      rand_range(0, 3) == 0, nonminimal, inter_group);
    route = model_head(header_t'(header), port, vc, m_bank);
    if (route.kind == ROUTE_OK) return pkt_create(port, vc, header);
  end
  sb_error($sformatf("no deliverable packet found for port %0d", port));
  return 0;
endfunction

// Fault and port reset registers
task automatic fault_write(input logic [15:0] addr, input logic [31:0] data);
  logic error;
  apb_write_raw(addr, data, 4'hF, error);
  if (error) sb_error($sformatf("APB write 0x%04h = 0x%08h: pslverr", addr, data));
endtask

task automatic fault_read(input logic [15:0] addr, output logic [31:0] data);
  logic error;
  apb_read_raw(addr, data, error);
  if (error) sb_error($sformatf("APB read 0x%04h: pslverr", addr));
endtask

// A register pair with one bit per port, ports 31:0 at addr and 63:32 four bytes above
task automatic port_bits_read(input logic [15:0] addr, output logic [NUM_PORTS-1:0] bits);
  logic [63:0] both;
  logic [31:0] data;
  fault_read(addr, data);
  both = {32'b0, data};
  if (NUM_PORTS > 32) begin
    fault_read(16'(addr + 4), data);
    both[63:32] = data;
  end
  bits = both[NUM_PORTS-1:0];
endtask

// Write the word that holds one port's bit
task automatic port_bit_write(input logic [15:0] addr, input int port,
                              input logic [NUM_PORTS-1:0] bits);
  logic [63:0] both;
  both = 64'(bits);
  if (port < 32) reg_write(addr, both[31:0]);
  else reg_write(16'(addr + 4), both[63:32]);
endtask

task automatic cfg_watchdog(input int cycles);
  reg_write(REG_WATCHDOG, 32'(cycles));
endtask

task automatic cfg_reset_min_time(input int cycles);
  reg_write(REG_RESET_MIN_TIME, 32'(cycles));
endtask

task automatic port_reset_set(input int port, input bit hold);
  logic [NUM_PORTS-1:0] bits;
  bits = m_port_reset;
  bits[port] = hold;
  port_bit_write(REG_PORT_RESET_LO, port, bits);
endtask

// Poll a per-port status bit until it reads as wanted; returns the cycles waited, -1 on time-out
task automatic port_status_wait(input logic [15:0] addr, input int port, input bit wanted,
                                input int limit, output int waited);
  logic [NUM_PORTS-1:0] bits;
  int start;
  start = int'(cycle);
  forever begin
    port_bits_read(addr, bits);
    if (bits[port] == wanted) break;
    if (int'(cycle) - start > limit) begin
      waited = -1;
      return;
    end
  end
  waited = int'(cycle) - start;
endtask

// Write-one of one port's bit in a status pair, the others written 0
task automatic port_status_pulse(input logic [15:0] addr, input int port);
  logic [NUM_PORTS-1:0] bits;
  bits = '0;
  bits[port] = 1'b1;
  port_bit_write(addr, port, bits);
endtask

task automatic int_status_read(output logic [NUM_INT_CAUSES-1:0] status);
  logic [31:0] data;
  fault_read(REG_INT_STATUS, data);
  status = data[NUM_INT_CAUSES-1:0];
endtask

task automatic int_status_clear(input logic [NUM_INT_CAUSES-1:0] causes);
  fault_write(REG_INT_STATUS, 32'(causes));
endtask

// Counters by address, read raw
task automatic counter_read(input logic [15:0] addr, output int value);
  logic [31:0] data;
  fault_read(addr, data);
  value = int'(data);
endtask

// Drain: every packet accounted for, the outputs quiet and delayed credits returned
task automatic tb_drain(input int limit = 200_000, input int quiet_cycles = 64);
  int waited;
  int quiet;
  bit settled;
  waited = 0;
  quiet = 0;
  while (waited < limit) begin
    @(posedge clk);
    waited++;
    settled = outstanding == 0;
    for (int p = 0; p < NUM_PORTS && settled; p++) begin
      if (queued[p] != 0 || bfm_in_flight[p] != 0) settled = 1'b0;
    end
    if (|tx_valid || |rx_valid) quiet = 0;
    else if (settled) quiet++;
    if (quiet >= quiet_cycles) return;
  end
  for (int id = 1, shown = 0; id < next_id && shown < 10; id++) begin
    if (!pkt_done[id] && pkt_state[id] != PKT_CREATED) begin
      $display("  outstanding: %s state %0d sent %0d out %0d", pkt_text(id), pkt_state[id],
               pkt_flits_sent[id], pkt_flits_out[id]);
      shown++;
    end
  end
  sb_error($sformatf("drain: %0d packets outstanding after %0d cycles", outstanding, limit));
endtask

// Credits: each partner holds its allotment from the router and has granted its own
task automatic tb_check_credits();
  int waited;
  bit settled;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    settled = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (bfm_link_up[p] && bfm_credits_held[p][v] < m_allotment[p][v]) settled = 1'b0;
        if (bfm_link_up[p] && bfm_return_mode[p] != RETURN_STOPPED && bfm_owed[p][v] != 0) begin
          settled = 1'b0;
        end
      end
    end
  end while (!settled && waited < 4 * NUM_VCS * IBUF_DEPTH);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!bfm_link_up[p]) continue;
    for (int v = 0; v < NUM_VCS; v++) begin
      // Credits granted before an allotment cut stay valid until they are used
      if (bfm_credits_held[p][v] != m_allotment[p][v] &&
          !(bfm_credits_held[p][v] > m_allotment[p][v] && bfm_grants_since_cfg[p][v] == 0)) begin
        sb_error($sformatf("credits: port %0d vc %0d partner holds %0d, allotment %0d", p, v,
                           bfm_credits_held[p][v], m_allotment[p][v]));
      end
      if (bfm_return_mode[p] != RETURN_STOPPED &&
          (bfm_owed[p][v] != 0 ||
           bfm_router_holds[p][v] - bfm_reclaim[p][v] != bfm_allotment[p][v])) begin
        sb_error($sformatf("credits: output %0d vc %0d holds %0d (%0d owed), allotment %0d", p,
                           v, bfm_router_holds[p][v], bfm_owed[p][v], bfm_allotment[p][v]));
      end
    end
  end
endtask

// Expected fault outcomes that the end checks compare. Discards at an output are kept per VC.
// Where the rest of a packet cut at link down may be booked as either kind, the two output
// selects are compared as one sum. The drain and per-VC counters are read only by the tests
// that set check_fault_counters.
int exp_drain_discard[NUM_PORTS][NUM_VCS];
bit exp_discard_either[NUM_PORTS];
logic [NUM_INT_CAUSES-1:0] exp_int_faults = '0;
bit check_fault_counters = 1'b0;
int packets_out_vc[NUM_PORTS][NUM_VCS];

// Heads sent per output VC, seen as the partner sees them
always @(posedge clk) begin
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (tx_valid[p] && tx_head[p] && rst_n && ready[p] && partner_ready[p]) begin
      packets_out_vc[p][int'(tx_vc[p])]++;
    end
  end
end

function automatic int drain_discard_total(input int port);
  int total;
  total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += exp_drain_discard[port][v];
  return total;
endfunction

task automatic counter_expect(input logic [15:0] addr, input int expected, input string name);
  logic [31:0] data;
  logic error;
  apb_read_raw(addr, data, error);
  if (error || data != 32'(expected)) begin
    sb_error($sformatf("%s: %0d (pslverr %b), expected %0d", name, data, error, expected));
  end
endtask

// Input and output counters against the counts of the scoreboard
task automatic tb_check_counters();
  logic [31:0] data;
  logic [31:0] int_status;
  logic [NUM_INT_CAUSES-1:0] expected_status;
  logic [NUM_INT_CAUSES-1:0] skipped_status;
  logic error;
  int expected;
  int sampled;
  int discarded;
  bit faulted;

  // Interrupt status first; a reason that no input counted needs no counter reads
  expected_status = exp_int_faults;
  expected_status[NUM_REASONS-1:0] = '0;
  skipped_status = '0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int r = 0; r < NUM_REASONS; r++) begin
      if (exp_in_count[p][r] != 0) expected_status[r] = 1'b1;
      if (skip_in_count[p][r]) skipped_status[r] = 1'b1;
    end
  end
  apb_read_raw(REG_INT_STATUS, int_status, error);
  if ((int_status[NUM_INT_CAUSES-1:0] & ~skipped_status) != (expected_status & ~skipped_status))
  begin
    sb_error($sformatf("INT_STATUS 0x%05h, expected 0x%05h", int_status[NUM_INT_CAUSES-1:0],
                       expected_status));
  end
  if (irq !== |(int_status[NUM_INT_CAUSES-1:0] & m_int_enable)) begin
    sb_error($sformatf("irq %b with INT_STATUS 0x%05h INT_ENABLE 0x%05h", irq,
                       int_status[NUM_INT_CAUSES-1:0], m_int_enable));
  end

  // Every counter of four ports, and the others where a reason was counted or a fault hit
  sampled = int'(seed_hash(seed_name) % 16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    faulted = exp_out_discard[p] != 0 || drain_discard_total(p) != 0 || exp_discard_either[p];
    for (int s = 0; s < NUM_REASONS + 2; s++) begin
      if (skip_in_count[p][s]) continue;
      if (s < NUM_REASONS && p % 16 != sampled && !int_status[s] && !expected_status[s]) continue;
      expected = (s == CNT_IN_FLITS) ? flits_in[p] : exp_in_count[p][s];
      counter_expect(16'(REG_IN_COUNTER_BASE + 128 * p + 4 * s), expected,
                     $sformatf("IN_COUNTER port %0d select %0d", p, s));
    end
    if (m_adaptive_used) begin
      apb_read_raw(16'(REG_IN_COUNTER_BASE + 128 * p + 4 * CNT_IN_NONMINIMAL), data, error);
      if (error || data != 32'(nonminimal_out[p])) begin
        sb_error($sformatf("IN_COUNTER port %0d non-minimal: %0d (pslverr %b), expected %0d", p,
                           data, error, nonminimal_out[p]));
      end
    end
    if (skip_out_count[p]) continue;
    counter_expect(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * CNT_OUT_FLITS), flits_out[p],
                   $sformatf("OUT_COUNTER port %0d flits sent", p));
    counter_expect(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * CNT_OUT_PACKETS), packets_out[p],
                   $sformatf("OUT_COUNTER port %0d packets sent", p));
    if (exp_discard_either[p]) begin
      apb_read_raw(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * CNT_OUT_LINK_DOWN), data, error);
      discarded = int'(data);
      apb_read_raw(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * SEL_OUT_DRAIN), data, error);
      discarded += int'(data);
      expected = exp_out_discard[p] + drain_discard_total(p);
      if (discarded != expected) begin
        sb_error($sformatf("OUT_COUNTER port %0d link-down and drain discards: %0d, expected %0d",
                           p, discarded, expected));
      end
    end else begin
      counter_expect(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * CNT_OUT_LINK_DOWN),
                     exp_out_discard[p], $sformatf("OUT_COUNTER port %0d link-down discards", p));
      if (check_fault_counters) begin
        counter_expect(16'(REG_OUT_COUNTER_BASE + 128 * p + 4 * SEL_OUT_DRAIN),
                       drain_discard_total(p),
                       $sformatf("OUT_COUNTER port %0d drain discards", p));
      end
    end

    // Per-VC output counters where the test keeps them
    if (!check_fault_counters || (p % 16 != sampled && !faulted)) continue;
    for (int v = 0; v < NUM_VCS; v++) begin
      counter_expect(16'(REG_VC_COUNTERS + 256 * p + 32 * KIND_OUT_FLITS + 4 * v),
                     flits_out_vc[p][v], $sformatf("VC_COUNTER port %0d vc %0d flits sent", p, v));
      counter_expect(16'(REG_VC_COUNTERS + 256 * p + 32 * KIND_OUT_PACKETS + 4 * v),
                     packets_out_vc[p][v],
                     $sformatf("VC_COUNTER port %0d vc %0d packets sent", p, v));
      if (exp_out_discard[p] == 0) begin
        counter_expect(16'(REG_VC_COUNTERS + 256 * p + 32 * KIND_OUT_DISCARD + 4 * v),
                       exp_drain_discard[p][v],
                       $sformatf("VC_COUNTER port %0d vc %0d output discards", p, v));
      end
    end
  end
endtask

// Every expected delivery seen
function automatic void tb_check_packets();
  int missing;
  missing = 0;
  for (int id = 1; id < next_id; id++) begin
    if (pkt_state[id] == PKT_CREATED) continue;
    if ((pkt_exp_kind[id] == EXP_DELIVER || pkt_exp_kind[id] == EXP_POISON) &&
        !pkt_out_done[id]) begin
      if (missing < 10) $display("  missing: %s", pkt_text(id));
      missing++;
    end
  end
  if (missing != 0) sb_error($sformatf("%0d packets never left the router", missing));
endfunction

task automatic tb_end_checks();
  tb_drain(tb_drain_limit);
  tb_check_packets();
  if (!tb_skip_credit_checks) tb_check_credits();
  if (!tb_skip_counter_checks) tb_check_counters();
endtask
