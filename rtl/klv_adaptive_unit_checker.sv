// Adaptive decision unit checks
module klv_adaptive_unit_checker
  import klv_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [NUM_QUEUES-1:0] waiting,
    input logic      [NUM_QUEUES-1:0] decide_grant,
    input logic      [NUM_QUEUES-1:0] arbiter_buffer_pop,
    input logic      [NUM_QUEUES-1:0] buffer_adaptive_front_valid,
    input logic      [NUM_QUEUES-1:0] adaptive_arbiter_front_valid,
    input logic                       buffer_adaptive_bypass_valid,
    input logic                       arbiter_buffer_bypass,
    /* verilator lint_off UNUSEDSIGNAL */  // only the header
    input int_flit_t                  adaptive_arbiter_bypass_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       write_take_q,
    input logic                       nonminimal_event
);

  localparam int WAIT_W = $clog2(NUM_QUEUES + 2);

  logic in_reset;

  assign in_reset = !rst_n;

  undecided_head_never_popped :
  assert property (@(posedge clk) disable iff (in_reset) (arbiter_buffer_pop & waiting) == '0)
  else $error("queue popped while its head waits for a decision");

  fronts_only_masked :
  assert property (@(posedge clk) disable iff (in_reset)
      (adaptive_arbiter_front_valid & ~buffer_adaptive_front_valid) == '0)
  else $error("adaptive unit shows a queue front that the buffer does not hold");

  grant_only_waiting :
  assert property (@(posedge clk) disable iff (in_reset) (decide_grant & ~waiting) == '0)
  else $error("decision granted to a queue that does not wait");

  bypassed_head_rewritten :
  assert property (@(posedge clk) disable iff (in_reset)
      arbiter_buffer_bypass && buffer_adaptive_bypass_valid && adaptive_arbiter_bypass_flit.head &&
      write_take_q |-> flit_header(
      adaptive_arbiter_bypass_flit.data
  ).nonminimal)
  else $error("non-minimal head bypassed without its header rewrite");

  // Every waiting head is decided within one round of the queues
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else begin
        wait_q <= waiting[q] ? wait_q + WAIT_W'(1) : '0;
      end
    end

    decided_within_round :
    assert property (@(posedge clk) disable iff (in_reset) int'(wait_q) <= NUM_QUEUES)
    else $error("queue %0d head waited %0d cycles for its decision", q, wait_q);
  end

  // Corner cases reached
  nonminimal_decision :
  cover property (@(posedge clk) disable iff (in_reset) nonminimal_event);

  nonminimal_decision_on_bypass :
  cover property (@(posedge clk) disable iff (in_reset) arbiter_buffer_bypass && write_take_q);

endmodule

bind klv_adaptive_unit klv_adaptive_unit_checker u_adaptive_unit_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .waiting                     (waiting),
    .decide_grant                (decide_grant),
    .arbiter_buffer_pop          (arbiter_buffer_pop),
    .buffer_adaptive_front_valid (buffer_adaptive_front_valid),
    .adaptive_arbiter_front_valid(adaptive_arbiter_front_valid),
    .buffer_adaptive_bypass_valid(buffer_adaptive_bypass_valid),
    .arbiter_buffer_bypass       (arbiter_buffer_bypass),
    .adaptive_arbiter_bypass_flit(adaptive_arbiter_bypass_flit),
    .write_take_q                (write_take_q),
    .nonminimal_event            (nonminimal_event)
);
