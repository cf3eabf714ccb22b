// Adaptive decision unit of one input
//
// We sit between the input buffer's queue fronts and the row-bus arbiter and
// give each eligible head a UGAL decision when it reaches the front of its
// queue. A head written into an empty queue takes the decision made in the
// cycle before its write, so the bypass keeps its timing. A head that reaches
// the front behind other packets is held back from the arbiter until one
// shared compare has decided it, which takes one cycle when no other queue
// waits. Each queue keeps the decision of its front packet, and every flit of
// a packet that goes non-minimal leaves with that route; the head also gets
// its header rewritten.
module klv_adaptive_unit
  import klv_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only roles and the bias are used here
    input cfg_global_t                             cfg_global,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate,

    // Route result of the head written in the next cycle
    input vc_t         route_front_vc_s4,
    input adapt_side_t route_front_side_s4,

    // Buffer write, and the candidates stored with it
    input  logic        front_buffer_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the queue and head bits
    input  int_flit_t   front_buffer_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output adapt_side_t adaptive_buffer_side,

    // Queue fronts from the buffer
    input logic        [NUM_QUEUES-1:0]            buffer_adaptive_front_valid,
    input logic        [NUM_QUEUES-1:0]            buffer_adaptive_front_head,
    input logic        [NUM_QUEUES-1:0][COL_W-1:0] buffer_adaptive_front_column,
    input adapt_side_t [NUM_QUEUES-1:0]            buffer_adaptive_front_side,
    input logic                                    buffer_adaptive_bypass_valid,
    input int_flit_t                               buffer_adaptive_bypass_flit,
    input int_flit_t                               buffer_adaptive_read_flit,

    // Queue fronts to the arbiter
    output logic      [NUM_QUEUES-1:0]            adaptive_arbiter_front_valid,
    output logic      [NUM_QUEUES-1:0][COL_W-1:0] adaptive_arbiter_front_column,
    output int_flit_t                             adaptive_arbiter_bypass_flit,
    output int_flit_t                             adaptive_arbiter_read_flit,

    // Picks from the arbiter
    input logic [NUM_QUEUES-1:0] arbiter_buffer_pop,
    input logic                  arbiter_buffer_bypass,

    output logic nonminimal_event
);

  typedef logic [COL_W-1:0] column_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the row bits
  function automatic column_t port_column(input port_t port);
    return column_t'(port);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Decision for the head written in the next cycle
  logic         write_take;
  adapt_route_t write_route;
  logic         write_take_q;
  adapt_route_t write_route_q;

  klv_ugal_decide u_write_decide (
      .side           (route_front_side_s4),
      .mclass         (vc_mclass(route_front_vc_s4)),
      .cong_estimate  (cong_estimate),
      .port_role      (cfg_global.port_role),
      .ugal_bias      (cfg_global.ugal_bias),
      .take_nonminimal(write_take),
      .route          (write_route)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_take_q <= 1'b0;
      write_route_q <= '0;
      adaptive_buffer_side <= '0;
    end else begin
      write_take_q <= write_take;
      write_route_q <= write_route;
      adaptive_buffer_side <= route_front_side_s4;
    end
  end

  // Heads waiting at a queue front for their decision
  logic         [NUM_QUEUES-1:0] decided_q;
  logic         [NUM_QUEUES-1:0] take_q;
  adapt_route_t [NUM_QUEUES-1:0] route_q;

  logic         [NUM_QUEUES-1:0] eligible;
  logic         [NUM_QUEUES-1:0] waiting;
  logic         [NUM_QUEUES-1:0] apply_now;
  logic         [NUM_QUEUES-1:0] decide_grant;
  logic                          decide_valid;
  logic         [   QUEUE_W-1:0] decide_queue;
  adapt_side_t                   decide_side;
  logic                          front_take;
  adapt_route_t                  front_route;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_front
    assign eligible[q] = buffer_adaptive_front_head[q] &&
        (buffer_adaptive_front_side[q].kind != ADAPT_NONE);
    assign waiting[q] = buffer_adaptive_front_valid[q] && eligible[q] && !decided_q[q];
    assign apply_now[q] = take_q[q] && (!buffer_adaptive_front_head[q] || eligible[q]);

    assign adaptive_arbiter_front_valid[q] = buffer_adaptive_front_valid[q] && !waiting[q];
    assign adaptive_arbiter_front_column[q] = apply_now[q] ? port_column(
        route_q[q].port
    ) : buffer_adaptive_front_column[q];
  end

  klv_rr_arbiter #(
      .N(NUM_QUEUES)
  ) u_decide_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (waiting),
      .advance    (decide_valid),
      .grant      (decide_grant),
      .grant_valid(decide_valid),
      .grant_index(decide_queue)
  );

  always_comb begin
    decide_side = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (decide_grant[q]) begin
        decide_side = decide_side | buffer_adaptive_front_side[q];
      end
    end
  end

  klv_ugal_decide u_front_decide (
      .side           (decide_side),
      .mclass         (vc_mclass(vc_t'(decide_queue >> SCLASS_W))),
      .cong_estimate  (cong_estimate),
      .port_role      (cfg_global.port_role),
      .ugal_bias      (cfg_global.ugal_bias),
      .take_nonminimal(front_take),
      .route          (front_route)
  );

  // Per-queue decision state
  logic [QUEUE_W-1:0] write_queue;
  logic               write_to_empty;
  logic               head_bypassed;

  assign write_queue = {front_buffer_flit.vc, front_buffer_flit.sclass};
  assign write_to_empty = front_buffer_valid && front_buffer_flit.head &&
      buffer_adaptive_bypass_valid;
  assign head_bypassed = arbiter_buffer_bypass && buffer_adaptive_bypass_flit.head;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_state
    logic write_here;
    logic head_pop;

    assign write_here = write_to_empty && (write_queue == QUEUE_W'(q));
    assign head_pop   = arbiter_buffer_pop[q] && buffer_adaptive_front_head[q];

    // A queue that empties forgets its decision, so a flush cannot leave one
    // behind for the next head
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decided_q[q] <= 1'b0;
        take_q[q] <= 1'b0;
        route_q[q] <= '0;
      end else if (decide_grant[q]) begin
        decided_q[q] <= 1'b1;
        take_q[q] <= front_take;
        route_q[q] <= front_route;
      end else if (write_here) begin
        decided_q[q] <= !head_bypassed;
        take_q[q] <= write_take_q;
        route_q[q] <= write_route_q;
      end else if (head_pop) begin
        decided_q[q] <= 1'b0;
        take_q[q] <= take_q[q] && eligible[q];
      end else if (!buffer_adaptive_front_valid[q]) begin
        decided_q[q] <= 1'b0;
      end
    end
  end

  // Bypass flit, decided in the cycle before its write
  logic         bypass_apply;
  adapt_route_t bypass_route;

  always_comb begin
    if (buffer_adaptive_bypass_flit.head) begin
      bypass_apply = write_take_q;
      bypass_route = write_route_q;
    end else begin
      bypass_apply = take_q[write_queue];
      bypass_route = route_q[write_queue];
    end
  end

  assign adaptive_arbiter_bypass_flit = bypass_apply ? apply_route(
      buffer_adaptive_bypass_flit, bypass_route
  ) : buffer_adaptive_bypass_flit;

  // Flit read from the RAM, with the decision of its queue at the pop
  logic         read_apply_q;
  adapt_route_t read_route_q;
  logic         pop_apply;
  adapt_route_t pop_route;
  logic         pop_head_nonminimal;

  always_comb begin
    pop_apply = 1'b0;
    pop_route = '0;
    pop_head_nonminimal = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (arbiter_buffer_pop[q]) begin
        pop_apply = pop_apply | apply_now[q];
        pop_route = pop_route | route_q[q];
        pop_head_nonminimal = pop_head_nonminimal | (apply_now[q] && buffer_adaptive_front_head[q]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_apply_q <= 1'b0;
      read_route_q <= '0;
    end else if (|arbiter_buffer_pop) begin
      read_apply_q <= pop_apply;
      read_route_q <= pop_route;
    end
  end

  assign adaptive_arbiter_read_flit = read_apply_q ? apply_route(
      buffer_adaptive_read_flit, read_route_q
  ) : buffer_adaptive_read_flit;

  // One pulse per packet this input sends non-minimally
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonminimal_event <= 1'b0;
    end else begin
      nonminimal_event <= pop_head_nonminimal || (head_bypassed && write_take_q);
    end
  end

endmodule
