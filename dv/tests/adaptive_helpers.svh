// Dragonfly router for the adaptive routing tests: 16 terminal, 31 local and 16 global ports

// The destination group lies above the programmed group count, so that no intermediate
// group draw can hit it and every UGAL decision has a usable candidate
localparam int AdGroup = 5;
localparam int AdRouter = 3;
localparam int AdGroups = 17;
localparam int AdDest = 17;
localparam int AdMinLink = 47;
localparam int AdTerminals = 16;
localparam int AdFirstLocal = 16;
localparam int AdFirstGlobal = 47;
localparam int AdLastGlobal = 62;

// Global link of a group: the destination group has the first, the others share the rest
function automatic int ad_group_link(input int group);
  if (group == AdDest) return AdMinLink;
  return AdMinLink + 1 + group % (AdLastGlobal - AdMinLink);
endfunction

// Every entry below the group count is written, this group's as invalid, because the draw of
// intermediate groups reads them all
task automatic ad_tables();
  for (int g = 0; g <= AdDest; g++) cfg_group_entry(g, g != AdGroup, ad_group_link(g), 1);
  for (int r = 0; r < 32; r++) cfg_ingroup_entry(r, r != AdRouter, AdFirstLocal + r % 31);
endtask

task automatic ad_fabric();
  cfg_field_widths(5, 5, 10);
  cfg_router_id(AdGroup, AdRouter);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p < AdFirstLocal) m_role[p] = 2'(ROLE_TERMINAL);
    else if (p < AdFirstGlobal) m_role[p] = 2'(ROLE_LOCAL);
    else if (p <= AdLastGlobal) m_role[p] = 2'(ROLE_GLOBAL);
    else m_role[p] = 2'(ROLE_DISABLED);
  end
  cfg_roles_write();
  ad_tables();
  cfg_swap();
  ad_tables();
  cfg_group_count(AdGroups);
endtask

// Unordered or ordered packet from a terminal or local port toward a remote group
function automatic int ad_packet(input int port, input int group, input int length,
                                 input bit ordered = 1'b0, input int level = 0,
                                 input int mclass = -1);
  int source;
  if (mclass < 0) mclass = rand_range(0, 1);
  source = int'(make_address(AdGroup, AdRouter, port % 32));
  return pkt_create(port, mclass * NUM_LEVELS + clamp_level(level),
                    hdr_make(int'(make_address(group, rand_range(0, 31), rand_range(0, 31))),
                             source, length, mclass, rand_range(0, NUM_SCLASSES - 1), ordered));
endfunction

function automatic int ad_flits_in(input int first, input int last);
  int total;
  total = 0;
  for (int p = first; p <= last; p++) total += flits_in[p];
  return total;
endfunction

function automatic int ad_nonminimal_total();
  int total;
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) total += nonminimal_out[p];
  return total;
endfunction

// Congestion and UGAL registers
task automatic cfg_congestion(input int shift, input int scale);
  reg_write(REG_CONG_CTRL, {20'b0, 4'(scale), 4'b0, 4'(shift)});
endtask

task automatic cfg_ugal_bias(input int bias);
  reg_write(REG_UGAL_BIAS, 32'(bias));
endtask

task automatic cfg_group_count(input int groups);
  reg_write(REG_GROUP_COUNT, 32'(groups));
endtask

// Adaptive runs of the other tests: the entries below a small group count are written invalid
// in both banks before CTRL[0] is set, and the tests then fill in what they use
localparam int AdStartGroups = 16;

task automatic cfg_adaptive_start();
  for (int bank = 0; bank < 2; bank++) begin
    for (int g = 0; g < AdStartGroups; g++) cfg_group_entry(g, 1'b0, 0, 0);
    cfg_swap();
  end
  cfg_group_count(AdStartGroups);
  cfg_adaptive(1'b1);
endtask
