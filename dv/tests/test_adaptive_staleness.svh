// Staleness of the congestion estimate, read through decisions. An ordered packet holds 8
// credits of the stalled minimal link, so probes to its group go non-minimal. The link then
// returns the credits one per cycle, and the first probe to stay minimal is the first
// decision that saw the load fall below the threshold. With filter shift 0 and scale 2 the
// estimate is load / 4, so the decision flips when the fifth credit takes the load from 4
// to 3, and one-flit probes on other links (load 3 at most) never move it.

localparam int AdStaleHeld = 8;
localparam int AdStaleFlipCredit = 5;
localparam int AdStaleScale = 2;
localparam int AdStaleProbes = 40;
localparam int AdStaleRelease = 16;
localparam int AdStaleCompareDelay = 3;
localparam int AdStaleCreditDelay = 2;
localparam int AdStaleBound = 8;

bit stale_watch = 1'b0;
int stale_credit_cycles[$];

always @(posedge clk) begin
  if (stale_watch && tx_credit[AdMinLink] != '0) stale_credit_cycles.push_back(int'(cycle));
end

task automatic test_adaptive_staleness();
  int probe_ids[$];
  int loader;
  int id;
  int step_cycle;
  int first_minimal;
  int compare_cycle;
  int staleness;
  int early_minimal;

  ad_fabric();
  cfg_ugal_bias(0);
  cfg_congestion(0, AdStaleScale);
  cfg_adaptive(1'b1);
  bfm_return_mode[AdMinLink] = RETURN_STOPPED;
  tb_wait(50);

  // Hold the credits, on message class 0
  loader = ad_packet(0, AdDest, AdStaleHeld, 1'b1, 0, 0);
  pkt_send(loader);
  tb_wait(100);
  if (!pkt_out_done[loader]) tb_fail($sformatf("%s did not leave", pkt_text(loader)));

  // One probe per cycle on message class 1, each terminal in turn; the link starts to
  // return credits part way through
  stale_watch = 1'b1;
  for (int n = 0; n < AdStaleProbes; n++) begin
    id = ad_packet(1 + n % (AdTerminals - 1), AdDest, 1, 1'b0, 0, 1);
    probe_ids.push_back(id);
    sb_queue_packet(id);
    if (n == AdStaleRelease) bfm_return_mode[AdMinLink] = RETURN_IDEAL;
    tb_wait(1);
  end
  tb_drain(10_000);
  stale_watch = 1'b0;

  if (stale_credit_cycles.size() < AdStaleFlipCredit) begin
    tb_fail($sformatf("%0d credit pulses seen, %0d expected", stale_credit_cycles.size(),
                      AdStaleHeld));
    return;
  end
  step_cycle = stale_credit_cycles[AdStaleFlipCredit-1] + AdStaleCreditDelay;

  // First probe compared after the step that stayed minimal, and any that did so before it
  first_minimal = 0;
  early_minimal = 0;
  foreach (probe_ids[i]) begin
    id = probe_ids[i];
    if (pkt_nonminimal_out[id]) continue;
    if (pkt_head_cycle[id] + AdStaleCompareDelay < step_cycle) early_minimal++;
    else if (first_minimal == 0) first_minimal = id;
  end
  if (early_minimal != 0) begin
    tb_fail($sformatf("%0d probes stayed minimal before the load fell", early_minimal));
  end
  if (first_minimal == 0) begin
    tb_fail("no probe saw the load fall");
    return;
  end
  compare_cycle = pkt_head_cycle[first_minimal] + AdStaleCompareDelay;
  staleness = compare_cycle - step_cycle;
  $display({"staleness: credit %0d on cycle %0d, load step on cycle %0d, first decision to ",
            "see it compared on cycle %0d, %0d cycles later"}, AdStaleFlipCredit,
           stale_credit_cycles[AdStaleFlipCredit-1], step_cycle, compare_cycle, staleness);
  tb_figure("adaptive_staleness_cycles", real'(staleness), "<=", real'(AdStaleBound));
  if (staleness > AdStaleBound) begin
    tb_fail($sformatf("a load step reached the decisions after %0d cycles, bound %0d", staleness,
                      AdStaleBound));
  end
endtask
