// Input buffer list and free-slot checks
module klv_input_buffer_checker
  import klv_pkg::*;
#(
    localparam int PREFETCH = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                front_buffer_valid,
    input logic                                front_buffer_trunc_valid,
    input logic                                store,
    input logic [NUM_QUEUES-1:0]               pop,
    input logic                                bypass,
    input logic [   QUEUE_W-1:0]               write_queue,
    input logic [NUM_QUEUES-1:0][PREFETCH-1:0] entry_valid,
    input logic [NUM_QUEUES-1:0]               list_valid,
    input logic [NUM_QUEUES-1:0]               refill_hit,
    input logic                                freed_valid,
    input logic [IBUF_CNT_W-1:0]               free_count,
    input logic [IBUF_CNT_W-1:0]               fill,
    input logic                                mark_apply,
    input logic [   NUM_VCS-1:0]               error_tail
);

  localparam int HELD_W = IBUF_CNT_W + 1;

  // A net of its own keeps Verilator from seeing rst_n as both a synchronous
  // and an asynchronous reset
  logic in_reset;

  assign in_reset = !rst_n;

  logic [    HELD_W-1:0]             held_q;
  logic [NUM_QUEUES-1:0][HELD_W-1:0] queue_count_q;
  logic [NUM_QUEUES-1:0]             front_valid;

  // Reference counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (flush) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(store) - HELD_W'(pop != '0);
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic store_here;

    assign store_here = store && (write_queue == QUEUE_W'(q));
    assign front_valid[q] = entry_valid[q][0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_count_q[q] <= '0;
      end else if (flush) begin
        queue_count_q[q] <= '0;
      end else begin
        queue_count_q[q] <= queue_count_q[q] + HELD_W'(store_here) - HELD_W'(pop[q]);
      end
    end

    front_tracks_count :
    assert property (@(posedge clk) disable iff (in_reset)
        entry_valid[q][0] == (queue_count_q[q] != '0))
    else
      $error(
          "input buffer queue %0d front valid %b with %0d flits",
          q,
          entry_valid[q][0],
          queue_count_q[q]
      );

    entries_in_order :
    assert property (@(posedge clk) disable iff (in_reset) entry_valid[q][1] |-> entry_valid[q][0])
    else $error("input buffer queue %0d second entry without a first", q);

    list_behind_entries :
    assert property (@(posedge clk) disable iff (in_reset)
        list_valid[q] |-> entry_valid[q][1] || refill_hit[q])
    else $error("input buffer queue %0d has a list but no refill pending", q);

    refill_has_room :
    assert property (@(posedge clk) disable iff (in_reset) refill_hit[q] |-> !entry_valid[q][1])
    else $error("input buffer queue %0d refilled while both entries are full", q);
  end

  // Picks
  one_pop :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(pop) && !(bypass && pop != '0))
  else $error("input buffer pops %b with bypass %b", pop, bypass);

  no_pop_of_empty_queue :
  assert property (@(posedge clk) disable iff (in_reset) (pop & ~front_valid) == '0)
  else $error("input buffer pop %b of an empty queue", pop);

  bypass_only_into_empty_queue :
  assert property (@(posedge clk) disable iff (in_reset)
      bypass |-> front_buffer_valid && !entry_valid[write_queue][0])
  else $error("input buffer bypass into queue %0d that is not empty", write_queue);

  // Free slots
  store_has_free_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      store |-> freed_valid || (free_count != '0) || (int'(fill) < IBUF_DEPTH))
  else $error("input buffer write with no free slot");

  free_plus_held_is_depth :
  assert property (@(posedge clk) disable iff (in_reset)
      int'(free_count) + IBUF_DEPTH - int'(fill) + int'(freed_valid) + int'(held_q) == IBUF_DEPTH)
  else
    $error("input buffer free %0d, fill %0d and held %0d do not add up", free_count, fill, held_q);

  fill_in_range :
  assert property (@(posedge clk) disable iff (in_reset) int'(fill) <= IBUF_DEPTH)
  else $error("input buffer fill counter %0d above depth", fill);

  // Truncation
  one_truncation_outcome :
  assert property (@(posedge clk) disable iff (in_reset)
      front_buffer_trunc_valid |-> mark_apply != (error_tail != '0))
  else $error("input buffer truncation both marked and sent as an error tail");

endmodule

bind klv_input_buffer klv_input_buffer_checker u_input_buffer_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flush                   (fault_input_flush),
    .front_buffer_valid      (front_buffer_valid),
    .front_buffer_trunc_valid(front_buffer_trunc_valid),
    .store                   (store),
    .pop                     (arbiter_buffer_pop),
    .bypass                  (arbiter_buffer_bypass),
    .write_queue             (write_queue),
    .entry_valid             (entry_valid_q),
    .list_valid              (list_valid_q),
    .refill_hit              (refill_hit),
    .freed_valid             (freed_valid_q),
    .free_count              (free_count_q),
    .fill                    (fill_q),
    .mark_apply              (mark_apply),
    .error_tail              (buffer_arbiter_error_tail)
);
