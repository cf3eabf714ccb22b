// UGAL compare result checks
module klv_ugal_decide_checker
  import klv_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // the minimal port is not checked here
    input adapt_side_t  side,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         take_nonminimal,
    input adapt_route_t route
);

  always_comb begin
    if (side.kind == ADAPT_NONE) begin
      no_decision_stays_minimal :
      assert (!take_nonminimal)
      else $error("head without candidates goes non-minimal");
    end
    if (take_nonminimal) begin
      route_is_candidate :
      assert (route.nonminimal && (route.port == side.nm_port) &&
              (route.inter_group == side.inter_group))
      else $error("non-minimal route %0d is not the held candidate %0d", route.port, side.nm_port);
    end
    if (side.kind == ADAPT_PROGRESSIVE) begin
      progressive_level_one :
      assert (vc_level(route.vc) == level_clamp(level_t'(1)))
      else $error("progressive switch leaves at level %0d", vc_level(route.vc));
    end
  end

endmodule

bind klv_ugal_decide klv_ugal_decide_checker u_ugal_decide_checker (
    .side           (side),
    .take_nonminimal(take_nonminimal),
    .route          (route)
);
