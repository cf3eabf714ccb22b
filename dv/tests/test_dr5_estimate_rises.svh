// A stalled downstream raises the congestion estimate through credits in use alone: the
// burst that takes every credit of one VC has left the router, so the column buffers are
// empty, and probes of the other message class must still see the minimal link as loaded

localparam int Dr5BurstPackets = 4;
localparam int Dr5BurstLength = 8;
localparam int Dr5Probes = 24;
localparam int Dr5ProbeGap = 8;

task automatic test_dr5_estimate_rises();
  int burst_ids[$];
  int probe_ids[$];
  int id;
  int idle_probe;
  int drained;
  int first_seen;
  int minimal_after;

  ad_fabric();
  cfg_ugal_bias(0);
  cfg_adaptive(1'b1);

  // At zero load the minimal link wins
  id = ad_packet(0, AdDest, 1, 1'b0, 0, 1);
  idle_probe = id;
  pkt_send(id);
  tb_drain(2000);
  if (pkt_nonminimal_out[idle_probe] || pkt_out_port[idle_probe] != AdMinLink) begin
    tb_fail($sformatf("idle probe %s left on port %0d", pkt_text(idle_probe),
                      pkt_out_port[idle_probe]));
  end

  // Stall the link and send exactly the VC's allotment on message class 0
  bfm_return_mode[AdMinLink] = RETURN_STOPPED;
  for (int n = 0; n < Dr5BurstPackets; n++) begin
    id = ad_packet(2 * n, AdDest, Dr5BurstLength, 1'b1, 0, 0);
    burst_ids.push_back(id);
    pkt_send(id);
  end
  if (Dr5BurstPackets * Dr5BurstLength != DS_ALLOTMENT_RESET) tb_fail("burst is not one allotment");
  tb_drain(4000);
  foreach (burst_ids[i]) begin
    if (!pkt_out_done[burst_ids[i]]) tb_fail($sformatf("%s stuck", pkt_text(burst_ids[i])));
  end
  drained = int'(cycle);

  // Probes on message class 1, whose VC still has all its credits
  for (int n = 0; n < Dr5Probes; n++) begin
    id = ad_packet(1 + n % (AdTerminals - 1), AdDest, 1, 1'b0, 0, 1);
    probe_ids.push_back(id);
    pkt_send(id);
    tb_wait(Dr5ProbeGap);
  end
  tb_drain(4000);

  first_seen = -1;
  minimal_after = 0;
  foreach (probe_ids[i]) begin
    id = probe_ids[i];
    if (pkt_nonminimal_out[id] && first_seen < 0) first_seen = pkt_head_cycle[id] - drained;
    if (!pkt_nonminimal_out[id] && first_seen >= 0) minimal_after++;
  end
  $display("dr5: first non-minimal probe %0d cycles after the burst drained, %0d minimal after it",
           first_seen, minimal_after);
  tb_figure("dr5_first_nonminimal_probe_cycles", real'(first_seen), ">=", 0.0);
  if (first_seen < 0) tb_fail("no probe saw the stalled link as loaded");
  if (minimal_after != 0) tb_fail("probes went back to the stalled link");

  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
endtask
