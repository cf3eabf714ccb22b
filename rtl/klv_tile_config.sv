// Receiving register of the configuration and table-write broadcast in a tile
//
// The row registers of klv_regs_fanout drive every tile of their row across
// the array, so the tile takes both on a register of its own before any unit
// reads them. Together with the row stage that makes the two cycles the
// register block makes up for when it applies these writes early.
module klv_tile_config
  import klv_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  cfg_global_t  row_cfg_global,
    input  logic         row_cfg_update,
    input  table_write_t row_table_write,
    output cfg_global_t  cfg_global,
    output table_write_t table_write
);

  /* verilator lint_off PINCONNECTEMPTY */  // no stage follows the tile's own
  klv_config_stage u_stage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upstream_cfg_global (row_cfg_global),
      .upstream_cfg_update (row_cfg_update),
      .upstream_table_write(row_table_write),
      .cfg_global          (cfg_global),
      .cfg_update          (),
      .table_write         (table_write)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
