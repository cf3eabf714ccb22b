// Staleness of the congestion estimate at an input. One-flit probes toward the remote group
// arrive one per cycle while its minimal link is stalled. The first probe takes a credit of
// the link, which raises that output's load, and the first probe to leave non-minimally is
// the first decision that saw the change.

localparam int AdStaleProbes = 48;

task automatic test_adaptive_staleness();
  int probe_ids[$];
  int id;
  int first_minimal;
  int first_nonminimal;
  int change_cycle;
  int seen_cycle;
  int pin_delay;
  int staleness;
  int latency;

  ad_fabric();
  cfg_ugal_bias(0);
  cfg_congestion(0, AdStaleScale);
  cfg_adaptive(1'b1);
  bfm_return_mode[AdMinLink] = RETURN_STOPPED;
  tb_wait(100);

  // One probe per cycle, each terminal in turn
  for (int n = 0; n < AdStaleProbes; n++) begin
    id = ad_packet(n % AdTerminals, AdDest, 1, 1'b0, 0, 0);
    probe_ids.push_back(id);
    sb_queue_packet(id);
    tb_wait(1);
  end
  tb_wait(200);

  first_minimal = 0;
  first_nonminimal = 0;
  foreach (probe_ids[i]) begin
    id = probe_ids[i];
    if (pkt_out_port[id] == AdMinLink && !pkt_nonminimal_out[id] && first_minimal == 0) begin
      first_minimal = id;
    end
    if (pkt_nonminimal_out[id] && first_nonminimal == 0) first_nonminimal = id;
  end
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(10_000);
  if (first_minimal == 0 || first_nonminimal == 0) begin
    tb_fail($sformatf("no change seen: first minimal probe %0d, first non-minimal probe %0d",
                      first_minimal, first_nonminimal));
    return;
  end

  // The credit counter changes in the stage before the link output register, and the
  // compare reads the estimate AdStaleCompareStage cycles after the head is on the pins
  latency = pkt_out_head_cycle[first_minimal] - pkt_head_cycle[first_minimal];
  change_cycle = pkt_out_head_cycle[first_minimal] - 1;
  seen_cycle = pkt_head_cycle[first_nonminimal] + AdStaleCompareStage;
  pin_delay = pkt_head_cycle[first_nonminimal] - pkt_out_head_cycle[first_minimal];
  staleness = seen_cycle - change_cycle;
  $display({"staleness: first probe left on cycle %0d after %0d cycles, first probe to see ",
            "it arrived on cycle %0d, %0d cycles pin to pin, %0d from counter to compare"},
           pkt_out_head_cycle[first_minimal], latency, pkt_head_cycle[first_nonminimal],
           pin_delay, staleness);
  tb_figure("adaptive_staleness_cycles", real'(staleness), "<=", real'(AdStaleBound));
  if (staleness > AdStaleBound) begin
    tb_fail($sformatf("estimate reached the decision %0d cycles after the load changed, bound %0d",
                      staleness, AdStaleBound));
  end
endtask
