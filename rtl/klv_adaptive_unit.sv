// Adaptive decision unit of one input
//
// We take the UGAL decision of every eligible head as it is enqueued. The
// compare runs on the route unit's stage 4 result with the estimates of that
// cycle and is registered beside the buffer write, so the flit that the front
// writes in the next cycle passes through here and reaches the buffer with its
// final port, VC and header. The route of the last head per arrival VC is kept
// for the body flits behind it.
module klv_adaptive_unit
  import klv_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the bias is used here
    input cfg_global_t                             cfg_global,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate,

    // Route result of the head written in the next cycle
    input vc_t         route_front_vc_s4,
    input adapt_side_t route_front_side_s4,

    // Buffer write, before and after the decision
    input  logic      front_buffer_valid,
    input  int_flit_t front_buffer_flit,
    output int_flit_t adaptive_buffer_flit,

    output logic nonminimal_event
);

  function automatic int_flit_t apply_route(input int_flit_t flit, input adapt_route_t route);
    int_flit_t result;
    result = flit;
    result.out_port = route.port;
    result.out_vc = route.vc;
    if (flit.head) begin
      result.data = flit_set_route(flit.data, route.nonminimal, route.inter_group);
    end
    return result;
  endfunction

  // Compare for the head written in the next cycle
  logic         write_take;
  adapt_route_t write_route;
  logic         write_take_q;
  adapt_route_t write_route_q;

  klv_ugal_decide u_write_decide (
      .side           (route_front_side_s4),
      .mclass         (vc_mclass(route_front_vc_s4)),
      .cong_estimate  (cong_estimate),
      .ugal_bias      (cfg_global.ugal_bias),
      .take_nonminimal(write_take),
      .route          (write_route)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_take_q  <= 1'b0;
      write_route_q <= '0;
    end else begin
      write_take_q  <= write_take;
      write_route_q <= write_route;
    end
  end

  // Route of the open packet per arrival VC
  logic         [NUM_VCS-1:0] packet_take_q;
  adapt_route_t [NUM_VCS-1:0] packet_route_q;
  logic                       head_write;

  assign head_write = front_buffer_valid && front_buffer_flit.head;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_packet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        packet_take_q[vc]  <= 1'b0;
        packet_route_q[vc] <= '0;
      end else if (head_write && (front_buffer_flit.vc == vc_t'(vc))) begin
        packet_take_q[vc]  <= write_take_q;
        packet_route_q[vc] <= write_route_q;
      end
    end
  end

  // Rewrite on the way into the buffer
  logic         apply;
  adapt_route_t route;

  always_comb begin
    if (front_buffer_flit.head) begin
      apply = write_take_q;
      route = write_route_q;
    end else begin
      apply = packet_take_q[front_buffer_flit.vc];
      route = packet_route_q[front_buffer_flit.vc];
    end
  end

  assign adaptive_buffer_flit = apply ? apply_route(front_buffer_flit, route) : front_buffer_flit;

  // One pulse per head queued non-minimally
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonminimal_event <= 1'b0;
    end else begin
      nonminimal_event <= head_write && write_take_q;
    end
  end

endmodule
