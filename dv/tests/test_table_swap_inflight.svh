// Bank swaps with 33-flit packets in flight on every port. The two banks send every destination
// to different ports, so the output shows which bank routed each packet.
`include "fault_helpers.svh"

localparam int SwapGroups = 8;
localparam int SwapRouters = 15;
localparam int SwapCount = 6;
localparam int SwapWarmUp = 600;

int swap_pready[$];

// Old contents: other groups over pairs of global links, routers to local ports 17 to 31.
// New contents: other groups over groups of four local links, routers to local ports 33 to 47.
task automatic swap_tables(input bit second);
  for (int g = 1; g <= SwapGroups; g++) begin
    if (!second) cfg_group_entry(g, 1'b1, 48 + 2 * (g - 1), 2);
    else cfg_group_entry(g, 1'b1, 16 + 4 * (g - 1), 4);
  end
  for (int r = 1; r <= SwapRouters; r++) cfg_ingroup_entry(r, 1'b1, second ? 32 + r : 16 + r);
endtask

// Bank that routes a head presented on rx in the given cycle
function automatic bit swap_bank_at(input int head_cycle, input bit first_bank);
  bit bank;
  bank = first_bank;
  foreach (swap_pready[i]) if (head_cycle >= swap_pready[i] - 1) bank = ~bank;
  return bank;
endfunction

// A 33-flit packet whose route needs a table, or now and then one to our own terminals
function automatic int swap_packet(input int port);
  logic [HEADER_W-1:0] header;
  route_t other;
  int id;
  int dst;
  int mclass;
  int vc;
  mclass = rand_range(0, 1);
  vc = random_vc(port, mclass);
  if (port < 16) dst = int'(make_address(rand_range(1, SwapGroups), rand_range(0, 31),
                                         rand_range(0, 63)));
  else if (rand_range(0, 3) == 0) dst = int'(make_address(0, 0, rand_range(0, 15)));
  else dst = int'(make_address(0, rand_range(1, SwapRouters), rand_range(0, 63)));
  header = hdr_make(dst, int'(make_address(rand_range(0, 511), rand_range(0, 31), port)),
                    MAX_PKT_LEN, mclass, rand_range(0, NUM_SCLASSES - 1));
  id = pkt_create(port, vc, header);
  other = model_head(header_t'(header), port, vc, ~m_bank);
  if (other.kind == ROUTE_OK) sb_expect_alternative(id, other.port, other.vc);
  return id;
endfunction

task automatic swap_traffic();
  int id;
  while (!traffic_stop) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (queued[p] < 2) begin
        id = swap_packet(p);
        if (pkt_exp_kind[id] != EXP_DELIVER) begin
          tb_fail($sformatf("swap packet not deliverable: %s", pkt_text(id)));
          return;
        end
        sb_queue_packet(id);
      end
    end
    tb_wait(4);
  end
endtask

task automatic test_table_swap_inflight();
  route_t route;
  bit first_bank;
  bit bank;
  int first_id;
  int boundary;
  int checked;
  int by_bank[2];
  int pready_cycle;
  header_t header;

  // Terminals 0 to 15, locals 16 to 47, globals 48 to 63 in group 0, router 0
  cfg_field_widths(6, 5, 9);
  cfg_router_id(0, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    m_role[p] = (p < 16) ? 2'(ROLE_TERMINAL) : (p < 48) ? 2'(ROLE_LOCAL) : 2'(ROLE_GLOBAL);
  end
  cfg_roles_write();
  swap_tables(1'b0);
  cfg_swap();
  swap_tables(1'b1);
  first_bank = m_bank;

  // Every input keeps a 33-flit packet going; swaps land at random points of the stream
  first_id = next_id;
  traffic_stop = 1'b0;
  fork
    swap_traffic();
  join_none
  tb_wait(SwapWarmUp);
  for (int k = 0; k < SwapCount; k++) begin
    apb_write_timed(REG_CTRL, {23'b0, 1'b1, 6'b0, m_read_clear, m_adaptive}, pready_cycle);
    swap_pready.push_back(pready_cycle);
    reg_expect(REG_STATUS, {31'b0, m_bank});
    tb_wait(rand_range(100, 300));
  end
  traffic_stop = 1'b1;
  tb_drain(40000);

  // Each packet left where the bank of its head's cycle sends it
  boundary = 0;
  checked = 0;
  by_bank = '{0, 0};
  for (int id = first_id; id < next_id; id++) begin
    if (pkt_state[id] == PKT_CREATED || pkt_head_cycle[id] < 0) continue;
    bank = swap_bank_at(pkt_head_cycle[id], first_bank);
    header = header_t'(pkt_header[id]);
    route = model_head(header, pkt_src[id], pkt_in_vc[id], bank);
    checked++;
    by_bank[bank]++;
    foreach (swap_pready[i]) begin
      if (pkt_head_cycle[id] == swap_pready[i] - 1 || pkt_head_cycle[id] == swap_pready[i] - 2)
        boundary++;
    end
    if (route.kind != ROUTE_OK || pkt_out_port[id] != route.port ||
        pkt_out_vc[id] != route.vc) begin
      sb_error($sformatf("%s: head in cycle %0d takes bank %0d to port %0d vc %0d, left on %0d vc %0d",
                         pkt_text(id), pkt_head_cycle[id], bank, route.port, route.vc,
                         pkt_out_port[id], pkt_out_vc[id]));
    end
  end
  $display("table_swap: %0d packets checked, %0d by bank 0, %0d by bank 1, %0d heads %s", checked,
           by_bank[0], by_bank[1], boundary, "in the two cycles before a swap");
  tb_figure("table_swap_boundary_heads", real'(boundary), ">", 0.0);
  if (boundary == 0) sb_error("no head arrived in the two cycles that decide a swap");
endtask
