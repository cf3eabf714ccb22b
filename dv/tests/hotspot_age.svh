// Head waits in the 63-to-1 hotspot, bounded from the pins
//
// The partner of each input keeps one packet in the router: the next one is queued only
// after the last one's tail has left the hotspot output. A head H therefore finds its input
// queue and its row buffer empty and is at their front from its arrival on rx. The column
// buffer of a row holds one column-VC owner after another, so the packet P that left the
// output just before H from the same row and VC owned that column VC just before H. We then
// bound each wait of H from its arrival rx(H), its departure tx(H) and the departure tP of
// P's tail:
//  * the row-bus wait is zero, since H is alone at its input,
//  * the subswitch wait ends once H owns the column VC, which is chosen while P streams and
//    so before P's tail leaves the output, giving at most tP - rx(H),
//  * the output wait starts no earlier than P's tail leaves the column buffer and ends a
//    fixed pipeline before tx(H), giving at most tx(H) - tP - 1,
// and where P left before H arrived, every wait lies inside tx(H) - rx(H).
`ifndef HOTSPOT_AGE_SVH
`define HOTSPOT_AGE_SVH
`include "hotspot_helpers.svh"

task automatic hs_age_test(input string name, input int threshold);
  int weight[NUM_SCLASSES];
  int lengths[2];

  cfg_terminal_fabric();
  weight = '{8, 4, 2, 1};
  hs_class_weights(weight);
  if (threshold != AGE_THRESHOLD_RESET) reg_write(REG_AGE_THRESHOLD, 32'(threshold));
  reg_expect(REG_AGE_THRESHOLD, 32'(threshold));
  hs_setup(rand_range(0, NUM_PORTS - 1));
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = 1'b1;
  end
  hs_one_in_flight = 1'b1;
  $display("%s: %0d inputs to output %0d, one packet in flight per input, threshold %0d", name,
           hs_senders(), hs_output, threshold);

  lengths = '{8, MAX_PKT_LEN};
  foreach (lengths[k]) begin
    string phase;
    phase = $sformatf("%s_%0dflit", name, lengths[k]);
    hs_length = '{lengths[k], lengths[k]};
    hs_run(phase);
    hs_check_waits(phase, threshold);
  end
  hs_finish();
endtask

`endif
