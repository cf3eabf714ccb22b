// Distribution between the register block and the tile array
//
// The global configuration, the table writes and the counter requests are
// registered once per row here and once more in each tile (klv_tile_config,
// and the counter bank for requests), so every tile sees a change on the
// same cycle, two cycles after the register block. Each row returns the
// reply of the requested column through a register of its own.
module klv_regs_fanout
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register block side
    input  cfg_global_t                                     cfg_global,
    input  logic                                            cfg_update,
    input  table_write_t                                    table_write,
    input  counter_request_t                                counter_request,
    output logic             [TILE_ROWS-1:0][COUNTER_W-1:0] counter_row_value,

    // Tile side, one set per row
    output cfg_global_t      [TILE_ROWS-1:0]                row_cfg_global,
    output logic             [TILE_ROWS-1:0]                row_cfg_update,
    output table_write_t     [TILE_ROWS-1:0]                row_table_write,
    output counter_request_t [TILE_ROWS-1:0]                row_counter_request,
    input  logic             [NUM_PORTS-1:0][COUNTER_W-1:0] counter_value
);

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
    klv_regs_row u_row (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_global         (cfg_global),
        .cfg_update         (cfg_update),
        .table_write        (table_write),
        .counter_request    (counter_request),
        .counter_reply      (counter_row_value[row]),
        .row_cfg_global     (row_cfg_global[row]),
        .row_cfg_update     (row_cfg_update[row]),
        .row_table_write    (row_table_write[row]),
        .row_counter_request(row_counter_request[row]),
        .counter_value      (counter_value[row*TILE_COLS+:TILE_COLS])
    );
  end

endmodule
