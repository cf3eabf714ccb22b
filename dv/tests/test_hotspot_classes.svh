// 63-to-1 hotspot with class weights 8:4:2:1; each class gets its share of the weights,
// whether every input offers the four classes or each input offers one
`include "hotspot_helpers.svh"

task automatic hs_classes_test(input string name, input bit one_per_input);
  int weight[NUM_SCLASSES];
  int index;

  cfg_terminal_fabric();
  weight = '{8, 4, 2, 1};
  hs_class_weights(weight);
  hs_setup(rand_range(0, NUM_PORTS - 1));

  // One class per input is dealt out in turn, so every row holds all four
  index = rand_range(0, NUM_SCLASSES - 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = !one_per_input;
    if (one_per_input && hs_sender[p]) hs_offers[p][index++ % NUM_SCLASSES] = 1'b1;
  end
  $display("%s: %0d inputs to output %0d, %s", name, hs_senders(), hs_output,
           one_per_input ? string'("one class per input") : string'("four classes on every input"));
  hs_run(name);
  hs_check_classes(name, weight);
  hs_finish();
endtask

task automatic test_hotspot_classes();
  hs_classes_test("hotspot_classes", 1'b0);
endtask

task automatic test_hotspot_classes_split();
  hs_classes_test("hotspot_classes_split", 1'b1);
endtask
