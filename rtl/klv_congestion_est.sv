// Congestion estimator of one output
//
// The raw load is the downstream credits in use (programmed allotment minus
// the credit counter, floored at zero, over all VCs) plus the flits held in
// the output's column buffers. We sum it over three stages, pre-shift it, and
// run a first-order low-pass filter with 15 fraction bits, which settles on a
// constant load exactly. The estimate is the filtered load shifted right by
// the programmed scale and saturated to 6 bits, registered for the broadcast.
module klv_congestion_est
  import klv_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic [     NUM_VCS-1:0][ALLOT_W-1:0]                 ds_allotment,
    input  logic [     NUM_VCS-1:0][ALLOT_W-1:0]                 port_estimator_credit,
    input  logic [   TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] buffer_estimator_occupancy,
    input  logic [CONG_SHIFT_W-1:0]                              filter_shift,
    input  logic [CONG_SHIFT_W-1:0]                              scale,
    output logic [      CONG_W-1:0]                              estimate
);

  localparam int FILTER_W = CONG_LOAD_W + CONG_FRAC_W;
  localparam int ROW_LOAD_W = $clog2(NUM_VCS * CBUF_DEPTH + 1);
  localparam logic [CONG_LOAD_W-1:0] ESTIMATE_MAX = CONG_LOAD_W'((1 << CONG_W) - 1);

  typedef logic [CONG_LOAD_W-1:0] load_t;

  // Stage 1: credits in use per VC, flits per column buffer
  logic [  NUM_VCS-1:0][   ALLOT_W-1:0] in_use_q;
  logic [TILE_ROWS-1:0][ROW_LOAD_W-1:0] row_flits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
      row_flits_q <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        in_use_q[vc] <= (ds_allotment[vc] > port_estimator_credit[vc]) ?
            ds_allotment[vc] - port_estimator_credit[vc] : '0;
      end
      for (int row = 0; row < TILE_ROWS; row++) begin
        logic [ROW_LOAD_W-1:0] sum;
        sum = '0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          sum = sum + ROW_LOAD_W'(buffer_estimator_occupancy[row][vc]);
        end
        row_flits_q[row] <= sum;
      end
    end
  end

  // Stage 2: the two sums
  load_t credit_load_q;
  load_t buffer_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_load_q <= '0;
      buffer_load_q <= '0;
    end else begin
      load_t credit_sum;
      load_t buffer_sum;
      credit_sum = '0;
      buffer_sum = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit_sum = credit_sum + load_t'(in_use_q[vc]);
      end
      for (int row = 0; row < TILE_ROWS; row++) begin
        buffer_sum = buffer_sum + load_t'(row_flits_q[row]);
      end
      credit_load_q <= credit_sum;
      buffer_load_q <= buffer_sum;
    end
  end

  // Stage 3: raw load; stage 4: the filter's input, in fraction units
  load_t                raw_load_q;
  logic  [FILTER_W-1:0] input_term_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_load_q   <= '0;
      input_term_q <= '0;
    end else begin
      raw_load_q   <= credit_load_q + buffer_load_q;
      input_term_q <= FILTER_W'(raw_load_q) << CONG_FRAC_W;
    end
  end

  // Low-pass filter. Both terms are shifted by the same setting in this
  // stage, so a change of the shift takes effect on one update.
  logic [FILTER_W-1:0] filtered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_q <= '0;
    end else begin
      filtered_q <= filtered_q - (filtered_q >> filter_shift) + (input_term_q >> filter_shift);
    end
  end

  // Scale and saturate
  load_t filtered_load;
  load_t scaled_load;

  assign filtered_load = filtered_q[FILTER_W-1:CONG_FRAC_W];
  assign scaled_load   = filtered_load >> scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate <= '0;
    end else begin
      estimate <= (scaled_load > ESTIMATE_MAX) ? CONG_W'(ESTIMATE_MAX) : CONG_W'(scaled_load);
    end
  end

endmodule
