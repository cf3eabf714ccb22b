// Ordered flows over the parallel links of a group entry: a link leaves and rejoins
// PORT_VALID under traffic, and no flow hashed to a link that stays live may move

// Terminal inputs 2 to 31 and global links 32 to 63, 0 and 1, so that entry B wraps. The
// reduced build has one terminal input (port 0) and global links 1 to 3, entry A over all
// three and entry B over 2 and 3, and only link 2 leaves the mask.
localparam bit Dr6Reduced = NUM_PORTS < 64;
localparam int Dr6Flows = 48;
localparam int Dr6GroupA = 7;
localparam int Dr6BaseA = Dr6Reduced ? 1 : 40;
localparam int Dr6CountA = Dr6Reduced ? 3 : 4;
localparam int Dr6GroupB = 9;
localparam int Dr6BaseB = Dr6Reduced ? 2 : 61;
localparam int Dr6CountB = Dr6Reduced ? 2 : 5;
localparam int Dr6FirstTerminal = Dr6Reduced ? 0 : 2;
localparam int Dr6LastTerminal = Dr6Reduced ? 0 : 31;
localparam int Dr6Window = 64;

int dr6_flow_input[Dr6Flows];
int dr6_flow_vc[Dr6Flows];
logic [HEADER_W-1:0] dr6_flow_header[Dr6Flows];
int dr6_flow_port[Dr6Flows];
int dr6_flow_ids[Dr6Flows][$];
bit dr6_flow_moves[Dr6Flows];
bit dr6_window = 1'b0;
bit dr6_traffic_on = 1'b0;

function automatic int dr6_pick(input int flow);
  route_t route;
  route = model_route(header_t'(dr6_flow_header[flow]), dr6_flow_input[flow], dr6_flow_vc[flow],
                      m_bank);
  return (route.kind == ROUTE_OK) ? route.port : -1;
endfunction

// One packet of a flow; near a mask change a moving flow may take either link
task automatic dr6_send(input int flow, input int old_port, input int new_port);
  int id;
  logic [HEADER_W-1:0] header;
  header = dr6_flow_header[flow];
  header[LEN_W+39:40] = LEN_W'(rand_range(2, 8));
  id = pkt_create(dr6_flow_input[flow], dr6_flow_vc[flow], header);
  if (dr6_window && old_port != new_port) begin
    sb_expect_alternative(id, (pkt_exp_port[id] == old_port) ? new_port : old_port, pkt_exp_vc[id]);
  end
  dr6_flow_ids[flow].push_back(id);
  pkt_send(id);
endtask

// Mask change under traffic; every packet of a moving flow not yet looked up may go either way
task automatic dr6_change(input int links[$], input bit valid, input int old_pick[Dr6Flows],
                          input int new_pick[Dr6Flows]);
  int id;
  dr6_window = 1'b1;
  for (int f = 0; f < Dr6Flows; f++) begin
    if (old_pick[f] == new_pick[f]) continue;
    foreach (dr6_flow_ids[f][k]) begin
      id = dr6_flow_ids[f][k];
      if (pkt_done[id] || pkt_out_port[id] >= 0) continue;
      sb_expect_alternative(id, (pkt_exp_port[id] == old_pick[f]) ? new_pick[f] : old_pick[f],
                            pkt_exp_vc[id]);
    end
  end
  foreach (links[i]) cfg_port_valid(links[i], valid);
  tb_wait(Dr6Window);
  dr6_window = 1'b0;
endtask

