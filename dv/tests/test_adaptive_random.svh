// Random traffic with adaptive routing on: parallel global links, gateways behind local
// ports, slow links, ordered and unordered flows, packets already non-minimal, all checked
// against the legal exits of the model

localparam int AdRandomGroups = 25;
localparam int AdRandomPackets = 24;

// Groups above the draw range: two to four global links, or two local links to gateways
task automatic ad_random_tables();
  for (int g = AdDest; g < AdRandomGroups; g++) begin
    if (g % 3 == 0) cfg_group_entry(g, 1'b1, AdFirstLocal + 2 * g % 28, 2);
    else cfg_group_entry(g, 1'b1, AdFirstGlobal + (3 * g) % 13, 2 + g % 3);
  end
endtask

function automatic int ad_random_packet(input int port);
  logic [HEADER_W-1:0] header;
  route_t route;
  int mclass;
  int level;
  int group;
  int kind;
  bit nonminimal;
  int inter_group;
  for (int attempt = 0; attempt < 100; attempt++) begin
    mclass = rand_range(0, 1);
    level = (port < AdTerminals) ? 0 : (rand_range(0, 2) == 0 ? rand_range(1, 3) : 0);
    kind = rand_range(0, 9);
    group = (kind < 2) ? AdGroup : rand_range(AdDest, AdRandomGroups - 1);
    nonminimal = kind == 9;
    inter_group = rand_range(0, AdGroups - 1);
    header = hdr_make(int'(make_address(group, rand_range(0, 31), rand_range(0, 31))),
                      int'(make_address(rand_range(0, 1023), rand_range(0, 31), port % 32)),
                      rand_range(1, 12), mclass, rand_range(0, NUM_SCLASSES - 1),
                      rand_range(0, 3) == 0, nonminimal, inter_group);
    route = model_head(header_t'(header), port, mclass * NUM_LEVELS + clamp_level(level), m_bank);
    if (route.kind == ROUTE_OK || (route.kind == ROUTE_DROP && rand_range(0, 4) == 0)) begin
      return pkt_create(port, mclass * NUM_LEVELS + clamp_level(level), header);
    end
  end
  sb_error($sformatf("no defined route found for port %0d", port));
  return 0;
endfunction

task automatic test_adaptive_random();
  int id;
  int adaptive_count;
  int nonminimal;

  ad_fabric();
  for (int bank = 0; bank < 2; bank++) begin
    ad_random_tables();
    if (bank == 0) cfg_swap();
  end
  cfg_ugal_bias(rand_range(0, 8));
  cfg_congestion(rand_range(0, 3), rand_range(0, 1));
  cfg_adaptive(1'b1);

  // Slow global links and gateways
  for (int p = AdFirstLocal; p <= AdLastGlobal; p++) begin
    case (rand_range(0, 5))
      0: bfm_return_mode[p] = RETURN_QUARTER;
      1: begin
        bfm_return_mode[p] = RETURN_DELAYED;
        bfm_return_delay[p] = rand_range(4, 40);
      end
      default: bfm_return_mode[p] = RETURN_IDEAL;
    endcase
  end

  adaptive_count = 0;
  for (int n = 0; n < AdRandomPackets; n++) begin
    for (int p = 0; p < AdFirstGlobal; p++) begin
      id = ad_random_packet(p);
      adaptive_count += int'(pkt_adaptive[id]);
      pkt_send(id);
    end
  end
  tb_drain(100_000);

  nonminimal = ad_nonminimal_total();
  $display("adaptive_random: %0d packets, %0d could go non-minimal, %0d did", next_id - 1,
           adaptive_count, nonminimal);
  if (nonminimal == 0) tb_fail("no packet went non-minimal");
endtask
