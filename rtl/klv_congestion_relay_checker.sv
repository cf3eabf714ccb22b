// Broadcast register checks
module klv_congestion_relay_checker
  import klv_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [TILE_COLS-1:0][   CONG_W-1:0]             cong_row_in,
    input logic [TILE_COLS-1:0][   CONG_W-1:0]             cong_row_out,
    input logic [TILE_ROWS-1:0][TILE_COLS-1:0][CONG_W-1:0] cong_column_in,
    input logic [NUM_PORTS-1:0][   CONG_W-1:0]             cong_estimate
);

  logic in_reset;
  logic started_q;

  assign in_reset = !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  row_one_cycle :
  assert property (@(posedge clk) disable iff (in_reset) started_q |-> cong_row_out == $past(
      cong_row_in
  ))
  else $error("row estimates not registered in one cycle");

  column_one_cycle :
  assert property (@(posedge clk) disable iff (in_reset) started_q |-> cong_estimate == $past(
      cong_column_in
  ))
  else $error("column estimates not registered in one cycle");

endmodule

bind klv_congestion_relay klv_congestion_relay_checker u_congestion_relay_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cong_row_in   (cong_row_in),
    .cong_row_out  (cong_row_out),
    .cong_column_in(cong_column_in),
    .cong_estimate (cong_estimate)
);
