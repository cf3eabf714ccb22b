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
  hs_sender[port] = 1'b1;
  for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[port][c] = c == sclass;
endtask

// A random output and no sender yet
function automatic void share_setup(input int length);
  hs_setup(rand_range(0, NUM_PORTS - 1));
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
      ratio = real'(hs_flits_from[p]) * real'(members[c]) / real'(hs_flits_class[c]);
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
