// Output shares when every input sends one class and inputs of two classes share a row
`include "hotspot_helpers.svh"

// Placements, ports p = 8 x row + column: output, x0, x3, y3 and z0 (-1 for none). x0 sends
// class 0 and x3 class 3 from one row, y3 class 3 from another and z0 class 0 from a third.
localparam int ShareSplitPlacements = 7;
localparam int ShareSplitPorts[ShareSplitPlacements][5] = '{
    '{37, 23, 20, 6, -1},
    '{14, 10, 11, 43, -1},
    '{27, 37, 39, 4, -1},
    '{53, 21, 19, 38, -1},
    '{17, 13, 9, 4, -1},
    '{54, 52, 51, 16, -1},
    '{30, 36, 35, 42, 0}
};

task automatic share_split_phase(input string name, input int placement, input int length,
                                 input int weight[NUM_SCLASSES]);
  int x0;
  int x3;
  int y3;
  int z0;
  string line;

  x0 = ShareSplitPorts[placement][1];
  x3 = ShareSplitPorts[placement][2];
  y3 = ShareSplitPorts[placement][3];
  z0 = ShareSplitPorts[placement][4];
  share_setup(length, ShareSplitPorts[placement][0]);
  share_add_port(x0, NUM_SCLASSES'(1));
  share_add_port(x3, NUM_SCLASSES'(1) << (NUM_SCLASSES - 1));
  share_add_port(y3, NUM_SCLASSES'(1) << (NUM_SCLASSES - 1));
  if (z0 >= 0) share_add_port(z0, NUM_SCLASSES'(1));
  for (int v = 0; v < NUM_VCS; v++) bfm_set_allotment(hs_output, v, ShareMixedCredits);

  line = $sformatf("%s: x0 input %0d (row %0d), x3 input %0d (row %0d), y3 input %0d (row %0d)",
                   name, x0, x0 / TILE_COLS, x3, x3 / TILE_COLS, y3, y3 / TILE_COLS);
  if (z0 >= 0) line = {line, $sformatf(", z0 input %0d (row %0d)", z0, z0 / TILE_COLS)};
  $display("%s to output %0d (row %0d), %0d-flit packets", line, hs_output,
           hs_output / TILE_COLS, length);

  hs_run(name, ShareMixedWindow, ShareMixedWarmUp, ShareRefillPeriod);
  share_check_classes(name, weight);
  share_check_members(name, weight);
endtask

// +SHARE_OUTPUT picks the placement at that output and +SHARE_FLITS=1 or 4 the length;
// without them every placement of the test runs with both
task automatic share_split_test(input string name, input bit third_row);
  int weight[NUM_SCLASSES];
  int lengths[2];
  int length;
  int output_port;
  int phases;

  lengths = '{1, 4};
  length = 0;
  output_port = -1;
  void'($value$plusargs("SHARE_FLITS=%d", length));
  void'($value$plusargs("SHARE_OUTPUT=%d", output_port));
  if (!(length inside {0, 1, 4})) begin
    tb_fail($sformatf("%s: no phase of %0d-flit packets", name, length));
    return;
  end
  if (NUM_PORTS < 64) begin
    tb_fail($sformatf("%s: the placements need 64 ports", name));
    return;
  end
  cfg_terminal_fabric();
  share_expect_reset_weights(weight);

  phases = 0;
  for (int k = 0; k < ShareSplitPlacements; k++) begin
    if ((ShareSplitPorts[k][4] >= 0) != third_row) continue;
    if (output_port >= 0 && output_port != ShareSplitPorts[k][0]) continue;
    foreach (lengths[n]) begin
      if (length == 0 || length == lengths[n]) begin
        share_split_phase($sformatf("%s_out%0d_%0dflit", name, ShareSplitPorts[k][0], lengths[n]),
                          k, lengths[n], weight);
        phases++;
      end
    end
  end
  if (phases == 0) begin
    tb_fail($sformatf("%s: no placement at output %0d", name, output_port));
    return;
  end
  hs_finish();
endtask

// x0 and x3 in one row, y3 in another: class 0 gets 8/9, x3 and y3 1/18 each
task automatic test_share_split_classes_two_rows();
  share_split_test("share_split_classes_two_rows", 1'b0);
endtask

// z0 in a third row as well: x0 and z0 get 4/9 each, x3 and y3 1/18 each
task automatic test_share_split_classes_three_rows();
  share_split_test("share_split_classes_three_rows", 1'b1);
endtask

// 63-to-1 hotspot, input p sends class p % 4 in 1-flit packets. Each class must get its
// weight share and each input an equal share of its class. +HOTSPOT_OUTPUT picks the output
// and +CLASS_WEIGHTS=w0,w1,w2,w3 the weights; without them the output is random and the
// weights keep their reset values.
task automatic test_hotspot_class_per_input();
  string name;
  string text;
  int weight[NUM_SCLASSES];
  int output_port;
  bit weights_given;

  name = "hotspot_class_per_input";
  output_port = -1;
  void'($value$plusargs("HOTSPOT_OUTPUT=%d", output_port));
  weights_given = $value$plusargs("CLASS_WEIGHTS=%s", text);
  if (output_port >= NUM_PORTS) begin
    tb_fail($sformatf("%s: no port %0d in this build", name, output_port));
    return;
  end
  if (weights_given) begin
    if ($sscanf(text, "%d,%d,%d,%d", weight[0], weight[1], weight[2], weight[3]) != 4) begin
      tb_fail($sformatf("%s: cannot read +CLASS_WEIGHTS=%s", name, text));
      return;
    end
    foreach (weight[c]) begin
      if (weight[c] < 1 || weight[c] > 255) begin
        tb_fail($sformatf("%s: weight %0d of class %0d is not 1 to 255", name, weight[c], c));
        return;
      end
    end
  end
  if (output_port < 0) output_port = rand_range(0, NUM_PORTS - 1);
  name = $sformatf("%s_out%0d", name, output_port);

  cfg_terminal_fabric();
  if (weights_given) hs_class_weights(weight);
  else share_expect_reset_weights(weight);
  hs_setup(output_port);
  hs_length = '{1, 1};
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = c == p % NUM_SCLASSES;
  end
  for (int v = 0; v < NUM_VCS; v++) bfm_set_allotment(hs_output, v, ShareMixedCredits);
  $display("%s: %0d inputs to output %0d (row %0d), input p in class p %% %0d, weights %0d %0d %0d %0d",
           name, hs_senders(), hs_output, hs_output / TILE_COLS, NUM_SCLASSES, weight[0],
           weight[1], weight[2], weight[3]);

  hs_run(name, HotspotWindow, HotspotWarmUp, ShareRefillPeriod);
  hs_check_classes(name, weight);
  hs_check_within_classes(name);
  hs_finish();
endtask
