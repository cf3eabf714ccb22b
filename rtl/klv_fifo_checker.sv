// FIFO handshake and occupancy checks
module klv_fifo_checker #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // A separate net keeps Verilator from flagging rst_n as used both
  // synchronously and asynchronously in the unit the checker is bound to.
  logic in_reset;

  assign in_reset = !rst_n;

  no_push_when_full :
  assert property (@(posedge clk) disable iff (in_reset) !(push && full))
  else $error("FIFO push while full (WIDTH %0d, DEPTH %0d)", WIDTH, DEPTH);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (in_reset) !(pop && empty))
  else $error("FIFO pop while empty (WIDTH %0d, DEPTH %0d)", WIDTH, DEPTH);

  count_in_range :
  assert property (@(posedge clk) disable iff (in_reset) int'(count) <= DEPTH)
  else $error("FIFO count %0d above depth %0d", count, DEPTH);

  flags_match_count :
  assert property (@(posedge clk) disable iff (in_reset)
      (full == (int'(count) == DEPTH)) && (empty == (count == '0)))
  else $error("FIFO flags full %b empty %b with count %0d", full, empty, count);

  // Previous cycle, for the occupancy step
  logic               history_valid_q;
  logic [COUNT_W-1:0] count_q;
  logic               push_q;
  logic               pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= 1'b0;
      count_q <= '0;
      push_q <= 1'b0;
      pop_q <= 1'b0;
    end else begin
      history_valid_q <= 1'b1;
      count_q <= count;
      push_q <= push;
      pop_q <= pop;
    end
  end

  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (in_reset)
      !history_valid_q || int'(count) == int'(count_q) + int'(push_q) - int'(pop_q))
  else $error("FIFO count %0d does not follow push and pop", count);

endmodule

bind klv_fifo klv_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
