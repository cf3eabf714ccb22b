// Congestion estimator filter checks
module klv_congestion_est_checker
  import klv_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [                NUM_VCS-1:0][ALLOT_W-1:0] ds_allotment,
    input logic [                NUM_VCS-1:0][ALLOT_W-1:0] in_use_q,
    input logic [           CONG_SHIFT_W-1:0]              filter_shift,
    input logic [CONG_LOAD_W+CONG_FRAC_W-1:0]              input_term_q,
    input logic [CONG_LOAD_W+CONG_FRAC_W-1:0]              filtered_q
);

  localparam int LOAD_MAX = NUM_VCS * 256 + TILE_ROWS * CBUF_DEPTH;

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

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    in_use_within_allotment :
    assert property (@(posedge clk) disable iff (in_reset) started_q |-> in_use_q[vc] <= $past(
        ds_allotment[vc]
    ))
    else $error("VC %0d credits in use above the downstream allotment", vc);
  end

  filter_within_range :
  assert property (@(posedge clk) disable iff (in_reset)
      int'(filtered_q[CONG_LOAD_W+CONG_FRAC_W-1:CONG_FRAC_W]) <= LOAD_MAX)
  else
    $error(
        "filtered load %0d above the largest raw load",
        filtered_q[CONG_LOAD_W+CONG_FRAC_W-1:CONG_FRAC_W]
    );

  // With no smoothing the filter follows its input term exactly
  unsmoothed_follows_input :
  assert property (@(posedge clk) disable iff (in_reset) started_q && ($past(
      filter_shift
  ) == '0) |-> filtered_q == $past(
      input_term_q
  ))
  else $error("filter with shift 0 does not follow its input");

endmodule

bind klv_congestion_est klv_congestion_est_checker u_congestion_est_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .ds_allotment(ds_allotment),
    .in_use_q    (in_use_q),
    .filter_shift(filter_shift),
    .input_term_q(input_term_q),
    .filtered_q  (filtered_q)
);
