// The partner of one port drops partner_ready in the middle of packets in both directions
`include "link_fault_helpers.svh"

localparam int PartnerLongDown = 40;
localparam int PartnerOpenFlits = 10;
localparam int PartnerProbeCredits = 4;

// Nothing may leave the port while its partner is not ready; the first low cycle is exempt
// because the router sees partner_ready one edge late
int partner_port = -1;
bit partner_low_q = 1'b0;
bit partner_trace = 1'b0;
always @(posedge clk) begin
  if (partner_port >= 0) begin
    if (partner_trace && (tx_valid[partner_port] || tx_credit[partner_port] != '0 ||
                          partner_ready[partner_port] != !partner_low_q)) begin
      $display("partner %0d: ready %b %b tx %b vc %0d head %b tail %b credit 0x%h",
               tb_cycle, ready[partner_port], partner_ready[partner_port], tx_valid[partner_port],
               tx_vc[partner_port], tx_head[partner_port], tx_tail[partner_port],
               tx_credit[partner_port]);
    end
    if (!partner_ready[partner_port] && partner_low_q && tx_valid[partner_port]) begin
      sb_error($sformatf("port %0d sent a flit while its partner was not ready", partner_port));
    end
    partner_low_q = !partner_ready[partner_port];
  end
end

task automatic partner_wait_quiet(input int cycles);
  int calm;
  calm = 0;
  while (calm < cycles) begin
    @(negedge clk);
    if (|rx_valid || |tx_valid) calm = 0;
    else calm++;
  end
endtask

// One drop of partner_ready with packets open at the port's input and output
task automatic partner_drop(input int round, input int down_cycles, input int port,
                            input int senders[2], input int targets[2], input int late_sender);
  logic [HEADER_W-1:0] header;
  int outward[2];
  int inward[2];
  int late_id;
  int probe_id;
  int discarded;
  int waited;
  int sent_before;

  // Two packets open on the port's input, on the two VCs a terminal port takes
  for (int k = 0; k < 2; k++) begin
    header = hdr_make(terminal_address(targets[k]), terminal_address(port), MAX_PKT_LEN, k);
    outward[k] = pkt_create(port, k * NUM_LEVELS, header);
    sb_expect_any(outward[k]);
    pkt_send(outward[k]);
  end
  partner_release(port, 2 * PartnerOpenFlits);

  // Two packets open on the port's output
  for (int k = 0; k < 2; k++) begin
    partner_hold(senders[k]);
    header = hdr_make(terminal_address(port), terminal_address(senders[k]), MAX_PKT_LEN, k);
    inward[k] = pkt_create(senders[k], k * NUM_LEVELS, header);
    pkt_send(inward[k]);
    partner_release(senders[k], PartnerOpenFlits);
  end
  partner_wait_quiet(32);
  for (int k = 0; k < 2; k++) begin
    if (pkt_flits_out[inward[k]] == 0)
      tb_fail($sformatf("%s never opened on its output", pkt_text(inward[k])));
  end

  // Drop; the output discards the rest of its open packets as they arrive, whether the
  // link is back by then or not
  @(negedge clk);
  bfm_partner_ready[port] = 1'b0;
  bfm_inject_rate[late_sender] = 0;
  bfm_allotment[port][0] = PartnerProbeCredits;
  discarded = 0;
  for (int k = 0; k < 2; k++) discarded += MAX_PKT_LEN - pkt_flits_out[inward[k]];
  exp_out_discard[port] += discarded;
  header  = hdr_make(terminal_address(port), terminal_address(late_sender), 6, 0);
  late_id = pkt_create(late_sender, 0, header);
  pkt_send(late_id);

  // On a long drop the rest arrives while the link is down, and a new packet waits for it
  if (down_cycles > 1) begin
    for (int k = 0; k < 2; k++) partner_release(senders[k], MAX_PKT_LEN - PartnerOpenFlits);
    partner_release(late_sender, 6);
    tb_wait(down_cycles);
  end

  // Link state starts from zero: the output may send exactly what the partner grants anew
  @(negedge clk);
  bfm_partner_ready[port] = 1'b1;

  // The partner sees its own partner_ready a cycle late, so wait for its fresh grants
  tb_wait(3);
  waited = 0;
  while (!bfm_link_up[port] || bfm_owed[port][0] != 0 ||
         bfm_router_holds[port][0] != PartnerProbeCredits) begin
    @(negedge clk);
    if (++waited > 1000) begin
      tb_fail("partner never granted its probe credits");
      return;
    end
  end
  @(negedge clk);
  bfm_return_mode[port] = RETURN_STOPPED;
  sent_before = flits_out_vc[port][0];
  header = hdr_make(terminal_address(port), terminal_address(senders[0]), 12, 0);
  probe_id = pkt_create(senders[0], 0, header);
  pkt_send(probe_id);
  @(negedge clk);
  foreach (senders[k]) bfm_inject_rate[senders[k]] = 100;
  bfm_inject_rate[late_sender] = 100;
  tb_wait(200);
  if (flits_out_vc[port][0] - sent_before != PartnerProbeCredits) begin
    sb_error($sformatf("round %0d: output %0d sent %0d flits on %0d fresh credits",
                       round, port, flits_out_vc[port][0] - sent_before, PartnerProbeCredits));
  end
  @(negedge clk);
  bfm_return_mode[port] = RETURN_IDEAL;
  for (int p = 0; p < NUM_PORTS; p++) bfm_inject_rate[p] = 100;
  tb_drain(20000);
  if (!pkt_out_done[late_id])
    tb_fail($sformatf("round %0d: %s waiting at the output was lost", round, pkt_text(late_id)));

  // Traffic in both directions resumes
  for (int k = 0; k < 2; k++) begin
    int id;
    header = hdr_make(terminal_address(targets[k]), terminal_address(port), 9, k);
    id = pkt_create(port, k * NUM_LEVELS, header);
    sb_expect_any(id);
    pkt_send(id);
    header = hdr_make(terminal_address(port), terminal_address(senders[k]), 9, k);
    id = pkt_create(senders[k], k * NUM_LEVELS, header);
    pkt_send(id);
  end
  tb_drain(20000);
  partner_hold(port);
  $display("partner_ready round %0d: down %0d cycles, %0d flits discarded at the output", round,
           down_cycles, discarded);
endtask

task automatic test_partner_ready();
  int port;
  int senders[2];
  int targets[2];
  int late_sender;
  int hw[NUM_REASONS + 2];
  int model[NUM_REASONS + 2];
  int taken[$];

  cfg_terminal_fabric();
  port = rand_range(0, NUM_PORTS - 1);
  taken.push_back(port);
  for (int k = 0; k < 2; k++) begin
    senders[k] = draw_free_port(taken);
    taken.push_back(senders[k]);
  end
  for (int k = 0; k < 2; k++) begin
    targets[k] = draw_free_port(taken);
    taken.push_back(targets[k]);
  end
  late_sender = draw_free_port(taken);
  $display("partner_ready: port %0d, senders %0d %0d, targets %0d %0d", port, senders[0],
           senders[1], targets[0], targets[1]);

  partner_hold(port);
  watch_start(port);
  partner_trace = $test$plusargs("PARTNER_TRACE");
  partner_port  = port;
  partner_drop(0, PartnerLongDown, port, senders, targets, late_sender);
  partner_drop(1, 1, port, senders, targets, late_sender);
  partner_port = -1;

  // Two open packets per round, each ended with reason link down
  read_in_counters(port, hw);
  watch_counts(model);
  if (model[REASON_LINK_DOWN] != 4) begin
    tb_fail($sformatf("stimulus opened %0d packets at the link drops, expected 4",
                      model[REASON_LINK_DOWN]));
  end
  for (int s = 0; s < NUM_REASONS + 2; s++) begin
    if (hw[s] != model[s]) begin
      sb_error($sformatf("IN_COUNTER port %0d %s: %0d, model %0d", port, counter_name(s), hw[s],
                         model[s]));
    end
  end
  void'(watch_check_delivered("partner_ready"));
  for (int s = 0; s < NUM_REASONS; s++) exp_in_count[port][s] = watch_count(s);
  exp_in_count[port][CNT_IN_PACKETS] = watch_packets_received();
  watch_port = -1;
  for (int p = 0; p < NUM_PORTS; p++) bfm_inject_rate[p] = 100;
endtask
