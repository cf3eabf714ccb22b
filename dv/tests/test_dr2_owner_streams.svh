// Two 33-flit packets of one input on different arrival VCs meet on one output VC;
// whichever owns it must stream at one flit per cycle, and the follower may lose one cycle
`include "link_fault_helpers.svh"

localparam int Dr2OutVc = 3;
localparam int Dr2Credits = 4 * MAX_PKT_LEN;

int dr2_first_cycle[int];
int dr2_last_cycle[int];
int dr2_out_port = -1;

// Cycle of the first and last flit of every packet on the output
always @(posedge clk) begin
  int id;
  if (dr2_out_port >= 0 && tx_valid[dr2_out_port] && int'(tx_vc[dr2_out_port]) == Dr2OutVc) begin
    id = flit_id(tx_data[dr2_out_port]);
    if (tx_head[dr2_out_port]) dr2_first_cycle[id] = int'(tb_cycle);
    if (tx_tail[dr2_out_port]) dr2_last_cycle[id] = int'(tb_cycle);
  end
end

task automatic test_dr2_owner_streams();
  logic [HEADER_W-1:0] header;
  int input_port;
  int output_port;
  int warm_port;
  int ids[2];
  int warm;
  int owner;
  int follower;
  int span;
  int gap;
  int waited;

  // Own group: in-group router 1 leaves on a local port at level 3 from any local arrival
  input_port = rand_range(0, NUM_PORTS - 1);
  do output_port = rand_range(0, NUM_PORTS - 1); while (output_port == input_port);
  do
    warm_port = rand_range(0, NUM_PORTS - 1);
  while (warm_port == input_port || warm_port == output_port);
  cfg_field_widths(6, 5, 9);
  cfg_router_id(0, 0);
  for (int p = 0; p < NUM_PORTS; p++) m_role[p] = 2'(ROLE_TERMINAL);
  m_role[input_port]  = 2'(ROLE_LOCAL);
  m_role[output_port] = 2'(ROLE_LOCAL);
  m_role[warm_port]   = 2'(ROLE_LOCAL);
  cfg_roles_write();
  cfg_ingroup_entry(1, 1'b1, output_port);
  cfg_swap();
  cfg_ingroup_entry(1, 1'b1, output_port);
  $display("dr2: input %0d, output %0d vc %0d", input_port, output_port, Dr2OutVc);

  // The output gives back no credit, so everything piles up inside the router
  bfm_set_allotment(output_port, Dr2OutVc, 0);
  header =
      hdr_make(int'(make_address(0, 1, 0)), terminal_address(warm_port), DS_ALLOTMENT_RESET, 0);
  warm = pkt_create(warm_port, 0, header);
  pkt_send(warm);
  tb_drain(20000);

  // Both packets from one input, arrival VCs 0 and 1, one message class
  for (int k = 0; k < 2; k++) begin
    header = hdr_make(int'(make_address(0, 1, rand_range(0, 63))), terminal_address(input_port),
                      MAX_PKT_LEN, 0, rand_range(0, NUM_SCLASSES - 1));
    ids[k] = pkt_create(input_port, k, header);
    if (pkt_exp_vc[ids[k]] != Dr2OutVc || pkt_exp_port[ids[k]] != output_port) begin
      tb_fail($sformatf("model routes %s elsewhere", pkt_text(ids[k])));
    end
    pkt_send(ids[k]);
  end

  // Wait until the partner has sent all it can and the router is still
  waited = 0;
  while (pkt_flits_sent[ids[0]] + pkt_flits_sent[ids[1]] < 2 * MAX_PKT_LEN - 1 || |rx_valid) begin
    tb_wait(1);
    waited++;
    if (waited > 5000) begin
      tb_fail($sformatf("partner sent only %0d and %0d flits", pkt_flits_sent[ids[0]],
                        pkt_flits_sent[ids[1]]));
      return;
    end
  end
  tb_wait(100);

  // Credits at one per cycle from here on
  dr2_out_port = output_port;
  bfm_set_allotment(output_port, Dr2OutVc, Dr2Credits);
  tb_drain(20000);
  dr2_out_port = -1;
  output_wait_owed(output_port, Dr2OutVc);

  owner = (dr2_first_cycle[ids[0]] < dr2_first_cycle[ids[1]]) ? ids[0] : ids[1];
  follower = (owner == ids[0]) ? ids[1] : ids[0];
  span = dr2_last_cycle[owner] - dr2_first_cycle[owner];
  gap = dr2_first_cycle[follower] - dr2_last_cycle[owner] - 1;
  $display("dr2: owner pkt %0d (vc %0d) %0d flits in %0d cycles, follower %0d cycles later", owner,
           pkt_in_vc[owner], MAX_PKT_LEN, span + 1, gap);
  tb_figure("dr2_owner_cycles_per_flit", real'(span + 1) / real'(MAX_PKT_LEN), "<=", 1.0);
  tb_figure("dr2_follower_cycles_per_flit",
            real'(dr2_last_cycle[follower] - dr2_first_cycle[follower] + 1) / real'(MAX_PKT_LEN),
            "<=", real'(MAX_PKT_LEN + 1) / real'(MAX_PKT_LEN));
  if (span != MAX_PKT_LEN - 1) begin
    tb_fail($sformatf("owner took %0d cycles for %0d flits", span + 1, MAX_PKT_LEN));
  end
  // The RAM address register may cost the follower one cycle when it unblocks
  if (dr2_last_cycle[follower] - dr2_first_cycle[follower] > MAX_PKT_LEN) begin
    tb_fail($sformatf("follower took %0d cycles for %0d flits",
                      dr2_last_cycle[follower] - dr2_first_cycle[follower] + 1, MAX_PKT_LEN));
  end
endtask
