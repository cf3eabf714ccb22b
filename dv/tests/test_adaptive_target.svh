// All 16 terminals send to one remote group whose minimal global link returns credits at a
// quarter rate; accepted throughput with adaptive routing off, then on

localparam int AdTargetWarmUp = 1000;
localparam int AdTargetWindow = 3000;
localparam int AdTargetLength = 8;
localparam real AdTargetRatio = 4.0;

bit ad_target_stop;

task automatic ad_target_refill();
  int id;
  while (!ad_target_stop) begin
    for (int p = 0; p < AdTerminals; p++) begin
      while (queued[p] < 4) begin
        id = ad_packet(p, AdDest, AdTargetLength);
        sb_queue_packet(id);
      end
    end
    tb_wait(4);
  end
endtask

// Accepted flits per cycle over all 16 terminals in one window of saturated load
task automatic ad_target_phase(input bit adaptive, output real accepted);
  int start;
  cfg_adaptive(adaptive);
  bfm_return_mode[AdMinLink] = RETURN_QUARTER;
  ad_target_stop = 1'b0;
  fork
    ad_target_refill();
  join_none
  tb_wait(AdTargetWarmUp);
  start = ad_flits_in(0, AdTerminals - 1);
  tb_wait(AdTargetWindow);
  accepted = real'(ad_flits_in(0, AdTerminals - 1) - start) / real'(AdTargetWindow);
  ad_target_stop = 1'b1;

  // Drain at full rate; the mode changes only once nothing is in flight
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(60_000);
endtask

task automatic test_adaptive_target();
  real accepted_off;
  real accepted_on;
  real ratio;
  int nonminimal;

  ad_fabric();
  cfg_ugal_bias(0);

  ad_target_phase(1'b0, accepted_off);
  nonminimal = ad_nonminimal_total();
  if (nonminimal != 0) tb_fail($sformatf("%0d packets non-minimal with adaptive off", nonminimal));
  ad_target_phase(1'b1, accepted_on);

  ratio = (accepted_off > 0.0) ? accepted_on / accepted_off : 0.0;
  $display("adaptive_target: off %0.3f, on %0.3f flits per cycle over %0d terminals, ratio %0.2f",
           accepted_off, accepted_on, AdTerminals, ratio);
  $display("adaptive_target: %0d packets non-minimal", ad_nonminimal_total());
  tb_figure("adaptive_target_off_flits_per_cycle", accepted_off, ">", 0.0);
  tb_figure("adaptive_target_on_flits_per_cycle", accepted_on, ">", 0.0);
  tb_figure("adaptive_target_ratio", ratio, ">=", AdTargetRatio);
  if (accepted_off <= 0.0) tb_fail("no traffic accepted with adaptive routing off");
  if (ratio < AdTargetRatio) begin
    tb_fail($sformatf("adaptive throughput ratio %0.2f below %0.1f", ratio, AdTargetRatio));
  end
endtask
