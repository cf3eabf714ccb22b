// Head waits in a backlogged 63-to-1 hotspot, with 8-flit and then 33-flit packets
`ifndef HOTSPOT_AGE_SVH
`define HOTSPOT_AGE_SVH
`include "hotspot_helpers.svh"

localparam int HotspotAgeWindow = 50_000;

// With all classes offered the weights are 8:4:2:1, otherwise every input sends class 0
task automatic hs_age_test(input string name, input int threshold, input bit all_classes);
  int weight[NUM_SCLASSES];
  int lengths[2];
  int only;

  only = 0;
  cfg_terminal_fabric();
  weight = '{8, 4, 2, 1};
  hs_class_weights(weight);
  if (threshold != AGE_THRESHOLD_RESET) reg_write(REG_AGE_THRESHOLD, 32'(threshold));
  reg_expect(REG_AGE_THRESHOLD, 32'(threshold));
  hs_setup(rand_range(0, NUM_PORTS - 1));
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 1; c < NUM_SCLASSES; c++) hs_offers[p][c] = all_classes;
  end
  $display("%s: %0d inputs to output %0d, %s, threshold %0d", name, hs_senders(), hs_output,
           all_classes ? string'("classes 0 to 3") : string'("class 0"), threshold);

  // +HOTSPOT_FLITS=8 or =33 runs one phase alone, so the two can run side by side
  lengths = '{8, MAX_PKT_LEN};
  if ($value$plusargs("HOTSPOT_FLITS=%d", only)) begin
    if (only != lengths[0] && only != lengths[1]) begin
      tb_fail($sformatf("%s: no phase of %0d-flit packets", name, only));
      return;
    end
  end
  foreach (lengths[k]) begin
    string phase;
    if (only != 0 && only != lengths[k]) continue;
    phase = $sformatf("%s_%0dflit", name, lengths[k]);
    hs_length = '{lengths[k], lengths[k]};

    // Every head of the phase counts, from the first packet to the end of the drain
    age_wait_start(threshold);
    hs_run(phase, HotspotAgeWindow);
    hs_check_waits(phase, threshold);
  end
  hs_finish();
endtask

`endif
