// Row-bus arbiter credit, lock and row-bus checks
module klv_rowbus_arbiter_checker
  import klv_pkg::*;
(
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            flush,
    input logic      [      NUM_LISTS-1:0]                                 escalated,
    input logic      [      TILE_COLS-1:0][   NUM_VCS-1:0][RBUF_CNT_W-1:0] occupancy,
    input logic      [      TILE_COLS-1:0][RBUF_CNT_W-1:0]                 shared,
    input logic      [      TILE_COLS-1:0][   NUM_VCS-1:0]                 credit,
    input logic      [      TILE_COLS-1:0][   NUM_VCS-1:0]                 blocked,
    input logic      [      TILE_COLS-1:0][   NUM_VCS-1:0]                 send,
    input logic                                                            grant_valid,
    input logic      [NUM_INPUT_PAIRS-1:0]                                 grant,
    input logic                                                            pick_ram,
    input logic                                                            pick_bypass,
    input logic                                                            pick_error_tail,
    /* verilator lint_off UNUSEDSIGNAL */  // the class bits
    input logic      [         LIST_W-1:0]                                 pop_list,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_INPUT_PAIRS-1:0]                                 request_tail,
    /* verilator lint_off UNUSEDSIGNAL */  // cover points of the coverage build
    input logic      [      NUM_LISTS-1:0]                                 list_valid,
    input logic      [NUM_INPUT_PAIRS-1:0]                                 credit_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_INPUT_PAIRS-1:0]                                 lock_valid,
    input sclass_t   [NUM_INPUT_PAIRS-1:0]                                 lock_class,
    input logic      [NUM_INPUT_PAIRS-1:0]                                 error_tail_pending,
    input logic      [NUM_INPUT_PAIRS-1:0]                                 error_tail_request,
    input logic                                                            staged_valid,
    input logic                                                            staged_early,
    input logic                                                            pick_early,
    input logic                                                            read_stage_valid,
    input logic                                                            read_valid,
    input logic                                                            rowbus_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only framing, VC and port are checked
    input int_flit_t                                                       rowbus_flit
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;

  // A net of its own keeps Verilator from seeing rst_n as both a synchronous
  // and an asynchronous reset
  logic in_reset;

  assign in_reset = !rst_n;

  // Row buffer occupancy and the sharing rule
  for (genvar column = 0; column < TILE_COLS; column++) begin : g_column
    int total;
    int shared_sum;

    always_comb begin
      total = 0;
      shared_sum = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        total += int'(occupancy[column][vc]);
        if (occupancy[column][vc] != '0) begin
          shared_sum += int'(occupancy[column][vc]) - 1;
        end
      end
    end

    occupancy_within_depth :
    assert property (@(posedge clk) disable iff (in_reset) total <= RBUF_DEPTH)
    else $error("row buffer %0d holds %0d flits", column, total);

    shared_count_matches :
    assert property (@(posedge clk) disable iff (in_reset) int'(shared[column]) == shared_sum)
    else
      $error(
          "row buffer %0d shared count %0d, occupancy says %0d", column, shared[column], shared_sum
      );

    shared_within_pool :
    assert property (@(posedge clk) disable iff (in_reset) shared_sum <= SHARED_SLOTS)
    else $error("row buffer %0d uses %0d shared slots", column, shared_sum);

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      no_credit_underflow :
      assert property (@(posedge clk) disable iff (in_reset)
          credit[column][vc] |-> occupancy[column][vc] != '0)
      else $error("row buffer %0d VC %0d credit with nothing sent", column, vc);

      // A credit that landed this cycle has returned its slot already
      blocked_vc_takes_no_shared_slot :
      assert property (@(posedge clk) disable iff (in_reset)
          send[column][vc] && (int'(occupancy[column][vc]) > int'(credit[column][vc]))
          |-> !blocked[column][vc])
      else $error("row buffer %0d VC %0d is blocked and took a shared slot", column, vc);
    end
  end

  // Pair locks
  logic [INPUT_PAIR_W-1:0] rowbus_pair;

  assign rowbus_pair = {rowbus_flit.out_port[COL_W-1:0], rowbus_flit.vc};

  for (genvar p = 0; p < NUM_INPUT_PAIRS; p++) begin : g_lock
    logic  open_q;
    port_t port_q;
    logic  tail_picked_q;

    lock_keeps_owner :
    assert property (@(posedge clk) disable iff (in_reset)
        grant[p] && pick_ram && lock_valid[p] |-> pop_list[SCLASS_W-1:0] == lock_class[p])
    else
      $error(
          "pair %0d picked from class %0d while class %0d holds it",
          p,
          pop_list[SCLASS_W-1:0],
          lock_class[p]
      );

    error_tail_only_for_open_packet :
    assert property (@(posedge clk) disable iff (in_reset)
        error_tail_request[p] |-> error_tail_pending[p] && lock_valid[p])
    else $error("error tail request on pair %0d with no open packet", p);

    // Packets on the row bus, head to tail per pair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        port_q <= '0;
      end else if (rowbus_valid && (rowbus_pair == INPUT_PAIR_W'(p))) begin
        open_q <= !rowbus_flit.tail;
        if (rowbus_flit.head) begin
          port_q <= rowbus_flit.out_port;
        end
      end
    end

    rowbus_head_on_closed_pair :
    assert property (@(posedge clk) disable iff (in_reset)
        rowbus_valid && (rowbus_pair == INPUT_PAIR_W'(p)) |-> rowbus_flit.head != open_q)
    else $error("row bus pair %0d: head %b while a packet open is %b", p, rowbus_flit.head, open_q);

    rowbus_packet_keeps_port :
    assert property (@(posedge clk) disable iff (in_reset)
        rowbus_valid && (rowbus_pair == INPUT_PAIR_W'(p)) && !rowbus_flit.head
        |-> rowbus_flit.out_port == port_q)
    else
      $error(
          "row bus pair %0d: flit to port %0d inside a packet to port %0d",
          p,
          rowbus_flit.out_port,
          port_q
      );

    // The next head of a pair in the cycle after its tail
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_picked_q <= 1'b0;
      end else begin
        tail_picked_q <= grant[p] && request_tail[p] && !error_tail_request[p];
      end
    end

    pair_head_follows_tail :
    cover property (@(posedge clk) disable iff (in_reset) tail_picked_q && grant[p] && !lock_valid[p]);
  end

  // One flit per cycle
  one_pick_kind :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {pick_ram, pick_bypass, pick_error_tail}
  ) && (grant_valid == (pick_ram || pick_bypass || pick_error_tail)))
  else $error("row-bus pick kinds %b%b%b", pick_ram, pick_bypass, pick_error_tail);

  one_row_buffer_per_pick :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      send
  ) && ((send != '0) == grant_valid) && (send == grant))
  else $error("row-bus pick sends to %b", send);

  one_flit_per_edge :
  assert property (@(posedge clk) disable iff (in_reset)
      !(pick_bypass && (staged_valid || read_stage_valid)))
  else $error("row-bus bypass overtakes or collides with a pick in flight");

  read_follows_pick :
  assert property (@(posedge clk) disable iff (in_reset) ##2 read_valid
      == ($past(pick_ram && !pick_early, 2) || $past(pick_early)))
  else $error("input buffer read data %b without a RAM pick", read_valid);

  staged_covers_read :
  assert property (@(posedge clk) disable iff (in_reset)
      read_valid |-> read_stage_valid || (staged_valid && staged_early))
  else $error("input buffer read data outside a staged pick");

  // Corner cases reached
  flush_with_flits_in_row_buffers :
  cover property (@(posedge clk) disable iff (in_reset) flush && (occupancy != '0));

  queue_escalated :
  cover property (@(posedge clk) disable iff (in_reset) $rose(|escalated));

  error_tail_on_row_bus :
  cover property (@(posedge clk) disable iff (in_reset) grant_valid && pick_error_tail);

  blocked_vc_in_row_buffer :
  cover property (@(posedge clk) disable iff (in_reset) (blocked & send) != '0);

`ifdef KLV_COVERAGE
  // Column queues
  logic [NUM_INPUT_PAIRS-1:0] pair_queued;
  logic [      TILE_COLS-1:0] column_stalled;
  logic [      TILE_COLS-1:0] column_sent;
  logic [NUM_INPUT_PAIRS-1:0] tail_sent_q;
  logic [NUM_INPUT_PAIRS-1:0] tail_sent;

  for (genvar p = 0; p < NUM_INPUT_PAIRS; p++) begin : g_queued
    assign pair_queued[p] = |list_valid[p*NUM_SCLASSES+:NUM_SCLASSES];
    assign tail_sent[p] = send[p/NUM_VCS][p%NUM_VCS] && request_tail[p] && pick_ram;
  end

  for (genvar column = 0; column < TILE_COLS; column++) begin : g_column_cover
    assign column_stalled[column] = |(pair_queued[column*NUM_VCS+:NUM_VCS]
                                      & ~credit_ok[column*NUM_VCS+:NUM_VCS]);
    assign column_sent[column] = |send[column];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_sent_q <= '0;
    end else begin
      tail_sent_q <= tail_sent;
    end
  end

  // A (column, VC) with packets queued and no row-buffer credit while a
  // flit of another column leaves
  stalled_column_passed_by_other_column :
  cover property (@(posedge clk) disable iff (in_reset)
      (column_stalled != '0) && ((column_sent & ~column_stalled) != '0));

  // A pair sends a queued tail and, in the next cycle, the queued head that
  // its packet pick chose while the tail streamed
  pair_lock_passes_tail_to_queued_head :
  cover property (@(posedge clk) disable iff (in_reset)
      ((tail_sent_q & grant & ~lock_valid) != '0) && pick_ram);
`endif

endmodule

bind klv_rowbus_arbiter klv_rowbus_arbiter_checker u_rowbus_arbiter_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (fault_input_flush),
    .escalated         (escalated),
    .occupancy         (occupancy_q),
    .shared            (shared_q),
    .credit            (credit_q),
    .blocked           (blocked_q),
    .send              (send),
    .grant_valid       (charge_valid),
    .grant             (send),
    .pick_ram          (pick_ram),
    .pick_bypass       (pick_bypass),
    .pick_error_tail   (pick_error_tail),
    .pop_list          (arbiter_buffer_pop_list),
    .request_tail      (request_tail),
    .list_valid        (buffer_arbiter_list_valid),
    .credit_ok         (credit_ok),
    .lock_valid        (lock_valid_q),
    .lock_class        (lock_class_q),
    .error_tail_pending(error_tail_q),
    .error_tail_request(error_tail_request),
    .staged_valid      (staged_valid_q),
    .staged_early      (staged_early_q),
    .pick_early        (pick_early),
    .read_stage_valid  (read_stage_valid_q),
    .read_valid        (buffer_arbiter_read_valid),
    .rowbus_valid      (rowbus_valid_q),
    .rowbus_flit       (rowbus_flit_q)
);
