// Input front write and route timing checks
module klv_input_front_checker
  import klv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_up,
    input logic                    flush,
    input logic                    rx_valid,
    input vc_t                     rx_vc,
    /* verilator lint_off UNUSEDSIGNAL */  // only the allotments are checked
    input cfg_port_t               cfg_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    slot_forward_s4,
    input logic                    slot_head_s4,
    input logic                    route_front_valid_s4,
    input logic                    front_buffer_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the checks need the framing bits and VC only
    input int_flit_t               front_buffer_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    front_buffer_trunc_valid,
    input vc_t                     front_buffer_trunc_vc,
    input logic      [NUM_VCS-1:0] buffer_front_release,
    input logic      [NUM_VCS-1:0] timer_fire,
    input logic      [NUM_VCS-1:0] end_fire,
    input logic                    head_good,
    input vc_t                     head_vc,
    input logic      [  LEN_W-1:0] head_length
);

  localparam int HELD_W = IBUF_CNT_W + 1;

  // A separate net keeps Verilator from flagging rst_n as both a synchronous
  // and an asynchronous reset of the unit.
  logic in_reset;

  assign in_reset = !rst_n;

  // Buffer contents as the buffer sees them, and the packets open in it
  logic [    NUM_VCS-1:0][HELD_W-1:0] held_q;
  logic [    NUM_VCS-1:0]             open_q;
  logic [    NUM_VCS-1:0]             write_vc;
  logic [    NUM_VCS-1:0]             truncate_vc;
  logic [HELD_W+VC_W-1:0]             held_total;

  always_comb begin
    held_total = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      write_vc[v] = front_buffer_valid && (front_buffer_flit.vc == vc_t'(v));
      truncate_vc[v] = front_buffer_trunc_valid && (front_buffer_trunc_vc == vc_t'(v));
      held_total = held_total + (HELD_W + VC_W)'(held_q[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      open_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        held_q[v] <= flush ? '0 :
            held_q[v] + HELD_W'(write_vc[v]) - HELD_W'(buffer_front_release[v]);
        if (write_vc[v]) begin
          open_q[v] <= !front_buffer_flit.tail;
        end else if (truncate_vc[v]) begin
          open_q[v] <= 1'b0;
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_buffer
    held_never_negative :
    assert property (@(posedge clk) disable iff (in_reset)
        buffer_front_release[v] |-> (held_q[v] != '0) || write_vc[v])
    else $error("VC %0d released a slot that it does not hold", v);

    truncate_only_open :
    assert property (@(posedge clk) disable iff (in_reset) truncate_vc[v] |-> open_q[v])
    else $error("truncation of VC %0d with no packet open", v);

    body_only_in_open_packet :
    assert property (@(posedge clk) disable iff (in_reset)
        write_vc[v] && !front_buffer_flit.head |-> open_q[v] && !truncate_vc[v])
    else $error("body flit written on VC %0d with no packet open", v);

    head_only_between_packets :
    assert property (@(posedge clk) disable iff (in_reset)
        write_vc[v] && front_buffer_flit.head |-> !open_q[v] || truncate_vc[v])
    else $error("head written on VC %0d inside an open packet", v);
  end

  buffer_never_overfull :
  assert property (@(posedge clk) disable iff (in_reset) int'(held_total) <= IBUF_DEPTH)
  else $error("input buffer holds %0d flits", held_total);

  // Fixed latency, so also one write per arriving flit at most
  write_four_cycles_after_arrival :
  assert property (@(posedge clk) disable iff (in_reset) front_buffer_valid |-> $past(
      rx_valid && link_up, 4
  ) && (front_buffer_flit.vc == $past(
      rx_vc, 4
  )))
  else $error("buffer write without the matching arrival four cycles before");

  route_result_meets_head :
  assert property (@(posedge clk) disable iff (in_reset)
      route_front_valid_s4 == (slot_forward_s4 && slot_head_s4))
  else $error("route result valid %b does not meet a head in stage 4", route_front_valid_s4);

  // Corner cases reached
  logic [NUM_VCS-1:0][ALLOT_W-1:0] allotment_q;

  // Same register as the one the grant rule compares against
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_q <= '0;
    end else begin
      allotment_q <= cfg_port.allotment;
    end
  end

  input_timeout_fires :
  cover property (@(posedge clk) disable iff (in_reset) timer_fire != '0);

  dead_link_ends_open_packet :
  cover property (@(posedge clk) disable iff (in_reset) end_fire != '0);

  longest_packet_on_two_flit_allotment :
  cover property (@(posedge clk) disable iff (in_reset)
      head_good && (int'(allotment_q[head_vc]) == 2) && (int'(head_length) == MAX_PKT_LEN));

`ifdef KLV_COVERAGE
  // A body flit written in the cycle after its head takes the head's route
  // from the per-VC route register. This takes the place of a pending list,
  // because no body flit reaches the buffer before its head's decision.
  logic head_written_q;
  vc_t  head_written_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_written_q    <= 1'b0;
      head_written_vc_q <= '0;
    end else begin
      head_written_q    <= front_buffer_valid && front_buffer_flit.head;
      head_written_vc_q <= front_buffer_flit.vc;
    end
  end

  body_takes_route_of_head_just_written :
  cover property (@(posedge clk) disable iff (in_reset)
      front_buffer_valid && !front_buffer_flit.head && head_written_q
      && (front_buffer_flit.vc == head_written_vc_q));
`endif

endmodule

bind klv_input_front klv_input_front_checker u_input_front_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .link_up                 (link_up),
    .flush                   (fault_input_flush),
    .rx_valid                (rx_valid),
    .rx_vc                   (rx_vc),
    .cfg_port                (cfg_port),
    .slot_forward_s4         (slot_s4.forward),
    .slot_head_s4            (slot_s4.head),
    .route_front_valid_s4    (route_front_valid_s4),
    .front_buffer_valid      (front_buffer_valid),
    .front_buffer_flit       (front_buffer_flit),
    .front_buffer_trunc_valid(front_buffer_trunc_valid),
    .front_buffer_trunc_vc   (front_buffer_trunc_vc),
    .buffer_front_release    (buffer_front_release),
    .timer_fire              (timer_fire),
    .end_fire                (end_fire),
    .head_good               (head_good),
    .head_vc                 (link_vc_s2),
    .head_length             (link_header.length)
);
