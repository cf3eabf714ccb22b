// The adaptive target run with only 4 groups programmed, so that an intermediate group drawn
// over the group count is often the destination

localparam int Ad4Group = 1;
localparam int Ad4Dest = 3;
localparam int Ad4Groups = 4;

bit ad4_stop;

// Own group invalid, the destination on the slow link, the two others each on a global link
task automatic ad4_tables();
  for (int g = 0; g < Ad4Groups; g++) begin
    cfg_group_entry(g, g != Ad4Group, (g == Ad4Dest) ? AdMinLink : ad_group_link(g), 1);
  end
  for (int r = 0; r < 32; r++) cfg_ingroup_entry(r, r != AdRouter, AdFirstLocal + r % 31);
endtask

task automatic ad4_fabric();
  cfg_field_widths(5, 5, 10);
  cfg_router_id(Ad4Group, AdRouter);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p < AdFirstLocal) m_role[p] = 2'(ROLE_TERMINAL);
    else if (p < AdFirstGlobal) m_role[p] = 2'(ROLE_LOCAL);
    else if (p <= AdLastGlobal) m_role[p] = 2'(ROLE_GLOBAL);
    else m_role[p] = 2'(ROLE_DISABLED);
  end
  cfg_roles_write();
  ad4_tables();
  cfg_swap();
  ad4_tables();
  cfg_group_count(Ad4Groups);
endtask

function automatic int ad4_packet(input int port);
  int mclass;
  int source;
  mclass = rand_range(0, 1);
  source = int'(make_address(Ad4Group, AdRouter, port % 32));
  return pkt_create(port, mclass * NUM_LEVELS,
                    hdr_make(int'(make_address(Ad4Dest, rand_range(0, 31), rand_range(0, 31))),
                             source, AdTargetLength, mclass, rand_range(0, NUM_SCLASSES - 1)));
endfunction

task automatic ad4_refill();
  while (!ad4_stop) begin
    for (int p = 0; p < AdTerminals; p++) begin
      while (queued[p] < 4) sb_queue_packet(ad4_packet(p));
    end
    tb_wait(4);
  end
endtask

// Accepted flits per cycle over all 16 terminals in one window of saturated load
task automatic ad4_phase(input bit adaptive, output real accepted);
  int start;
  cfg_adaptive(adaptive);
  bfm_return_mode[AdMinLink] = RETURN_QUARTER;
  ad4_stop = 1'b0;
  fork
    ad4_refill();
  join_none
  tb_wait(AdTargetWarmUp);
  start = ad_flits_in(0, AdTerminals - 1);
  tb_wait(AdTargetWindow);
  accepted = real'(ad_flits_in(0, AdTerminals - 1) - start) / real'(AdTargetWindow);
  ad4_stop = 1'b1;
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(60_000);
endtask

task automatic test_adaptive_target_4groups();
  real accepted_off;
  real accepted_on;
  real ratio;
  int nonminimal;

  ad4_fabric();
  cfg_ugal_bias(0);

  ad4_phase(1'b0, accepted_off);
  nonminimal = ad_nonminimal_total();
  if (nonminimal != 0) tb_fail($sformatf("%0d packets non-minimal with adaptive off", nonminimal));
  ad4_phase(1'b1, accepted_on);

  ratio = (accepted_off > 0.0) ? accepted_on / accepted_off : 0.0;
  $display("%s", $sformatf({"adaptive_target_4groups: off %0.3f, on %0.3f flits per cycle over ",
                            "%0d terminals, ratio %0.2f, %0d packets non-minimal"},
                           accepted_off, accepted_on, AdTerminals, ratio, ad_nonminimal_total()));
  tb_figure("adaptive_target_4groups_off_flits_per_cycle", accepted_off, ">", 0.0);
  tb_figure("adaptive_target_4groups_on_flits_per_cycle", accepted_on, ">", 0.0);
  tb_figure("adaptive_target_4groups_ratio", ratio, ">=", AdTargetRatio);
  if (accepted_off <= 0.0) tb_fail("no traffic accepted with adaptive routing off");
  if (ratio < AdTargetRatio) begin
    tb_fail($sformatf("adaptive throughput ratio %0.2f below %0.1f with %0d groups", ratio,
                      AdTargetRatio, Ad4Groups));
  end
endtask
