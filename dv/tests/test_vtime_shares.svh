// Equal shares within a class with VTIME_SCALE set to the number of senders
`include "hotspot_helpers.svh"

localparam int VtimeWarmUp = 1_000;
localparam int VtimeWindow = 10_000;

// A 33-flit packet cut at either edge of the window moves a count of about 10,000 flits by
// 0.3%
localparam int VtimeLongWarmUp = 2_000;
localparam int VtimeLongWindow = 20_000;

// Rows of the senders, all different from each other; a row may hold the output
function automatic void vtime_pick_rows(output int rows[$], input int count);
  int row;
  bit taken;
  rows.delete();
  while (rows.size() < count) begin
    row   = rand_range(0, TILE_ROWS - 1);
    taken = 1'b0;
    foreach (rows[k]) taken |= rows[k] == row;
    if (!taken) rows.push_back(row);
  end
endfunction

// The scale follows the number of senders, as software programs it for such a hotspot
task automatic vtime_scale_to_senders(input string name);
  cfg_vtime_scale(hs_senders());
  reg_expect(REG_VTIME_SCALE, 32'(hs_senders()));
  $display("%s: VTIME_SCALE %0d", name, hs_senders());
endtask

// Input a sends 1-flit and input b 33-flit packets, one class and one VC, in one row or two
task automatic vtime_lengths_phase(input int rows);
  string name;
  int row_list[$];
  int port_a;
  int port_b;

  name =
      $sformatf("share_vtime_lengths_%s", (rows == 1) ? string'("one_row") : string'("two_rows"));
  share_setup(1);
  vtime_pick_rows(row_list, rows);
  share_add_sender(row_list[0], 0, port_a);
  share_add_sender(row_list[rows-1], 0, port_b);
  hs_port_length[port_b] = '{MAX_PKT_LEN, MAX_PKT_LEN};
  $display("%s: input %0d (row %0d) 1-flit and input %0d (row %0d) %0d-flit packets to output %0d",
           name, port_a, port_a / TILE_COLS, port_b, port_b / TILE_COLS, MAX_PKT_LEN, hs_output);
  vtime_scale_to_senders(name);

  hs_run(name, VtimeLongWindow, VtimeLongWarmUp, ShareRefillPeriod);
  hs_check_inputs(name);
endtask

// +SHARE_ROWS=1 or 2 picks one phase; without it both run
task automatic test_share_vtime_lengths();
  int rows;

  rows = 0;
  void'($value$plusargs("SHARE_ROWS=%d", rows));
  if (!(rows inside {0, 1, 2})) begin
    tb_fail($sformatf("share_vtime_lengths: no phase of %0d rows", rows));
    return;
  end
  cfg_terminal_fabric();

  for (int r = 1; r <= 2; r++) begin
    if (rows == 0 || rows == r) vtime_lengths_phase(r);
  end
  hs_finish();
endtask

// One input alone in its row against three in another, one class and one VC, 8-flit packets
task automatic test_share_vtime_rows();
  int row_list[$];
  int port;
  string ports;

  if (TILE_COLS < 4) begin
    tb_fail($sformatf("share_vtime_rows: a row of %0d ports cannot hold three senders", TILE_COLS));
    return;
  end
  cfg_terminal_fabric();
  share_setup(8);
  vtime_pick_rows(row_list, 2);
  share_add_sender(row_list[0], 0, port);
  ports = $sformatf("input %0d alone in row %0d, inputs", port, row_list[0]);
  for (int n = 0; n < 3; n++) begin
    share_add_sender(row_list[1], 0, port);
    ports = {ports, $sformatf(" %0d", port)};
  end
  $display("share_vtime_rows: %s in row %0d, to output %0d, 8-flit packets", ports, row_list[1],
           hs_output);
  vtime_scale_to_senders("share_vtime_rows");

  hs_run("share_vtime_rows", VtimeWindow, VtimeWarmUp, ShareRefillPeriod);
  hs_check_inputs("share_vtime_rows");
  hs_finish();
endtask

// Input a sends on arrival levels 0 and 3 at once, which stay its output VCs at the terminal
// output, and input b on level 0 alone; one class, 8-flit packets, two rows
task automatic test_share_vtime_two_vcs();
  int second;
  int row_list[$];
  int port_a;
  int port_b;

  // The reduced build has one level per message class, so its second VC is the other class
  second = (NUM_LEVELS > 1) ? NUM_LEVELS - 1 : NUM_LEVELS;
  cfg_terminal_fabric();
  share_setup(8);
  vtime_pick_rows(row_list, 2);
  share_add_sender(row_list[0], 0, port_a);
  share_add_sender(row_list[1], 0, port_b);
  hs_local_sender(port_a, 0);
  hs_local_sender(port_b, 0);
  hs_second_vc[port_a] = second;
  cfg_roles_write();
  $display(
      "share_vtime_two_vcs: input %0d (row %0d) on VCs 0 and %0d, input %0d (row %0d) on VC 0, output %0d",
      port_a, row_list[0], second, port_b, row_list[1], hs_output);
  vtime_scale_to_senders("share_vtime_two_vcs");

  hs_run("share_vtime_two_vcs", VtimeWindow, VtimeWarmUp, ShareRefillPeriod);
  hs_check_inputs("share_vtime_two_vcs");
  hs_finish();
endtask

// Class 0 from inputs a and b, class 3 from inputs c and d, with a and c in one row and b and
// d in two others; 1-flit packets at the reset weights
task automatic test_share_vtime_classes();
  int weight[NUM_SCLASSES];
  int row_list[$];
  int port_a;
  int port_b;
  int port_c;
  int port_d;

  if (TILE_ROWS < 3) begin
    tb_fail($sformatf("share_vtime_classes: needs three rows, the build has %0d", TILE_ROWS));
    return;
  end
  cfg_terminal_fabric();
  share_expect_reset_weights(weight);
  share_setup(1);
  vtime_pick_rows(row_list, 3);
  share_add_sender(row_list[0], 0, port_a);
  share_add_sender(row_list[0], NUM_SCLASSES - 1, port_c);
  share_add_sender(row_list[1], 0, port_b);
  share_add_sender(row_list[2], NUM_SCLASSES - 1, port_d);
  $display("share_vtime_classes: class 0 from inputs %0d (row %0d) and %0d (row %0d),", port_a,
           row_list[0], port_b, row_list[1]);
  $display(
      "share_vtime_classes: class %0d from inputs %0d (row %0d) and %0d (row %0d), to output %0d",
      NUM_SCLASSES - 1, port_c, row_list[0], port_d, row_list[2], hs_output);
  vtime_scale_to_senders("share_vtime_classes");

  hs_run("share_vtime_classes", VtimeWindow, VtimeWarmUp, ShareRefillPeriod);
  share_check_classes("share_vtime_classes", weight);
  share_check_members("share_vtime_classes", weight);
  hs_finish();
endtask