task automatic test_dr6_flows_stay();
  int live_pick[Dr6Flows];
  int masked_pick[Dr6Flows];
  int dead[$];
  int group;
  int input_port;
  int stayed;
  int moved;
  int port;
  bit on_dead;

  cfg_field_widths(6, 5, 9);
  cfg_router_id(0, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    m_role[p] = (p >= Dr6FirstTerminal && p <= Dr6LastTerminal) ? 2'(ROLE_TERMINAL)
                                                                 : 2'(ROLE_GLOBAL);
  end
  cfg_roles_write();
  for (int bank = 0; bank < 2; bank++) begin
    cfg_group_entry(Dr6GroupA, 1'b1, Dr6BaseA, Dr6CountA);
    cfg_group_entry(Dr6GroupB, 1'b1, Dr6BaseB, Dr6CountB);
    if (bank == 0) cfg_swap();
  end
  if (Dr6Reduced) begin
    dead.push_back(Dr6BaseA + 1);
  end else begin
    dead.push_back(Dr6BaseA + 2);
    dead.push_back((Dr6BaseB + 2) % NUM_PORTS);
  end

  // Flows: source terminal, destination in one of the two groups, ordered
  for (int f = 0; f < Dr6Flows; f++) begin
    int mclass;
    input_port = rand_range(Dr6FirstTerminal, Dr6LastTerminal);
    mclass = rand_range(0, 1);
    group = (f % 2 == 0) ? Dr6GroupA : Dr6GroupB;
    dr6_flow_input[f] = input_port;
    dr6_flow_vc[f] = mclass * NUM_LEVELS;
    dr6_flow_header[f] = hdr_make(int'(make_address(group, rand_range(0, 31), rand_range(0, 63))),
                                  int'(make_address(0, 0, input_port)), 4, mclass,
                                  rand_range(0, NUM_SCLASSES - 1), 1'b1);
    live_pick[f] = dr6_pick(f);
    if (live_pick[f] < 0) tb_fail($sformatf("flow %0d has no route", f));
  end

  // Phase 1: all links live
  for (int round = 0; round < 3; round++) begin
    for (int f = 0; f < Dr6Flows; f++) dr6_send(f, live_pick[f], live_pick[f]);
  end
  tb_drain(20000);

  // Phase 2: two links leave the mask while packets keep coming
  for (int f = 0; f < Dr6Flows; f++) begin
    on_dead = 1'b0;
    foreach (dead[i]) if (live_pick[f] == dead[i]) on_dead = 1'b1;
    dr6_flow_moves[f] = on_dead;
  end
  for (int f = 0; f < Dr6Flows; f++) dr6_send(f, live_pick[f], live_pick[f]);
  begin
    logic [NUM_PORTS-1:0] saved;
    saved = m_port_valid;
    foreach (dead[i]) m_port_valid[dead[i]] = 1'b0;
    for (int f = 0; f < Dr6Flows; f++) masked_pick[f] = dr6_pick(f);
    m_port_valid = saved;
  end
  dr6_change(dead, 1'b0, live_pick, masked_pick);
  for (int round = 0; round < 3; round++) begin
    for (int f = 0; f < Dr6Flows; f++) dr6_send(f, masked_pick[f], masked_pick[f]);
  end
  tb_drain(20000);

  // Phase 3: the links come back, again under traffic
  for (int f = 0; f < Dr6Flows; f++) dr6_send(f, masked_pick[f], masked_pick[f]);
  dr6_change(dead, 1'b1, masked_pick, live_pick);
  for (int round = 0; round < 2; round++) begin
    for (int f = 0; f < Dr6Flows; f++) dr6_send(f, live_pick[f], live_pick[f]);
  end
  tb_drain(20000);

  // Flows on links that stayed live used one port from start to end
  stayed = 0;
  moved  = 0;
  for (int f = 0; f < Dr6Flows; f++) begin
    if (dr6_flow_moves[f]) begin
      moved++;
      if (masked_pick[f] == live_pick[f] || masked_pick[f] < 0) begin
        tb_fail($sformatf("flow %0d on dead link %0d has no new link", f, live_pick[f]));
      end
      continue;
    end
    stayed++;
    if (masked_pick[f] != live_pick[f]) begin
      tb_fail($sformatf("model moves flow %0d from live link %0d to %0d", f, live_pick[f],
                        masked_pick[f]));
    end
    foreach (dr6_flow_ids[f][k]) begin
      port = pkt_out_port[dr6_flow_ids[f][k]];
      if (port != live_pick[f]) begin
        tb_fail($sformatf("flow %0d on live link %0d: %s left on port %0d", f, live_pick[f],
                          pkt_text(dr6_flow_ids[f][k]), port));
      end
    end
  end
  $display("dr6: %0d flows stayed on live links, %0d moved off dead links", stayed, moved);
  if (moved == 0 || stayed == 0) tb_fail("the flow draw left one class of flows empty");
endtask
