// Adaptive decision unit checks
module klv_adaptive_unit_checker
  import klv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      front_buffer_valid,
    input int_flit_t front_buffer_flit,
    input int_flit_t adaptive_buffer_flit,
    input logic      write_take_q,
    input logic      nonminimal_event
);

  logic in_reset;

  assign in_reset = !rst_n;

  head_rewritten :
  assert property (@(posedge clk) disable iff (in_reset)
      front_buffer_valid && front_buffer_flit.head && write_take_q
      |-> flit_header(
      adaptive_buffer_flit.data
  ).nonminimal)
  else $error("non-minimal head enqueued without its header rewrite");

  framing_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      front_buffer_valid |-> (adaptive_buffer_flit.head == front_buffer_flit.head)
          && (adaptive_buffer_flit.tail == front_buffer_flit.tail)
          && (adaptive_buffer_flit.vc == front_buffer_flit.vc)
          && (adaptive_buffer_flit.sclass == front_buffer_flit.sclass))
  else $error("adaptive unit changed the framing of a flit");

  minimal_head_untouched :
  assert property (@(posedge clk) disable iff (in_reset)
      front_buffer_valid && front_buffer_flit.head && !write_take_q
      |-> adaptive_buffer_flit == front_buffer_flit)
  else $error("adaptive unit changed a head that stays minimal");

  // Corner cases reached
  nonminimal_decision :
  cover property (@(posedge clk) disable iff (in_reset) nonminimal_event);

  nonminimal_body_rewritten :
  cover property (@(posedge clk) disable iff (in_reset)
      front_buffer_valid && !front_buffer_flit.head
      && (adaptive_buffer_flit.out_port != front_buffer_flit.out_port));

endmodule

bind klv_adaptive_unit klv_adaptive_unit_checker u_adaptive_unit_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .front_buffer_valid  (front_buffer_valid),
    .front_buffer_flit   (front_buffer_flit),
    .adaptive_buffer_flit(adaptive_buffer_flit),
    .write_take_q        (write_take_q),
    .nonminimal_event    (nonminimal_event)
);
