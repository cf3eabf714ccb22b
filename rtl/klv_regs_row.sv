// One row of the distribution between the register block and the tile array
//
// The row registers the configuration, table writes and counter requests for
// the tiles of its row, which take the first two on a register of their own
// (klv_tile_config) and the counter request in their counter bank. The reply
// of the requested column comes back through a register here. Each row is its
// own module so that synthesis keeps the eight copies apart.
module klv_regs_row
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register block side
    input  cfg_global_t                      cfg_global,
    input  logic                             cfg_update,
    input  table_write_t                     table_write,
    input  counter_request_t                 counter_request,
    output logic             [COUNTER_W-1:0] counter_reply,

    // Tile side
    output cfg_global_t                                     row_cfg_global,
    output logic                                            row_cfg_update,
    output table_write_t                                    row_table_write,
    output counter_request_t                                row_counter_request,
    input  logic             [TILE_COLS-1:0][COUNTER_W-1:0] counter_value
);

  // The bank registers the request at the end of the cycle after the row
  // stage, samples in the next and has the sum registered one later
  localparam int REPLY_DELAY = 3;

  logic [REPLY_DELAY-1:0] reply_due_q;
  logic [      COL_W-1:0] reply_column;

  klv_config_stage u_stage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upstream_cfg_global (cfg_global),
      .upstream_cfg_update (cfg_update),
      .upstream_table_write(table_write),
      .cfg_global          (row_cfg_global),
      .cfg_update          (row_cfg_update),
      .table_write         (row_table_write)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_counter_request.valid <= 1'b0;
    end else begin
      row_counter_request.valid <= counter_request.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_counter_request.clear <= 1'b0;
      row_counter_request.port  <= '0;
      row_counter_request.index <= '0;
    end else if (counter_request.valid) begin
      row_counter_request.clear <= counter_request.clear;
      row_counter_request.port  <= counter_request.port;
      row_counter_request.index <= counter_request.index;
    end
  end

  // Counter reply of the requested column
  assign reply_column = row_counter_request.port[COL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reply_due_q <= '0;
    end else begin
      reply_due_q <= {reply_due_q[REPLY_DELAY-2:0], row_counter_request.valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_reply <= '0;
    end else if (reply_due_q[REPLY_DELAY-1]) begin
      counter_reply <= counter_value[reply_column];
    end
  end

endmodule
