// One register stage of the configuration and table-write broadcast
module klv_config_stage
  import klv_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  cfg_global_t  upstream_cfg_global,
    input  logic         upstream_cfg_update,
    input  table_write_t upstream_table_write,
    output cfg_global_t  cfg_global,
    output logic         cfg_update,
    output table_write_t table_write
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_global <= CFG_GLOBAL_RESET;
    end else if (upstream_cfg_update) begin
      cfg_global <= upstream_cfg_global;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_update        <= 1'b0;
      table_write.valid <= 1'b0;
    end else begin
      cfg_update        <= upstream_cfg_update;
      table_write.valid <= upstream_table_write.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write.ingroup <= 1'b0;
      table_write.index   <= '0;
      table_write.data    <= '0;
    end else if (upstream_table_write.valid) begin
      table_write.ingroup <= upstream_table_write.ingroup;
      table_write.index   <= upstream_table_write.index;
      table_write.data    <= upstream_table_write.data;
    end
  end

endmodule
