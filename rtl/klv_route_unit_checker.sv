// Route unit latency and result checks
module klv_route_unit_checker
  import klv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        front_route_valid_s2,
    /* verilator lint_off UNUSEDSIGNAL */  // only the message class is checked
    input header_t     front_route_header_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input vc_t         front_route_vc_s2,
    input logic        route_front_valid_s4,
    input port_t       route_front_port_s4,
    input vc_t         route_front_vc_s4,
    input logic        route_front_drop_s4,
    input reason_e     route_front_reason_s4,
    /* verilator lint_off UNUSEDSIGNAL */  // the candidate is checked downstream
    input adapt_side_t route_front_side_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        active_bank
);

  // A separate net keeps Verilator from flagging rst_n as both a synchronous
  // and an asynchronous reset of the unit.
  logic in_reset;

  assign in_reset = !rst_n;

  result_two_cycles_after_request :
  assert property (@(posedge clk) disable iff (in_reset) route_front_valid_s4 == $past(
      front_route_valid_s2, 2
  ))
  else
    $error(
        "route result valid %b, request two cycles before %b",
        route_front_valid_s4,
        $past(
            front_route_valid_s2, 2
        )
    );

  result_known :
  assert property (@(posedge clk) disable iff (in_reset) route_front_valid_s4 |-> !$isunknown(
      {route_front_drop_s4, route_front_reason_s4}
  ))
  else $error("route result has unknown drop or reason");

  drop_reason_is_routing :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && route_front_drop_s4 |->
      route_front_reason_s4 inside {REASON_UNROUTABLE, REASON_ROUTE_ERROR, REASON_ORDERED_DEAD})
  else $error("route drop with reason %0d", route_front_reason_s4);

  routed_result_known :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && !route_front_drop_s4 |->
      !$isunknown(
      {route_front_port_s4, route_front_vc_s4}
  ))
  else $error("routed packet has an unknown port or VC");

  level_never_decreases :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && !route_front_drop_s4 |->
      vc_level(
      route_front_vc_s4
  ) >= $past(
      vc_level(front_route_vc_s2), 2
  ))
  else
    $error(
        "output level %0d below arrival level %0d",
        vc_level(
            route_front_vc_s4
        ),
        $past(
            vc_level(front_route_vc_s2), 2
        )
    );

  message_class_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && !route_front_drop_s4 |->
      vc_mclass(
      route_front_vc_s4
  ) == $past(
      front_route_header_s2.mclass, 2
  ))
  else $error("output VC %0d changes the message class", route_front_vc_s4);

  candidates_only_for_routed :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && (route_front_side_s4.kind != ADAPT_NONE) |->
      !route_front_drop_s4 && (route_front_side_s4.min_port == route_front_port_s4))
  else $error("adaptive candidates on a dropped head or off its minimal port");

  // Corner cases reached
  bank_swap_during_lookup :
  cover property (@(posedge clk) disable iff (in_reset) $changed(
      active_bank
  ) && (front_route_valid_s2 || $past(
      front_route_valid_s2
  ) || route_front_valid_s4));

  route_error_drop :
  cover property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && route_front_drop_s4 && (route_front_reason_s4 == REASON_ROUTE_ERROR));

  unroutable_drop :
  cover property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && route_front_drop_s4 && (route_front_reason_s4 == REASON_UNROUTABLE));

  ordered_dead_drop :
  cover property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && route_front_drop_s4 && (route_front_reason_s4 == REASON_ORDERED_DEAD));

  progressive_candidate :
  cover property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 && !route_front_drop_s4 &&
      (route_front_side_s4.kind == ADAPT_PROGRESSIVE));

endmodule

bind klv_route_unit klv_route_unit_checker u_route_unit_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .front_route_valid_s2 (front_route_valid_s2),
    .front_route_header_s2(front_route_header_s2),
    .front_route_vc_s2    (front_route_vc_s2),
    .route_front_valid_s4 (route_front_valid_s4),
    .route_front_port_s4  (route_front_port_s4),
    .route_front_vc_s4    (route_front_vc_s4),
    .route_front_drop_s4  (route_front_drop_s4),
    .route_front_reason_s4(route_front_reason_s4),
    .route_front_side_s4  (route_front_side_s4),
    .active_bank          (cfg_global.active_bank)
);
