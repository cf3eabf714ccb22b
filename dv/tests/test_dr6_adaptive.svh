// DR-6 with adaptive routing on: ordered flows keep their hashed link among four parallel
// links while unordered traffic to the same group spreads and one link runs at a quarter rate

localparam int Dr6AdGroup = 20;
localparam int Dr6AdBase = AdFirstGlobal;
localparam int Dr6AdCount = 4;
localparam int Dr6AdFlows = 32;
localparam int Dr6AdRounds = 10;

task automatic test_dr6_adaptive();
  int flow_input[Dr6AdFlows];
  int flow_vc[Dr6AdFlows];
  logic [HEADER_W-1:0] flow_header[Dr6AdFlows];
  int flow_pick[Dr6AdFlows];
  int flow_ids[Dr6AdFlows][$];
  int unordered_ids[$];
  int per_link[Dr6AdCount];
  int unordered_link[Dr6AdCount];
  int id;
  int mclass;
  int slow_link;
  int moved;
  route_t route;
  logic [HEADER_W-1:0] header;

  ad_fabric();
  for (int bank = 0; bank < 2; bank++) begin
    cfg_group_entry(Dr6AdGroup, 1'b1, Dr6AdBase, Dr6AdCount);
    if (bank == 0) cfg_swap();
  end
  cfg_ugal_bias(0);
  cfg_adaptive(1'b1);

  // Ordered flows from the terminals and their hashed links
  for (int k = 0; k < Dr6AdCount; k++) per_link[k] = 0;
  for (int f = 0; f < Dr6AdFlows; f++) begin
    mclass = rand_range(0, 1);
    flow_input[f] = rand_range(0, AdTerminals - 1);
    flow_vc[f] = mclass * NUM_LEVELS;
    flow_header[f] = hdr_make(int'(make_address(Dr6AdGroup, rand_range(0, 31), rand_range(0, 31))),
                              int'(make_address(rand_range(0, 1023), rand_range(0, 31),
                                                flow_input[f])),
                              4, mclass, rand_range(0, NUM_SCLASSES - 1), 1'b1);
    route = model_route(header_t'(flow_header[f]), flow_input[f], flow_vc[f], m_bank);
    if (route.kind != ROUTE_OK) tb_fail($sformatf("flow %0d has no route", f));
    flow_pick[f] = route.port;
    per_link[route.port - Dr6AdBase]++;
  end

  // The link with the most ordered flows is the slow one
  slow_link = Dr6AdBase;
  for (int k = 1; k < Dr6AdCount; k++) begin
    if (per_link[k] > per_link[slow_link - Dr6AdBase]) slow_link = Dr6AdBase + k;
  end
  bfm_return_mode[slow_link] = RETURN_QUARTER;

  for (int round = 0; round < Dr6AdRounds; round++) begin
    for (int f = 0; f < Dr6AdFlows; f++) begin
      header = flow_header[f];
      header[LEN_W+39:40] = LEN_W'(rand_range(2, 8));
      id = pkt_create(flow_input[f], flow_vc[f], header);
      flow_ids[f].push_back(id);
      pkt_send(id);
    end
    for (int k = 0; k < 24; k++) begin
      id = ad_packet((k % 2 == 0) ? rand_range(0, AdTerminals - 1) :
                         AdFirstLocal + rand_range(0, 30), Dr6AdGroup, rand_range(4, 12));
      unordered_ids.push_back(id);
      pkt_send(id);
    end
    tb_wait(30);
  end
  tb_drain(100_000);

  moved = 0;
  for (int f = 0; f < Dr6AdFlows; f++) begin
    foreach (flow_ids[f][k]) begin
      id = flow_ids[f][k];
      if (pkt_out_port[id] != flow_pick[f] || pkt_nonminimal_out[id]) begin
        moved++;
        if (moved <= 5) begin
          $display("dr6_adaptive: flow %0d hashed to %0d, %s left on %0d", f, flow_pick[f],
                   pkt_text(id), pkt_out_port[id]);
        end
      end
    end
  end
  for (int k = 0; k < Dr6AdCount; k++) unordered_link[k] = 0;
  foreach (unordered_ids[i]) begin
    id = unordered_ids[i];
    if (!pkt_nonminimal_out[id] && pkt_out_port[id] >= Dr6AdBase &&
        pkt_out_port[id] < Dr6AdBase + Dr6AdCount) begin
      unordered_link[pkt_out_port[id] - Dr6AdBase]++;
    end
  end
  $display("dr6_adaptive: ordered flows per link %0d %0d %0d %0d, slow link %0d", per_link[0],
           per_link[1], per_link[2], per_link[3], slow_link);
  $display("dr6_adaptive: unordered minimal packets per link %0d %0d %0d %0d, %0d non-minimal",
           unordered_link[0], unordered_link[1], unordered_link[2], unordered_link[3],
           ad_nonminimal_total());
  tb_figure("dr6_adaptive_ordered_moved", real'(moved), "==", 0.0);
  if (moved != 0) tb_fail($sformatf("%0d ordered packets left their hashed link", moved));
endtask
