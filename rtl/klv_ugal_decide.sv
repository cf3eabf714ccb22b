// UGAL compare of one head: minimal against the held non-minimal candidate
//
// We weigh each candidate's congestion estimate by the hops left on its path
// (2 or 3 minimal, 4 or 5 non-minimal, by the role of the first hop) and send
// the packet non-minimally when the minimal side is strictly heavier than the
// non-minimal side plus the bias. The roles come with the candidates from the
// route unit. Purely combinational, callers register it.
module klv_ugal_decide
  import klv_pkg::*;
(
    input  adapt_side_t                              side,
    input  logic                                     mclass,
    input  logic         [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate,
    input  logic         [   BIAS_W-1:0]             ugal_bias,
    output logic                                     take_nonminimal,
    output adapt_route_t                             route
);

  localparam int WEIGHT_MIN_W = CONG_W + 2;
  localparam int WEIGHT_NM_W = CONG_W + 4;

  logic   [      CONG_W-1:0] load_min;
  logic   [      CONG_W-1:0] load_nm;
  logic                      min_global;
  logic                      nm_global;
  logic   [WEIGHT_MIN_W-1:0] weight_min;
  logic   [ WEIGHT_NM_W-1:0] weight_nm;
  level_t                    level_nm;

  assign load_min = cong_estimate[side.min_port];
  assign load_nm = cong_estimate[side.nm_port];
  assign min_global = side.min_global;
  assign nm_global = side.nm_global;

  // 2q or 3q against 4q or 5q plus bias
  assign weight_min = (WEIGHT_MIN_W'(load_min) << 1) + (min_global ? '0 : WEIGHT_MIN_W'(load_min));
  assign weight_nm  = (WEIGHT_NM_W'(load_nm) << 2) + (nm_global ? '0 : WEIGHT_NM_W'(load_nm)) +
      WEIGHT_NM_W'(ugal_bias);

  assign take_nonminimal = (side.kind != ADAPT_NONE) && (WEIGHT_NM_W'(weight_min) > weight_nm);

  // Level 0 only for a local first hop out of the source router
  assign level_nm = ((side.kind == ADAPT_SOURCE) && !nm_global) ? level_t'(0) : level_t'(1);

  assign route = '{
          port: side.nm_port,
          vc: vc_encode(mclass, level_nm),
          nonminimal: 1'b1,
          inter_group: side.inter_group
      };

endmodule
