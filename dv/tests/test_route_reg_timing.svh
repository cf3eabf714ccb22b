// Routing registers written while single heads arrive in the cycles around the write
`include "planned_write_helpers.svh"

localparam int RouteRegGroup = 3;
localparam int RouteRegRouter = 2;
localparam int RouteRegOtherRouter = 5;
localparam int RouteRegDestGroup = 5;
localparam int RouteRegGroupCount = 8;
localparam int RouteRegInput = 0;
localparam int RouteRegTerminal = 1;
localparam int RouteRegGlobal = NUM_PORTS * 5 / 8;
localparam int RouteRegLocal = (NUM_PORTS > 4) ? 20 : RouteRegGlobal;
localparam int RouteRegFirstOffset = -2;
localparam int RouteRegLastOffset = 1;
localparam int RouteRegSettle = 60;

int route_reg_rounds = 0;
int route_reg_nonminimal = 0;

// Group 5 over two global links, every other router through one local port. The reduced build
// has no port to spare for the local one, so its in-group routes end on a global port and are
// unroutable.
task automatic route_reg_tables();
  for (int g = 0; g < RouteRegGroupCount; g++) begin
    cfg_group_entry(g, g == RouteRegDestGroup, RouteRegGlobal, 2);
  end
  for (int r = 0; r < INGROUP_TABLE_DEPTH && r < 16; r++) cfg_ingroup_entry(r, 1'b1, RouteRegLocal);
endtask

task automatic route_reg_fabric();
  cfg_field_widths(6, 4, 10);
  cfg_router_id(RouteRegGroup, RouteRegRouter);
  for (int p = 0; p < NUM_PORTS; p++) m_role[p] = 2'(ROLE_TERMINAL);
  m_role[RouteRegLocal] = 2'(ROLE_LOCAL);
  m_role[RouteRegGlobal] = 2'(ROLE_GLOBAL);
  m_role[RouteRegGlobal+1] = 2'(ROLE_GLOBAL);
  cfg_roles_write();
  route_reg_tables();
  cfg_swap();
  route_reg_tables();
  reg_write(REG_GROUP_COUNT, 32'(RouteRegGroupCount));
endtask

// Route of a head with one register at a given value; the mirror keeps that value. With every
// candidate idle the congestion estimates tie at 0, so adaptive routing takes the lowest port.
function automatic route_t route_reg_route(input logic [HEADER_W-1:0] header, input int vc,
                                           input logic [15:0] addr, input logic [31:0] value);
  route_t route;
  void'(model_reg_write(int'(addr), value, 4'hF));
  route = model_head(header_t'(header), RouteRegInput, vc, m_bank);
  if (route.kind == ROUTE_OK && m_adaptive && route.legal != '0) begin
    for (int p = NUM_PORTS - 1; p >= 0; p--) if (route.legal[p]) route.port = p;
    route.vc = route.role_vc[int'(m_role[route.port])];
  end
  return route;
endfunction

function automatic bit route_reg_same(input route_t first, input route_t second);
  if (first.kind != second.kind) return 1'b0;
  if (first.kind == ROUTE_OK) return first.port == second.port && first.vc == second.vc;
  return first.reason == second.reason;
endfunction

function automatic string route_reg_outcome(input route_t route);
  reason_e reason;
  if (route.kind == ROUTE_OK) return $sformatf("port %0d vc %0d", route.port, route.vc);
  if (route.kind == ROUTE_UNDEFINED) return "no defined outcome";
  reason = reason_e'(route.reason);
  return $sformatf("a drop as %s", reason.name());
endfunction

function automatic int route_reg_own_terminal();
  return int'(make_address(RouteRegGroup, RouteRegRouter, RouteRegTerminal));
endfunction

function automatic int route_reg_remote();
  return int'(make_address(RouteRegDestGroup, rand_range(0, 15), rand_range(0, 63)));
endfunction

// A head from the input to dst, with a source drawn until the model, as the mirror stands,
// sends it to want_port (any outcome when want_port is negative)
function automatic logic [HEADER_W-1:0] route_reg_header(input int dst, input int want_port);
  logic [HEADER_W-1:0] header;
  route_t route;
  for (int attempt = 0; attempt < 200; attempt++) begin
    header = hdr_make(dst, int'(make_address(rand_range(0, 1023), rand_range(0, 15),
                                             rand_range(0, 63))), 1, 0);
    route = model_head(header_t'(header), RouteRegInput, 0, m_bank);
    if (want_port < 0 || (route.kind == ROUTE_OK && route.port == want_port)) return header;
  end
  max_errors = 1;
  sb_error($sformatf("stimulus: no flow to 0x%05h found that leaves on port %0d", dst, want_port));
  return header;
endfunction

// One write from from_value to to_value with the head on rx in cycle P + offset
task automatic route_reg_round(input string name, input logic [15:0] addr,
                               input logic [31:0] from_value, input logic [31:0] to_value,
                               input int offset, input logic [HEADER_W-1:0] header,
                               input int vc);
  route_t old_route;
  route_t new_route;
  route_t expected;
  string seen;
  logic error;
  int id;
  int setup;
  int pready;
  int head;
  bit wrong;

  // Outcomes of both values, the mirror back at the old one
  new_route = route_reg_route(header, vc, addr, to_value);
  old_route = route_reg_route(header, vc, addr, from_value);
  if (route_reg_same(old_route, new_route) || old_route.kind == ROUTE_UNDEFINED ||
      new_route.kind == ROUTE_UNDEFINED) begin
    tb_fail($sformatf("stimulus: %s 0x%08h and 0x%08h give %s and %s", name, from_value,
                      to_value, route_reg_outcome(old_route), route_reg_outcome(new_route)));
    return;
  end
  expected = (offset < 0) ? old_route : new_route;

  // The head waits at the partner on a held credit
  @(negedge clk);
  bfm_inject_rate[RouteRegInput] = 0;
  partner_wait_credits(RouteRegInput, vc, 1);
  id = pkt_create(RouteRegInput, vc, header);
  sb_expect_any(id);
  sb_queue_packet(id);
  if (expected.kind == ROUTE_OK) exp_in_count[RouteRegInput][CNT_IN_PACKETS]++;
  else exp_in_count[RouteRegInput][expected.reason]++;

  // Write and head
  setup = int'(cycle) + 4;
  head = setup + ApbSetupToReady + offset;
  void'(model_reg_write(int'(addr), to_value, 4'hF));
  fork
    partner_send_at(RouteRegInput, head);
  join_none
  apb_write_planned(addr, to_value, setup, pready, error);
  wait fork;
  if (error) sb_error($sformatf("%s write 0x%08h: pslverr", name, to_value));
  if (pkt_head_cycle[id] != head) begin
    tb_fail($sformatf("stimulus: head of pkt %0d on rx in cycle %0d, planned for %0d", id,
                      pkt_head_cycle[id], head));
  end
  tb_wait(RouteRegSettle);

  // Outcome at the pins
  if (pkt_out_port[id] >= 0) begin
    seen = $sformatf("left on port %0d vc %0d", pkt_out_port[id], pkt_out_vc[id]);
    wrong = expected.kind != ROUTE_OK || pkt_out_port[id] != expected.port ||
        pkt_out_vc[id] != expected.vc;
  end else begin
    seen = "did not leave";
    wrong = expected.kind == ROUTE_OK;
  end
  $display("route_reg %s 0x%08h -> 0x%08h, apb_pready %0d: head in %s %s, expected %s", name,
           from_value, to_value, pready, cycle_offset_text("P", offset), seen,
           route_reg_outcome(expected));
  if (wrong) begin
    sb_error($sformatf({"%s 0x%08h -> 0x%08h with apb_pready in cycle P = %0d: the head of ",
                        "pkt %0d on rx %0d vc %0d in cycle %s %s, the %s value gives %s (old %s, ",
                        "new %s)"}, name, from_value, to_value, pready, id, RouteRegInput, vc,
                       cycle_offset_text("P", offset), seen, (offset < 0) ? "old" : "new",
                       route_reg_outcome(expected), route_reg_outcome(old_route),
                       route_reg_outcome(new_route)));
  end
  route_reg_rounds++;
endtask

// Every offset, in both directions
task automatic route_reg_sweep(input string name, input logic [15:0] addr,
                               input logic [31:0] first, input logic [31:0] second,
                               input logic [HEADER_W-1:0] header, input int vc = 0);
  for (int offset = RouteRegFirstOffset; offset <= RouteRegLastOffset; offset++) begin
    route_reg_round(name, addr, first, second, offset, header, vc);
    route_reg_round(name, addr, second, first, offset, header, vc);
  end
endtask

function automatic logic [31:0] route_reg_role_word(input int port);
  logic [31:0] data;
  data = '0;
  for (int i = 0; i < 16 && 16 * (port / 16) + i < NUM_PORTS; i++) begin
    data[2*i+:2] = m_role[16*(port/16)+i];
  end
  return data;
endfunction

function automatic logic [31:0] route_reg_ctrl_word(input bit adaptive);
  return {23'b0, 1'b0, 6'b0, m_read_clear, adaptive};
endfunction

task automatic route_reg_finish(input string name);
  $display("route_reg %s: %0d writes, heads from P%0d to P+%0d", name, route_reg_rounds,
           RouteRegFirstOffset, RouteRegLastOffset);
  tb_figure($sformatf("route_reg_%s_writes", name), real'(route_reg_rounds), ">=", 8.0);
endtask

// The terminal route becomes an in-group route
task automatic test_route_reg_router_id();
  logic [HEADER_W-1:0] header;
  route_reg_fabric();
  header = route_reg_header(route_reg_own_terminal(), RouteRegTerminal);
  route_reg_sweep("ROUTER_ID", REG_ROUTER_ID,
                  {10'b0, 6'(RouteRegRouter), 6'b0, 10'(RouteRegGroup)},
                  {10'b0, 6'(RouteRegOtherRouter), 6'b0, 10'(RouteRegGroup)}, header);
  route_reg_finish("router_id");
endtask

// One bit moves from the terminal field to the router field
task automatic test_route_reg_field_widths();
  logic [HEADER_W-1:0] header;
  route_reg_fabric();
  header = route_reg_header(route_reg_own_terminal(), RouteRegTerminal);
  route_reg_sweep("FIELD_WIDTHS", REG_FIELD_WIDTHS, {12'b0, 4'd10, 5'b0, 3'd4, 5'b0, 3'd6},
                  {12'b0, 4'd10, 5'b0, 3'd5, 5'b0, 3'd5}, header);
  route_reg_finish("field_widths");
endtask

// The hashed link leaves routing and the flow moves to the other link
task automatic test_route_reg_port_valid();
  logic [HEADER_W-1:0] header;
  logic [63:0] valid;
  logic [15:0] addr;
  logic [31:0] word;
  route_reg_fabric();
  header = route_reg_header(route_reg_remote(), RouteRegGlobal);
  valid = 64'(m_port_valid);
  word = (RouteRegGlobal < 32) ? valid[31:0] : valid[63:32];
  addr = port_word_addr(REG_PORT_VALID_LO, RouteRegGlobal);
  route_reg_sweep("PORT_VALID", addr, word, word & ~port_word_bit(RouteRegGlobal), header);
  route_reg_finish("port_valid");
endtask

// The hashed link turns terminal, which no group route may take; then the arrival port turns
// global, which refuses a level-0 head, or disabled where every level is 0
task automatic test_route_reg_port_role();
  logic [HEADER_W-1:0] header;
  logic [15:0] addr;
  logic [31:0] word;
  logic [31:0] changed;
  route_t old_route;
  route_t new_route;
  route_reg_fabric();
  header = route_reg_header(route_reg_remote(), RouteRegGlobal);
  addr = 16'(REG_PORT_ROLE_BASE + 4 * (RouteRegGlobal / 16));
  word = route_reg_role_word(RouteRegGlobal);
  changed = word;
  changed[2*(RouteRegGlobal%16)+:2] = 2'(ROLE_TERMINAL);
  route_reg_sweep("PORT_ROLE output", addr, word, changed, header);

  header = route_reg_header(route_reg_own_terminal(), RouteRegTerminal);
  addr = 16'(REG_PORT_ROLE_BASE + 4 * (RouteRegInput / 16));
  word = route_reg_role_word(RouteRegInput);
  changed = word;
  changed[2*(RouteRegInput%16)+:2] = 2'(ROLE_GLOBAL);
  new_route = route_reg_route(header, 0, addr, changed);
  old_route = route_reg_route(header, 0, addr, word);
  if (route_reg_same(old_route, new_route)) begin
    changed[2*(RouteRegInput%16)+:2] = 2'(ROLE_DISABLED);
  end
  route_reg_sweep("PORT_ROLE arrival", addr, word, changed, header);
  route_reg_finish("port_role");
endtask

// Adaptive routing takes the lowest idle link where the hash takes the other
task automatic test_route_reg_adaptive();
  logic [HEADER_W-1:0] header;
  route_reg_fabric();
  header = route_reg_header(route_reg_remote(), RouteRegGlobal + 1);
  route_reg_sweep("CTRL", REG_CTRL, route_reg_ctrl_word(1'b0), route_reg_ctrl_word(1'b1), header);
  route_reg_finish("adaptive");
endtask

// GROUP_COUNT acts through the intermediate groups that an input draws ahead of its heads. At
// the lower count every draw that survives is group 5, the head's own destination, so no head
// can leave non-minimally. At the higher count group 6 can be drawn, but whether an input holds
// it when a head arrives depends on its draws, so heads from P on may take either exit.
localparam int RouteRegNonminimalGroup = 6;
localparam int RouteRegFewGroups = 6;
localparam int RouteRegMoreGroups = 7;
localparam int RouteRegLoadedAllotment = 256;
localparam int RouteRegFilterSettle = 200;

// Group 5 over one link that reads as loaded, group 6 over one idle link
task automatic route_reg_ugal_tables();
  for (int g = 0; g < RouteRegGroupCount; g++) begin
    if (g == RouteRegDestGroup) cfg_group_entry(g, 1'b1, RouteRegGlobal, 1);
    else if (g == RouteRegNonminimalGroup) cfg_group_entry(g, 1'b1, RouteRegGlobal + 1, 1);
    else cfg_group_entry(g, 1'b0, 0, 0);
  end
endtask

task automatic route_reg_group_count_round(input int offset, input logic [HEADER_W-1:0] header);
  route_t minimal;
  string seen;
  string allowed;
  logic error;
  int id;
  int setup;
  int pready;
  int head;
  bit nonminimal;
  bit wrong;

  // A swap throws away the held draws, and the new ones are made at the lower count
  cfg_swap();
  tb_wait(20);
  minimal = model_head(header_t'(header), RouteRegInput, 0, m_bank);

  @(negedge clk);
  bfm_inject_rate[RouteRegInput] = 0;
  partner_wait_credits(RouteRegInput, 0, 1);
  id = pkt_create(RouteRegInput, 0, header);
  sb_expect_any(id);
  sb_queue_packet(id);
  exp_in_count[RouteRegInput][CNT_IN_PACKETS]++;

  setup = int'(cycle) + 4;
  head = setup + ApbSetupToReady + offset;
  void'(model_reg_write(int'(REG_GROUP_COUNT), 32'(RouteRegMoreGroups), 4'hF));
  fork
    partner_send_at(RouteRegInput, head);
  join_none
  apb_write_planned(REG_GROUP_COUNT, 32'(RouteRegMoreGroups), setup, pready, error);
  wait fork;
  if (error) sb_error("GROUP_COUNT write: pslverr");
  if (pkt_head_cycle[id] != head) begin
    tb_fail($sformatf("stimulus: head of pkt %0d on rx in cycle %0d, planned for %0d", id,
                      pkt_head_cycle[id], head));
  end
  tb_wait(RouteRegSettle);

  nonminimal = pkt_nonminimal_out[id];
  if (pkt_out_port[id] < 0) seen = "did not leave";
  else seen = $sformatf("left on port %0d vc %0d", pkt_out_port[id], pkt_out_vc[id]);
  if (nonminimal) seen = {seen, " non-minimally"};
  allowed = route_reg_outcome(minimal);
  if (offset >= 0) allowed = $sformatf("%s or a non-minimal exit on port %0d", allowed,
                                       RouteRegGlobal + 1);
  wrong = !(pkt_out_port[id] == minimal.port && pkt_out_vc[id] == minimal.vc && !nonminimal) &&
      !(offset >= 0 && nonminimal && pkt_out_port[id] == RouteRegGlobal + 1);
  $display("route_reg GROUP_COUNT %0d -> %0d, apb_pready %0d: head in %s %s", RouteRegFewGroups,
           RouteRegMoreGroups, pready, cycle_offset_text("P", offset), seen);
  if (wrong) begin
    sb_error($sformatf({"GROUP_COUNT %0d -> %0d with apb_pready in cycle P = %0d: the head of ",
                        "pkt %0d on rx %0d in cycle %s %s, expected %s"}, RouteRegFewGroups,
                       RouteRegMoreGroups, pready, id, RouteRegInput,
                       cycle_offset_text("P", offset), seen, allowed));
  end
  if (offset >= 0 && nonminimal) route_reg_nonminimal++;
  route_reg_rounds++;
  reg_write(REG_GROUP_COUNT, 32'(RouteRegFewGroups));
endtask

// Long after a raise the input holds group 6, so the two counts do give different exits
task automatic route_reg_group_count_control(input logic [HEADER_W-1:0] header);
  int id;
  reg_write(REG_GROUP_COUNT, 32'(RouteRegMoreGroups));
  tb_wait(RouteRegFilterSettle);
  @(negedge clk);
  bfm_inject_rate[RouteRegInput] = 100;
  id = pkt_create(RouteRegInput, 0, header);
  sb_expect_any(id);
  exp_in_count[RouteRegInput][CNT_IN_PACKETS]++;
  pkt_send(id);
  tb_wait(RouteRegSettle);
  $display("route_reg GROUP_COUNT %0d for %0d cycles: head left on port %0d, non-minimal %0d",
           RouteRegMoreGroups, RouteRegFilterSettle, pkt_out_port[id], pkt_nonminimal_out[id]);
  if (!pkt_nonminimal_out[id] || pkt_out_port[id] != RouteRegGlobal + 1) begin
    sb_error($sformatf({"GROUP_COUNT %0d for %0d cycles: the head of pkt %0d left on port %0d, ",
                        "expected a non-minimal exit on port %0d"}, RouteRegMoreGroups,
                       RouteRegFilterSettle, id, pkt_out_port[id], RouteRegGlobal + 1));
  end
  reg_write(REG_GROUP_COUNT, 32'(RouteRegFewGroups));
endtask

// Port 40 reads as loaded through a downstream allotment above what its partner grants
task automatic test_route_reg_group_count();
  logic [HEADER_W-1:0] header;
  route_reg_fabric();
  header = route_reg_header(route_reg_remote(), RouteRegGlobal);
  route_reg_ugal_tables();
  cfg_swap();
  route_reg_ugal_tables();
  reg_write(REG_GROUP_COUNT, 32'(RouteRegFewGroups));
  reg_write(16'(REG_DS_ALLOTMENT_BASE + 4 * VC_STRIDE * RouteRegGlobal),
            32'(RouteRegLoadedAllotment));
  reg_write(REG_CTRL, route_reg_ctrl_word(1'b1));
  tb_wait(RouteRegFilterSettle);
  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = RouteRegFirstOffset; offset <= RouteRegLastOffset; offset++) begin
      route_reg_group_count_round(offset, header);
    end
  end
  route_reg_group_count_control(header);
  $display("route_reg group_count: %0d heads in P or P+1 left non-minimally", route_reg_nonminimal);
  route_reg_finish("group_count");
endtask
