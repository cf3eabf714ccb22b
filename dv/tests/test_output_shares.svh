// Output shares with few backlogged senders, by class weight and by row population
`include "hotspot_helpers.svh"

localparam int ShareWarmUp = 1_000;
localparam int ShareWindow = 5_000;
localparam int ShareRowSenders = 6;

// Senders are topped up every cycle. An input with most of the output takes up to one
// 1-flit packet a cycle, and the hotspot refill of every 8 cycles would starve it.
localparam int ShareRefillPeriod = 1;

// The weights of this test are the reset ones
task automatic share_expect_reset_weights(output int weight[NUM_SCLASSES]);
  logic [31:0] data;
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    weight[c] = CLASS_WEIGHT_RESET[c];
    data[8*c+:8] = 8'(CLASS_WEIGHT_RESET[c]);
  end
  reg_expect(REG_CLASS_WEIGHT, data);
endtask

// A port that is neither the output nor a sender yet becomes a sender of the classes set in
// sclasses
task automatic share_add_port(input int port, input logic [NUM_SCLASSES-1:0] sclasses);
  if (port < 0 || port >= NUM_PORTS || port == hs_output || hs_sender[port]) begin
    tb_fail($sformatf("port %0d cannot be a sender to output %0d", port, hs_output));
    return;
  end
  hs_sender[port] = 1'b1;
  for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[port][c] = sclasses[c];
endtask

// A random port of a row that is neither the output nor a sender yet becomes a sender of
// one class
task automatic share_add_sender(input int row, input int sclass, output int port);
  int ports[$];
  port = -1;
  for (int col = 0; col < TILE_COLS; col++) begin
    if (row * TILE_COLS + col != hs_output && !hs_sender[row * TILE_COLS + col]) begin
      ports.push_back(row * TILE_COLS + col);
    end
  end
  if (ports.size() == 0) begin
    tb_fail($sformatf("no port left in row %0d", row));
    return;
  end
  port = ports[rand_range(0, ports.size() - 1)];
  share_add_port(port, NUM_SCLASSES'(1) << sclass);
endtask

// The given output, or a random one, and no sender yet
function automatic void share_setup(input int length, input int output_port = -1);
  hs_setup((output_port < 0) ? rand_range(0, NUM_PORTS - 1) : output_port);
  for (int p = 0; p < NUM_PORTS; p++) hs_sender[p] = 1'b0;
  hs_length = '{length, length};
endfunction

// Each waiting class against W[c] over the weights of the classes that wait
function automatic void share_check_classes(input string name, input int weight[NUM_SCLASSES]);
  bit waiting[NUM_SCLASSES];
  int members[NUM_SCLASSES];
  int weight_sum;
  real share;
  real expected;
  real ratio;
  real low;
  real high;
  string line;

  weight_sum = 0;
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    members[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) members[c] += int'(hs_sender[p] && hs_offers[p][c]);
    waiting[c] = members[c] != 0;
    if (waiting[c]) weight_sum += weight[c];
  end

  low = 1.0e9;
  high = 0.0;
  line = $sformatf("%s: class shares", name);
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    if (!waiting[c]) continue;
    share = (hs_flits_total == 0) ? 0.0 : real'(hs_flits_class[c]) / real'(hs_flits_total);
    expected = real'(weight[c]) / real'(weight_sum);
    ratio = share / expected;
    line = {line, $sformatf(" %0d: %0.4f of %0.4f (%0.3f),", c, share, expected, ratio)};
    if (ratio < low) low = ratio;
    if (ratio > high) high = ratio;
  end
  $display("%s", line.substr(0, line.len() - 2));

  // Inputs of one class share it equally; shown, not checked
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    real member_low;
    real member_high;
    if (members[c] < 2 || hs_flits_class[c] == 0) continue;
    member_low = 1.0e9;
    member_high = 0.0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!hs_sender[p] || !hs_offers[p][c]) continue;
      ratio = real'(hs_flits_from_class[p][c]) * real'(members[c]) / real'(hs_flits_class[c]);
      if (ratio < member_low) member_low = ratio;
      if (ratio > member_high) member_high = ratio;
    end
    $display("%s: class %0d, %0d inputs, each %0.3f to %0.3f of an equal share", name, c,
             members[c], member_low, member_high);
  end

  tb_figure({name, "_min_class_share_per_weight"}, low, ">=", 1.0 - HotspotTolerance);
  tb_figure({name, "_max_class_share_per_weight"}, high, "<=", 1.0 + HotspotTolerance);
  if (hs_flits_total == 0 || low < 1.0 - HotspotTolerance || high > 1.0 + HotspotTolerance) begin
    hs_failures.push_back($sformatf("%s: class shares %0.3f to %0.3f of their weights", name, low,
                                    high));
  end
endfunction

// Each input of each class it sends against an equal part of that class's share, W[c] over
// the weights that wait, split among the inputs that send class c
function automatic void share_check_members(input string name, input int weight[NUM_SCLASSES]);
  int members[NUM_SCLASSES];
  int weight_sum;
  real share;
  real expected;
  real ratio;
  real low;
  real high;
  int low_port;
  int low_class;
  int high_port;
  int high_class;
  string line;

  weight_sum = 0;
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    members[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) members[c] += int'(hs_sender[p] && hs_offers[p][c]);
    if (members[c] != 0) weight_sum += weight[c];
  end

  low = 1.0e9;
  high = 0.0;
  low_port = -1;
  low_class = -1;
  high_port = -1;
  high_class = -1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!hs_sender[p]) continue;
    line = $sformatf("%s: input %0d shares", name, p);
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      if (!hs_offers[p][c]) continue;
      share = (hs_flits_total == 0) ? 0.0 :
              real'(hs_flits_from_class[p][c]) / real'(hs_flits_total);
      expected = real'(weight[c]) / (real'(weight_sum) * real'(members[c]));
      ratio = share / expected;
      line = {line, $sformatf(" %0d: %0.4f of %0.4f (%0.3f, %0d flits),", c, share, expected,
                              ratio, hs_flits_from_class[p][c])};
      if (ratio < low) begin
        low = ratio;
        low_port = p;
        low_class = c;
      end
      if (ratio > high) begin
        high = ratio;
        high_port = p;
        high_class = c;
      end
    end
    $display("%s", line.substr(0, line.len() - 2));
  end

  tb_figure({name, "_min_input_share_per_weight"}, low, ">=", 1.0 - HotspotTolerance);
  tb_figure({name, "_max_input_share_per_weight"}, high, "<=", 1.0 + HotspotTolerance);
  if (hs_flits_total == 0 || low < 1.0 - HotspotTolerance || high > 1.0 + HotspotTolerance) begin
    hs_failures.push_back($sformatf(
        "%s: input %0d class %0d has %0.3f and input %0d class %0d %0.3f of its share", name,
        low_port, low_class, low, high_port, high_class, high));
  end
endfunction

// Input a sends class 0 and input b class 3, both on VC 0, in one row or in two
task automatic share_pair_phase(input int rows, input int length,
                                input int weight[NUM_SCLASSES]);
  string name;
  int row_a;
  int row_b;
  int port_a;
  int port_b;

  name = $sformatf("share_class_pair_%s_%0dflit",
                   (rows == 1) ? string'("one_row") : string'("two_rows"), length);
  share_setup(length);
  row_a = rand_range(0, TILE_ROWS - 1);
  row_b = row_a;
  while (rows == 2 && row_b == row_a) row_b = rand_range(0, TILE_ROWS - 1);
  share_add_sender(row_a, 0, port_a);
  share_add_sender(row_b, NUM_SCLASSES - 1, port_b);
  $display("%s: input %0d class 0 and input %0d class %0d to output %0d, %0d-flit packets", name,
           port_a, port_b, NUM_SCLASSES - 1, hs_output, length);

  hs_run(name, ShareWindow, ShareWarmUp, ShareRefillPeriod);
  share_check_classes(name, weight);
endtask

// +SHARE_ROWS=1 or 2 and +SHARE_FLITS=1 or 8 pick one phase; without them all four run
task automatic test_share_class_pair();
  int weight[NUM_SCLASSES];
  int lengths[2];
  int rows;
  int length;

  lengths = '{1, 8};
  rows = 0;
  length = 0;
  void'($value$plusargs("SHARE_ROWS=%d", rows));
  void'($value$plusargs("SHARE_FLITS=%d", length));
  if (!(rows inside {0, 1, 2}) || !(length inside {0, 1, 8})) begin
    tb_fail($sformatf("share_class_pair: no phase of %0d rows and %0d-flit packets", rows,
                      length));
    return;
  end
  cfg_terminal_fabric();
  share_expect_reset_weights(weight);

  for (int r = 1; r <= 2; r++) begin
    foreach (lengths[k]) begin
      if ((rows == 0 || rows == r) && (length == 0 || length == lengths[k])) begin
        share_pair_phase(r, lengths[k], weight);
      end
    end
  end
  hs_finish();
endtask

// 63 inputs to one output, input p only class p % 4, 1-flit packets
task automatic test_share_class_per_input();
  int weight[NUM_SCLASSES];

  cfg_terminal_fabric();
  share_expect_reset_weights(weight);
  hs_setup(rand_range(0, NUM_PORTS - 1));
  hs_length = '{1, 1};
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = c == p % NUM_SCLASSES;
  end
  $display("share_class_per_input: %0d inputs to output %0d, input p in class p %% %0d",
           hs_senders(), hs_output, NUM_SCLASSES);

  hs_run("share_class_per_input", ShareWindow, ShareWarmUp, ShareRefillPeriod);
  share_check_classes("share_class_per_input", weight);
  hs_finish();
endtask

// One input alone in its row and six in another, one VC and one class, 1-flit packets
task automatic test_share_lone_row();
  int lone_row;
  int busy_row;
  int port;
  string ports;

  cfg_terminal_fabric();
  share_setup(1);
  lone_row = rand_range(0, TILE_ROWS - 1);
  do busy_row = rand_range(0, TILE_ROWS - 1);
  while (busy_row == lone_row);
  share_add_sender(lone_row, 0, port);
  ports = $sformatf("input %0d alone in row %0d, inputs", port, lone_row);
  for (int n = 0; n < ShareRowSenders; n++) begin
    share_add_sender(busy_row, 0, port);
    ports = {ports, $sformatf(" %0d", port)};
  end
  $display("share_lone_row: %s in row %0d, to output %0d", ports, busy_row, hs_output);

  hs_run("share_lone_row", ShareWindow, ShareWarmUp, ShareRefillPeriod);
  hs_check_inputs("share_lone_row");
  hs_finish();
endtask

// The warm-up and window of the mixed-column tests. Input a's class 3, the smallest expected
// count, gets 1/18 of about 18,000 flits, so a 4-flit packet cut at either edge of the window
// is 0.4% of it.
localparam int ShareMixedWarmUp = 2_000;
localparam int ShareMixedWindow = 18_000;
localparam int ShareMixedCredits = 256;

// Input a sends classes 0 and 3 on VC 0 and its partner picks the class by the deficit rule,
// so one column-buffer queue carries both. Input b sends class 0 and input c class 3.
task automatic share_mixed_phase(input string name, input int output_port, input int port_a,
                                 input int port_b, input int port_c, input int length,
                                 input int weight[NUM_SCLASSES]);
  string line;

  share_setup(length, output_port);
  share_add_port(port_a, NUM_SCLASSES'(1) | (NUM_SCLASSES'(1) << (NUM_SCLASSES - 1)));
  share_add_port(port_b, NUM_SCLASSES'(1));
  share_add_port(port_c, NUM_SCLASSES'(1) << (NUM_SCLASSES - 1));
  for (int v = 0; v < NUM_VCS; v++) bfm_set_allotment(hs_output, v, ShareMixedCredits);
  line = $sformatf("%s: input %0d (row %0d) classes 0 and %0d, input %0d (row %0d) class 0,",
                   name, port_a, port_a / TILE_COLS, NUM_SCLASSES - 1, port_b, port_b / TILE_COLS);
  $display("%s input %0d (row %0d) class %0d to output %0d (row %0d), %0d-flit packets", line,
           port_c, port_c / TILE_COLS, NUM_SCLASSES - 1, hs_output, hs_output / TILE_COLS, length);

  hs_run(name, ShareMixedWindow, ShareMixedWarmUp, ShareRefillPeriod);
  share_check_classes(name, weight);
  share_check_members(name, weight);
endtask

// +SHARE_FLITS=1 or 4 picks one length; without it both run
task automatic share_mixed_test(input string name, input int output_port, input int port_a,
                                input int port_b, input int port_c);
  int weight[NUM_SCLASSES];
  int lengths[2];
  int length;

  lengths = '{1, 4};
  length = 0;
  void'($value$plusargs("SHARE_FLITS=%d", length));
  if (!(length inside {0, 1, 4})) begin
    tb_fail($sformatf("%s: no phase of %0d-flit packets", name, length));
    return;
  end
  if (output_port >= NUM_PORTS) begin
    tb_fail($sformatf("%s: no port %0d in this build", name, output_port));
    return;
  end
  cfg_terminal_fabric();
  share_expect_reset_weights(weight);

  foreach (lengths[k]) begin
    if (length == 0 || length == lengths[k]) begin
      share_mixed_phase($sformatf("%s_%0dflit", name, lengths[k]), output_port, port_a, port_b,
                        port_c, lengths[k], weight);
    end
  end
  hs_finish();
endtask

// Output 62 in row 7 and a in row 0. Counting rows upward from a's row, c's row comes before
// b's in the first test and after it in the second.
task automatic test_share_mixed_column_c_row_first();
  share_mixed_test("share_mixed_column_c_row_first", 62, 2, 36, 21);
endtask

task automatic test_share_mixed_column_b_row_first();
  share_mixed_test("share_mixed_column_b_row_first", 62, 2, 21, 36);
endtask

// Output 14 in row 1, a and c in row 6 and b in row 7
task automatic test_share_mixed_column_shared_row();
  share_mixed_test("share_mixed_column_shared_row", 14, 48, 56, 52);
endtask
