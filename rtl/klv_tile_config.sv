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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_global <= CFG_GLOBAL_RESET;
    end else if (row_cfg_update) begin
      cfg_global <= row_cfg_global;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write.valid <= 1'b0;
    end else begin
      table_write.valid <= row_table_write.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write.ingroup <= 1'b0;
      table_write.index   <= '0;
      table_write.data    <= '0;
    end else if (row_table_write.valid) begin
      table_write.ingroup <= row_table_write.ingroup;
      table_write.index   <= row_table_write.index;
      table_write.data    <= row_table_write.data;
    end
  end

endmodule
