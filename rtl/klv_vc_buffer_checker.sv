// Overflow, underflow and slot accounting checks for the VC buffer
module klv_vc_buffer_checker #(
    parameter  int DEPTH       = 16,
    parameter  int NUM_QUEUES  = 8,
    parameter  bit READ_BYPASS = 1'b1,
    localparam int QUEUE_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               store,
    input logic                               read_valid,
    input logic [   QUEUE_W-1:0]              read_queue,
    input logic [NUM_QUEUES-1:0]              front_valid,
    input logic [     DEPTH-1:0]              free_q,
    input logic [NUM_QUEUES-1:0][COUNT_W-1:0] count_q
);

  logic in_reset;
  int   held_total;
  int   slots_in_use;

  assign in_reset = !rst_n;

  always_comb begin
    held_total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_total += int'(count_q[q]);
    end
    slots_in_use = 0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      slots_in_use += int'(!free_q[slot]);
    end
  end

  no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) store |-> (free_q != '0))
  else $error("VC buffer write with no free slot (DEPTH %0d)", DEPTH);

  read_of_front :
  assert property (@(posedge clk) disable iff (in_reset) read_valid |-> front_valid[read_queue])
  else $error("VC buffer read of empty queue %0d", read_queue);

  read_of_stored_front :
  assert property (@(posedge clk) disable iff (in_reset)
      (read_valid && !READ_BYPASS) |-> (count_q[read_queue] != '0))
  else $error("VC buffer read of queue %0d in its write cycle without READ_BYPASS", read_queue);

  held_in_range :
  assert property (@(posedge clk) disable iff (in_reset) held_total <= DEPTH)
  else $error("VC buffer holds %0d flits in %0d slots", held_total, DEPTH);

  slots_match_counts :
  assert property (@(posedge clk) disable iff (in_reset) slots_in_use == held_total)
  else $error("VC buffer uses %0d slots for %0d flits", slots_in_use, held_total);

  // Corner cases reached
  buffer_full :
  cover property (@(posedge clk) disable iff (in_reset) free_q == '0);

endmodule

bind klv_vc_buffer klv_vc_buffer_checker #(
    .DEPTH      (DEPTH),
    .NUM_QUEUES (NUM_QUEUES),
    .READ_BYPASS(READ_BYPASS)
) u_vc_buffer_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .store      (store),
    .read_valid (read_valid),
    .read_queue (read_queue),
    .front_valid(front_valid),
    .free_q     (free_q),
    .count_q    (count_q)
);
