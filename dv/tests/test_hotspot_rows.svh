// Hotspot with 7 and 8 senders per row and mixed arrival levels in one row; every input
// gets an equal share whatever its row holds
`include "hotspot_helpers.svh"

task automatic test_hotspot_rows();
  int output_row;
  int mixed_row;
  int short_row;
  int row_start;

  // Mixed row: one input alone on level 1, one alone on level 2, six on level 0. Its ports
  // are local, which take every arrival level, and keep the level on the terminal output.
  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  output_row = hs_output / TILE_COLS;
  mixed_row = (output_row + rand_range(1, TILE_ROWS - 1)) % TILE_ROWS;
  do
    short_row = rand_range(0, TILE_ROWS - 1);
  while (short_row == output_row || short_row == mixed_row);
  hs_sender[short_row * TILE_COLS + rand_range(0, TILE_COLS - 1)] = 1'b0;
  row_start = mixed_row * TILE_COLS;
  for (int col = 0; col < TILE_COLS; col++) m_role[row_start + col] = 2'(ROLE_LOCAL);
  cfg_roles_write();
  hs_vc[row_start + rand_range(0, 3)] = 1;
  hs_vc[row_start + 4 + rand_range(0, 3)] = 2;
  $display("hotspot_rows: %0d inputs to output %0d, rows %0d and %0d hold 7, row %0d mixed levels",
           hs_senders(), hs_output, output_row, short_row, mixed_row);

  hs_run("hotspot_rows");
  hs_check_inputs("hotspot_rows");
  hs_finish();
endtask
