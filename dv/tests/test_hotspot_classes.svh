// 63-to-1 hotspot with class weights 8:4:2:1, first with every input offering the four
// classes, then with one class per input; each class gets its share of the weights
`include "hotspot_helpers.svh"

task automatic test_hotspot_classes();
  int weight[NUM_SCLASSES];
  int index;

  cfg_terminal_fabric();
  weight = '{8, 4, 2, 1};
  hs_class_weights(weight);
  hs_setup(rand_range(0, NUM_PORTS - 1));

  // Four classes on every input
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = 1'b1;
  end
  $display("hotspot_classes: %0d inputs to output %0d, all classes on every input", hs_senders(),
           hs_output);
  hs_run("hotspot_classes_mixed");
  hs_check_classes("hotspot_classes_mixed", weight);

  // One class per input, classes dealt out in turn so that every row holds all four
  index = rand_range(0, NUM_SCLASSES - 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = 1'b0;
    if (hs_sender[p]) hs_offers[p][index++ % NUM_SCLASSES] = 1'b1;
  end
  $display("hotspot_classes: one class per input");
  hs_run("hotspot_classes_split");
  hs_check_classes("hotspot_classes_split", weight);
  hs_finish();
endtask
