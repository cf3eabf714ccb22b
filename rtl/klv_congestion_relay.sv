// Congestion broadcast registers of one tile
//
// Each tile registers the estimates of its row as they arrive on the row
// wiring and passes that row vector down its column. It then registers the
// row vectors of all tiles in its column, which together hold every output's
// estimate, for its own input. Both hops are registered at the receiving
// tile, so no estimate fans out unregistered to more than one row or column.
module klv_congestion_relay
  import klv_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [TILE_COLS-1:0][   CONG_W-1:0]             cong_row_in,
    output logic [TILE_COLS-1:0][   CONG_W-1:0]             cong_row_out,
    input  logic [TILE_ROWS-1:0][TILE_COLS-1:0][CONG_W-1:0] cong_column_in,
    output logic [NUM_PORTS-1:0][   CONG_W-1:0]             cong_estimate
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cong_row_out  <= '0;
      cong_estimate <= '0;
    end else begin
      cong_row_out  <= cong_row_in;
      cong_estimate <= cong_column_in;
    end
  end

endmodule
