// Group and in-group table routing, level rules, live mask and flow hash, in both banks

localparam int RoutingGroup = 5;
localparam int RoutingRouter = 3;

// Groups that have entries, then groups whose entry is invalid or empty
int routing_groups[$] = '{0, 1, 2, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20};

// The reduced build has a terminal port 0, a local port 1 and global ports 2 and 3, 16 group
// entries and 4 in-group entries. Its entries keep the kinds of the full tables: several links,
// a narrower group 1 in the second bank, a candidate of the wrong role, an invalid entry, a
// zero count, a base and a count past the ports, and router 0 left invalid in the second bank.
localparam bit RoutingReduced = NUM_PORTS < 64;
localparam int RoutingGroup1Links = RoutingReduced ? 2 : 8;
localparam int RoutingGroup1Used = RoutingReduced ? 2 : 6;

task automatic routing_tables_reduced(input bit second);
  cfg_group_entry(0, 1'b1, 1, 3);
  cfg_group_entry(1, 1'b1, 2, second ? 1 : RoutingGroup1Links);
  cfg_group_entry(2, 1'b1, 0, 1);
  cfg_group_entry(4, 1'b1, 2, 2);
  cfg_group_entry(6, 1'b1, 2, 2);
  cfg_group_entry(7, 1'b0, 1, 2);
  cfg_group_entry(8, 1'b1, 1, 0);
  cfg_group_entry(9, 1'b1, 20, 1);
  cfg_group_entry(10, 1'b1, 1, 16);
  for (int g = 11; g < GROUP_TABLE_DEPTH; g++) begin
    cfg_group_entry(g, 1'b1, 1 + g % 3, (g % 3 == 2) ? 1 : 1 + g % 2);
  end
  cfg_group_entry(RoutingGroup, 1'b1, 1, 2);
  cfg_ingroup_entry(0, !second, 1);
  cfg_ingroup_entry(1, 1'b1, 2);
  cfg_ingroup_entry(2, 1'b1, 1);
  cfg_ingroup_entry(3, 1'b1, 1);
endtask

// Entries of one bank; the second bank narrows group 1 and moves router 0
task automatic routing_tables(input bit second);
  if (RoutingReduced) begin
    routing_tables_reduced(second);
    return;
  end
  cfg_group_entry(0, 1'b1, 47, 4);
  cfg_group_entry(1, 1'b1, 51, second ? 4 : 8);
  cfg_group_entry(2, 1'b1, 16, 3);
  cfg_group_entry(4, 1'b1, 59, 4);
  cfg_group_entry(6, 1'b1, 62, 3);
  cfg_group_entry(7, 1'b0, 47, 2);
  cfg_group_entry(8, 1'b1, 47, 0);
  cfg_group_entry(9, 1'b1, 20, 1);
  cfg_group_entry(10, 1'b1, 40, 16);
  for (int g = 11; g <= 20; g++) cfg_group_entry(g, 1'b1, 47 + g % 12, 1 + g % 4);
  cfg_group_entry(RoutingGroup, 1'b1, 30, 2);
  for (int r = 0; r < 32; r++) begin
    case (r)
      0: cfg_ingroup_entry(r, 1'b1, second ? 46 : 16);
      28: cfg_ingroup_entry(r, 1'b1, 5);
      29: cfg_ingroup_entry(r, 1'b1, 50);
      30: cfg_ingroup_entry(r, 1'b1, 20);
      31: cfg_ingroup_entry(r, 1'b0, 16);
      default: cfg_ingroup_entry(r, 1'b1, 16 + r);
    endcase
  end
endtask

// A random header that the model routes or drops with a defined outcome
function automatic int routing_packet(input int port, input int flow_src[8], input int flow_dst[8],
                                      input int flow_mclass[8]);
  logic [HEADER_W-1:0] header;
  route_t route;
  int mclass;
  int vc;
  int dst;
  int src;
  int kind;
  int flow;
  bit ordered;
  bit nonminimal;
  int inter_group;
  for (int attempt = 0; attempt < 100; attempt++) begin
    kind = rand_range(0, 99);
    nonminimal = 1'b0;
    inter_group = 0;
    ordered = 1'b0;
    if (kind < 40) begin
      flow = rand_range(0, 7);
      src = flow_src[flow];
      dst = flow_dst[flow];
      mclass = flow_mclass[flow];
      ordered = 1'b1;
    end else begin
      src = int'(make_address(rand_range(0, 1023), rand_range(0, 31), rand_range(0, 31)));
      mclass = rand_range(0, 1);
      if (kind < 55) begin
        dst = int'(make_address(RoutingGroup, RoutingRouter, rand_range(0, 31)));
      end else if (kind < 70) begin
        dst = int'(make_address(RoutingGroup, rand_range(0, 31), rand_range(0, 31)));
      end else begin
        dst = int'(make_address(routing_groups[rand_range(0, routing_groups.size() - 1)],
                                rand_range(0, 31), rand_range(0, 31)));
      end
      if (rand_range(0, 4) == 0) begin
        nonminimal = 1'b1;
        inter_group = rand_range(0, 2) == 0 ? RoutingGroup :
            routing_groups[rand_range(0, routing_groups.size() - 1)];
      end
    end
    vc = random_vc(port, mclass);
    header = hdr_make(dst, src, rand_range(1, 8), mclass, rand_range(0, 3), ordered, nonminimal,
                      inter_group);
    route = model_head(header_t'(header), port, vc, m_bank);

    // Keep about one drop in six so that most traffic checks the route itself
    if (route.kind == ROUTE_OK || (route.kind == ROUTE_DROP && rand_range(0, 3) == 0)) begin
      return pkt_create(port, vc, header);
    end
  end
  sb_error($sformatf("no defined route found for port %0d", port));
  return 0;
endfunction

task automatic routing_traffic(input int packets_per_port);
  int flow_src[NUM_PORTS][8];
  int flow_dst[NUM_PORTS][8];
  int flow_mclass[NUM_PORTS][8];
  int id;

  // Ordered flows of each port, most of them to groups with parallel links
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int f = 0; f < 8; f++) begin
      flow_src[p][f] = int'(make_address(rand_range(0, 1023), rand_range(0, 31), rand_range(0, 31)));
      flow_dst[p][f] = int'(make_address(f < 5 ? (f % 2 ? 1 : 10) : routing_groups[rand_range(0, 6)],
                                         rand_range(0, 31), rand_range(0, 31)));
      flow_mclass[p][f] = rand_range(0, 1);
    end
  end

  for (int n = 0; n < packets_per_port; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = routing_packet(p, flow_src[p], flow_dst[p], flow_mclass[p]);
      pkt_send(id);
    end
  end
  tb_drain();
endtask

task automatic test_routing();
  int first_id;
  int delivered;
  int dropped[NUM_REASONS];
  int vc_count[NUM_VCS];
  int links_used;
  logic [NUM_PORTS-1:0] group1_ports;
  header_t header;

  // Dragonfly roles: 16 terminal, 31 local, 16 global, one disabled
  cfg_field_widths(5, 5, 10);
  cfg_router_id(RoutingGroup, RoutingRouter);
  if (RoutingReduced) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_role[p] = (p == 0) ? 2'(ROLE_TERMINAL) : (p == 1) ? 2'(ROLE_LOCAL) : 2'(ROLE_GLOBAL);
    end
    cfg_roles_write();
  end else begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p < 16) m_role[p] = 2'(ROLE_TERMINAL);
      else if (p < 47) m_role[p] = 2'(ROLE_LOCAL);
      else if (p < 63) m_role[p] = 2'(ROLE_GLOBAL);
      else m_role[p] = 2'(ROLE_DISABLED);
    end
    cfg_roles_write();
    cfg_port_valid(49, 1'b0);
    cfg_port_valid(20, 1'b0);
  end

  // Both banks hold the first tables, then the inactive one gets the second
  routing_tables(1'b0);
  cfg_swap();
  routing_tables(1'b0);
  reg_expect(REG_STATUS, 32'h1);
  routing_traffic(40);

  routing_tables(1'b1);
  cfg_swap();
  reg_expect(REG_STATUS, 32'h0);
  first_id = next_id;
  routing_traffic(20);

  // What the run covered
  delivered = 0;
  links_used = 0;
  group1_ports = '0;
  for (int r = 0; r < NUM_REASONS; r++) dropped[r] = 0;
  for (int v = 0; v < NUM_VCS; v++) vc_count[v] = 0;
  for (int id = 1; id < next_id; id++) begin
    header = header_t'(pkt_header[id]);
    if (pkt_exp_kind[id] == EXP_DROP) begin
      dropped[pkt_exp_reason[id]]++;
    end else begin
      delivered++;
      vc_count[pkt_out_vc[id]]++;
      if (id < first_id && dst_group(header.dst) == 1 && !header.nonminimal) begin
        group1_ports[pkt_out_port[id]] = 1'b1;
      end
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) links_used += int'(group1_ports[p]);
  $display("routing: %0d delivered, %0d unroutable, %0d route errors, %0d links to group 1",
           delivered, dropped[REASON_UNROUTABLE], dropped[REASON_ROUTE_ERROR], links_used);
  for (int v = 0; v < NUM_VCS; v++) $display("routing: out vc %0d %0d packets", v, vc_count[v]);
  if (links_used < RoutingGroup1Used) begin
    tb_fail($sformatf("flow hash used %0d of %0d links to group 1", links_used,
                      RoutingGroup1Links));
  end
  if (dropped[REASON_UNROUTABLE] == 0 || dropped[REASON_ROUTE_ERROR] == 0) begin
    tb_fail("no route drops exercised");
  end
endtask
