// Input buffer list and free-slot checks
module klv_input_buffer_checker
  import klv_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               front_buffer_valid,
    input logic                               front_buffer_trunc_valid,
    input logic                               store,
    input logic                               pop,
    input logic [    LIST_W-1:0]              pop_list,
    input logic                               bypass,
    input logic [    LIST_W-1:0]              write_list,
    input logic [ NUM_LISTS-1:0]              list_valid,
    input logic                               reading,
    input logic                               freed_valid,
    input logic [IBUF_CNT_W-1:0]              free_count,
    input logic [IBUF_CNT_W-1:0]              fill,
    input logic                               mark_apply,
    input logic [ TILE_COLS-1:0][NUM_VCS-1:0] error_tail
);

  localparam int HELD_W = IBUF_CNT_W + 1;

  // A net of its own keeps Verilator from seeing rst_n as both a synchronous
  // and an asynchronous reset
  logic in_reset;

  assign in_reset = !rst_n;

  logic [HELD_W-1:0] held_q;

  // Reference counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (flush) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(store) - HELD_W'(pop);
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    logic [HELD_W-1:0] count_q;
    logic              store_here;
    logic              pop_here;

    assign store_here = store && (write_list == LIST_W'(l));
    assign pop_here   = pop && (pop_list == LIST_W'(l));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (flush) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + HELD_W'(store_here) - HELD_W'(pop_here);
      end
    end

    valid_tracks_count :
    assert property (@(posedge clk) disable iff (in_reset) list_valid[l] == (count_q != '0))
    else $error("input buffer list %0d valid %b with %0d flits", l, list_valid[l], count_q);
  end

  // Picks
  no_pop_of_empty_list :
  assert property (@(posedge clk) disable iff (in_reset) pop |-> list_valid[pop_list])
  else $error("input buffer pop of empty list %0d", pop_list);

  no_pop_with_bypass :
  assert property (@(posedge clk) disable iff (in_reset) !(pop && bypass))
  else $error("input buffer pop and bypass in one cycle");

  bypass_only_into_empty_list :
  assert property (@(posedge clk) disable iff (in_reset)
      bypass |-> front_buffer_valid && !list_valid[write_list])
  else $error("input buffer bypass into list %0d that is not empty", write_list);

  // Free slots
  store_has_free_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      store |-> freed_valid || (free_count != '0) || (int'(fill) < IBUF_DEPTH))
  else $error("input buffer write with no free slot");

  free_plus_held_is_depth :
  assert property (@(posedge clk) disable iff (in_reset)
      int'(free_count) + IBUF_DEPTH - int'(fill) + int'(reading) + int'(freed_valid) + int'(held_q)
      == IBUF_DEPTH)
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

  error_tail_only_with_truncation :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      error_tail
  ) && ((error_tail == '0) || front_buffer_trunc_valid))
  else $error("input buffer error tail %b without one truncation", error_tail);

endmodule

bind klv_input_buffer klv_input_buffer_checker u_input_buffer_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flush                   (fault_input_flush),
    .front_buffer_valid      (front_buffer_valid),
    .front_buffer_trunc_valid(front_buffer_trunc_valid),
    .store                   (store),
    .pop                     (arbiter_buffer_pop),
    .pop_list                (arbiter_buffer_pop_list),
    .bypass                  (arbiter_buffer_bypass),
    .write_list              (write_list),
    .list_valid              (list_valid_q),
    .reading                 (address_valid_q),
    .freed_valid             (freed_valid_q),
    .free_count              (free_count_q),
    .fill                    (fill_q),
    .mark_apply              (mark_apply),
    .error_tail              (buffer_arbiter_error_tail)
);
