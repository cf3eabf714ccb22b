// Formal harness of the input buffer: tracked flits through the column-queue lists
//
// The harness plays the input front and the row-bus arbiter. It writes only
// while a slot is free, keeps packets framed per arrival VC with the route of
// their head, truncates only an open packet, and makes every pick the arbiter
// can: a pop of any non-empty list, the bypass of a write into an empty list,
// and the early naming of any non-empty list in a cycle without a pop. Two
// tracked flits of one list must come out of the read stage intact and in
// order, and a slot is never handed out while its flit waits.
module klv_formal_input_buffer
  import klv_pkg::*;
#(
    parameter int DATA_W = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   write_request,
    input logic                   write_head,
    input logic                   write_tail,
    input logic                   write_poison,
    input vc_t                    write_vc,
    input port_t                  write_port,
    input vc_t                    write_out_vc,
    input sclass_t                write_class,
    input logic      [DATA_W-1:0] write_data,
    input logic                   bypass_request,
    input logic                   pop_request,
    input logic      [LIST_W-1:0] pop_list,
    input logic                   early_request,
    input logic      [LIST_W-1:0] early_list,
    input logic                   trunc_request,
    input vc_t                    trunc_vc,
    input logic                   track_first,
    input logic                   track_second
);

  localparam int COUNT_W = IBUF_CNT_W;
  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);

`ifdef FORMAL
  localparam bit REARM = 1'b0;
`else
  localparam bit REARM = 1'b1;
`endif

  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_WAITING = 2'd1,
    TRACK_LEFT    = 2'd2
  } track_state_e;

  typedef struct packed {
    track_state_e       state;
    logic [COUNT_W-1:0] ahead;
    logic               last;
    logic               marked;
    logic               check;
    logic               early;
    int_flit_t          flit;
  } tracked_flit_t;

  typedef logic [IBUF_ADDR_W-1:0] slot_t;

  typedef logic [LIST_W-1:0] list_t;

  function automatic list_t list_of(input port_t port, input vc_t vc, input sclass_t sclass);
    logic [COL_W-1:0] column;
    column = COL_W'(port);
    return list_t'({column, vc, sclass});
  endfunction

  // Model state
  logic          [NUM_LISTS-1:0][COUNT_W-1:0] model_count_q;
  logic          [  COUNT_W-1:0]              model_held_q;
  logic          [  NUM_VCS-1:0]              open_q;
  port_t         [  NUM_VCS-1:0]              open_port_q;
  vc_t           [  NUM_VCS-1:0]              open_out_vc_q;
  sclass_t       [  NUM_VCS-1:0]              open_class_q;
  list_t         [  NUM_VCS-1:0]              last_list_q;
  logic          [  NUM_VCS-1:0]              left_q;

  // Buffer ports
  logic                                       front_valid;
  int_flit_t                                  front_flit;
  logic                                       trunc_valid;
  logic          [  NUM_VCS-1:0]              release_credit;
  logic          [NUM_LISTS-1:0]              list_valid;
  logic          [NUM_LISTS-1:0]              list_tail;
  logic                                       bypass_valid;
  int_flit_t                                  bypass_flit;
  logic          [TILE_COLS-1:0][NUM_VCS-1:0] error_tail;
  logic                                       read_valid;
  int_flit_t                                  read_flit;
  logic                                       pop;
  logic                                       bypass;
  logic                                       store;
  logic                                       early;
  logic                                       early_valid;
  list_t                                      early_named;

  // Front side
  logic                                       head_ok;
  logic                                       body_ok;
  list_t                                      write_list;

  assign trunc_valid = trunc_request && open_q[trunc_vc];
  assign head_ok = write_head && (!open_q[write_vc] || (trunc_valid && (trunc_vc == write_vc)));
  assign body_ok = !write_head && open_q[write_vc] && !(trunc_valid && (trunc_vc == write_vc));
  assign front_valid = write_request && (head_ok || body_ok)
                       && (model_held_q < COUNT_W'(IBUF_DEPTH));

  always_comb begin
    front_flit        = '0;
    front_flit.head   = write_head;
    front_flit.tail   = write_tail;
    front_flit.poison = write_poison;
    front_flit.vc     = write_vc;
    front_flit.data   = FLIT_W'(write_data);
    if (write_head) begin
      front_flit.out_port = write_port;
      front_flit.out_vc   = write_out_vc;
      front_flit.sclass   = write_class;
    end else begin
      front_flit.out_port = open_port_q[write_vc];
      front_flit.out_vc   = open_out_vc_q[write_vc];
      front_flit.sclass   = open_class_q[write_vc];
    end
  end

  assign write_list = list_of(front_flit.out_port, front_flit.vc, front_flit.sclass);

  // Arbiter side
  assign bypass = bypass_request && front_valid && (model_count_q[write_list] == '0);
  assign pop = pop_request && !bypass && (model_count_q[pop_list] != '0);
  assign store = front_valid && !bypass;
  assign early = early_request && !pop && (model_count_q[early_list] != '0);

  klv_input_buffer u_buffer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (1'b0),
      .front_buffer_valid         (front_valid),
      .front_buffer_flit          (front_flit),
      .front_buffer_trunc_valid   (trunc_valid),
      .front_buffer_trunc_vc      (trunc_vc),
      .buffer_front_release       (release_credit),
      .buffer_arbiter_list_valid  (list_valid),
      .buffer_arbiter_list_tail   (list_tail),
      .buffer_arbiter_bypass_valid(bypass_valid),
      .buffer_arbiter_bypass_flit (bypass_flit),
      .buffer_arbiter_error_tail  (error_tail),
      .buffer_arbiter_read_valid  (read_valid),
      .buffer_arbiter_read_flit   (read_flit),
      .arbiter_buffer_pop         (pop),
      .arbiter_buffer_pop_list    (pop_list),
      .arbiter_buffer_bypass      (bypass),
      .buffer_arbiter_early_valid (early_valid),
      .buffer_arbiter_early_list  (early_named),
      .arbiter_buffer_early_valid (early),
      .arbiter_buffer_early_list  (early_list)
  );

  // Shadow counts. A popped slot stays taken while its address waits in the
  // read address register and is free for a write one cycle after that.
  logic [COUNT_W-1:0] held_next;
  logic               pop_q;

  assign held_next = model_held_q + COUNT_W'(store) - COUNT_W'(pop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q <= '0;
      pop_q        <= 1'b0;
    end else begin
      model_held_q <= held_next;
      pop_q        <= pop;
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_model
    logic store_here;
    logic pop_here;

    assign store_here = store && (write_list == list_t'(l));
    assign pop_here = pop && (pop_list == list_t'(l));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_count_q[l] <= '0;
      end else if (store_here != pop_here) begin
        model_count_q[l] <= store_here ? model_count_q[l] + ONE : model_count_q[l] - ONE;
      end
    end
  end

  // Early list. A named list stays early through its own pops while it
  // holds a flit behind the one popped, and any other pop ends it.
  logic  model_early_q;
  list_t model_early_list_q;
  logic  pop_early;
  logic  model_early_next;
  logic  early_pop_q;
  logic  late_pop_q;
  logic  late_pop_qq;

  assign pop_early = pop && model_early_q && (pop_list == model_early_list_q);
  assign model_early_next = pop ? (pop_early && (model_count_q[pop_list] > ONE)) : early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_early_q      <= 1'b0;
      model_early_list_q <= '0;
      early_pop_q        <= 1'b0;
      late_pop_q         <= 1'b0;
      late_pop_qq        <= 1'b0;
    end else begin
      model_early_q <= model_early_next;
      if (!pop) begin
        model_early_list_q <= early_list;
      end
      early_pop_q <= pop_early;
      late_pop_q  <= pop && !pop_early;
      late_pop_qq <= late_pop_q;
    end
  end

  // Packet framing per arrival VC
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic write_here;
    logic trunc_here;

    assign write_here = front_valid && (write_vc == vc_t'(v));
    assign trunc_here = trunc_valid && (trunc_vc == vc_t'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[v]        <= 1'b0;
        open_port_q[v]   <= '0;
        open_out_vc_q[v] <= '0;
        open_class_q[v]  <= '0;
        last_list_q[v]   <= '0;
      end else if (write_here) begin
        open_q[v]      <= !write_tail;
        last_list_q[v] <= write_list;
        if (write_head) begin
          open_port_q[v]   <= write_port;
          open_out_vc_q[v] <= write_out_vc;
          open_class_q[v]  <= write_class;
        end
      end else if (trunc_here) begin
        open_q[v] <= 1'b0;
      end
    end
  end

  // Truncation outcome. The last flit of the VC is still unread when its
  // list holds flits and this cycle's pop does not empty it.
  logic                                       trunc_unread;
  logic [NUM_INPUT_PAIRS-1:0]                 expected_error_tail;
  list_t                                      trunc_list;

  assign trunc_list = last_list_q[trunc_vc];
  assign trunc_unread = (model_count_q[trunc_list] != '0)
                        && !(pop && (pop_list == trunc_list) && (model_count_q[trunc_list] == ONE));

  always_comb begin
    expected_error_tail = '0;
    if (trunc_valid && !trunc_unread) begin
      expected_error_tail[INPUT_PAIR_W'(trunc_list >> SCLASS_W)] = 1'b1;
    end
  end

  // Slot returns, one cycle after the flit left by a pop or the bypass
  logic [NUM_VCS-1:0] expected_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_release_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        expected_release_q[v] <= (pop && (vc_t'(pop_list >> SCLASS_W) == vc_t'(v)))
                                 || (bypass && (write_vc == vc_t'(v)));
      end
    end
  end

  // Tracked flits
  tracked_flit_t first_q;
  tracked_flit_t second_q;
  tracked_flit_t first_read_q;
  tracked_flit_t second_read_q;
  tracked_flit_t first_next;
  tracked_flit_t second_next;
  list_t         tracked_list_q;
  slot_t         first_slot_q;
  logic          pick_first;
  logic          pick_second;
  logic          tracked_pop;

  assign pick_first = track_first && store
                      && (REARM ? (first_q.state != TRACK_WAITING) && (second_q.state != TRACK_WAITING)
                                : (first_q.state == TRACK_IDLE));
  assign pick_second = track_second && store && (write_list == tracked_list_q)
                       && (first_q.state == TRACK_WAITING) && (second_q.state == TRACK_IDLE);
  assign tracked_pop = pop && (pop_list == tracked_list_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_list_q <= '0;
    end else if (pick_first) begin
      tracked_list_q <= write_list;
    end
  end

  // The slot the buffer gave the first tracked flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_slot_q <= '0;
    end else if (pick_first) begin
      first_slot_q <= u_buffer.alloc_slot;
    end
  end

  // A picked flit has its list's whole count ahead of it, less one when the
  // list is popped in the same cycle. A later write on its VC ends its time
  // as the VC's last flit, and a truncation while it is last and unread
  // marks it.
  function automatic tracked_flit_t track_step(
      input tracked_flit_t flit, input logic pick, input logic [COUNT_W-1:0] count,
      input logic popped, input logic vc_written, input logic vc_truncated);
    tracked_flit_t next;
    next = flit;
    next.check = 1'b0;
    if (pick) begin
      next.flit   = front_flit;
      next.state  = TRACK_WAITING;
      next.ahead  = popped ? count - ONE : count;
      next.last   = 1'b1;
      next.marked = 1'b0;
    end else if (flit.state == TRACK_WAITING) begin
      if (vc_truncated && flit.last && !(popped && flit.ahead == '0)) begin
        next.marked = 1'b1;
      end
      if (vc_written) begin
        next.last = 1'b0;
      end
      if (popped) begin
        if (flit.ahead == '0) begin
          next.state = TRACK_LEFT;
          next.check = 1'b1;
          next.early = pop_early;
        end else begin
          next.ahead = flit.ahead - ONE;
        end
      end
    end
    return next;
  endfunction

  logic write_on_tracked_vc;
  logic trunc_on_tracked_vc;

  assign write_on_tracked_vc = front_valid && (write_vc == first_q.flit.vc);
  assign trunc_on_tracked_vc = trunc_valid && (trunc_vc == first_q.flit.vc);

  assign first_next = track_step(
      first_q,
      pick_first,
      model_count_q[write_list],
      pick_first ? pop && (pop_list == write_list) : tracked_pop,
      write_on_tracked_vc,
      trunc_on_tracked_vc
  );
  assign second_next = track_step(
      second_q,
      pick_second,
      model_count_q[tracked_list_q],
      tracked_pop,
      write_on_tracked_vc,
      trunc_on_tracked_vc
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
    end else begin
      first_q  <= first_next;
      second_q <= second_next;
      if (pick_first) begin
        second_q.state <= TRACK_IDLE;
      end
    end
  end

  // The read data come out one cycle after an early pop and two after any other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_read_q  <= '0;
      second_read_q <= '0;
    end else begin
      first_read_q  <= first_q;
      second_read_q <= second_q;
    end
  end

  // What the read stage must return for a tracked flit
  function automatic logic read_matches(input tracked_flit_t tracked, input int_flit_t seen);
    return (seen.head == tracked.flit.head)
           && (seen.tail == (tracked.flit.tail || tracked.marked))
           && (seen.poison == (tracked.flit.poison || tracked.marked))
           && (seen.vc == tracked.flit.vc)
           && (seen.out_vc == tracked.flit.out_vc)
           && (seen.out_port == tracked.flit.out_port)
           && (seen.sclass == tracked.flit.sclass)
           && (seen.data[DATA_W-1:0] == tracked.flit.data[DATA_W-1:0]);
  endfunction

  function automatic logic read_due(input tracked_flit_t tracked, input tracked_flit_t delayed);
    return (tracked.check && tracked.early) || (delayed.check && !delayed.early);
  endfunction

  function automatic tracked_flit_t read_of(input tracked_flit_t tracked,
                                            input tracked_flit_t delayed);
    return (tracked.check && tracked.early) ? tracked : delayed;
  endfunction

  logic first_intact;
  logic second_intact;
  logic second_behind;
  logic counts_match;
  logic first_front_ok;
  logic reads_match;
  logic early_matches;
  logic slots_match;
  logic first_slot_owned;

  assign first_intact = !read_due(first_q, first_read_q)
      || (read_valid && read_matches(read_of(first_q, first_read_q), read_flit));
  assign second_intact = !read_due(second_q, second_read_q)
      || (read_valid && read_matches(read_of(second_q, second_read_q), read_flit));
  assign reads_match = (read_valid == (early_pop_q || late_pop_qq));
  assign early_matches = (early_valid == model_early_q)
      && (!model_early_q || (early_named == model_early_list_q));
  assign second_behind = (second_q.state != TRACK_WAITING) || (first_q.state == TRACK_LEFT)
                         || (second_q.ahead > first_q.ahead);
  assign counts_match = (list_valid == model_valid());
  assign first_front_ok = !((first_q.state == TRACK_WAITING) && (first_q.ahead == '0))
                          || (list_tail[tracked_list_q] == (first_q.flit.tail || first_q.marked));

  // Every slot is held by a list, by the read address stage, or is free in
  // exactly one of the freed register, the free stack and the unfilled range
  assign slots_match = (int'(model_held_q) + int'(u_buffer.free_count_q)
      + int'(u_buffer.freed_valid_q) + IBUF_DEPTH - int'(u_buffer.fill_q)) == IBUF_DEPTH;
  assign first_slot_owned = !((first_q.state == TRACK_WAITING) || first_q.check)
      || !(store && (u_buffer.alloc_slot == first_slot_q));

  function automatic logic [NUM_LISTS-1:0] model_valid();
    for (int l = 0; l < NUM_LISTS; l++) begin
      model_valid[l] = (model_count_q[l] != '0);
    end
  endfunction

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      first_leaves_intact : assert (first_intact);
      second_leaves_intact : assert (second_intact);
      second_behind_first : assert (second_behind);
      list_valid_matches : assert (counts_match);
      bypass_offer_matches : assert (bypass_valid == front_valid);
      first_front_tail : assert (first_front_ok);
      truncation_outcome : assert (error_tail == (TILE_COLS * NUM_VCS)'(expected_error_tail));
      release_matches : assert (release_credit == expected_release_q);
      read_timing : assert (reads_match);
      early_state : assert (early_matches);
      slot_count : assert (slots_match);
      first_slot_kept : assert (first_slot_owned);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (second_read_q.check && first_read_q.state == TRACK_LEFT);
      cover (first_read_q.check && first_read_q.marked);
      cover (trunc_valid && !trunc_unread);
      cover (model_held_q == COUNT_W'(IBUF_DEPTH) && pop);
      cover (u_buffer.take_stack && pick_first);
      cover (first_q.check && first_q.early);
      cover (second_q.check && second_q.early && first_read_q.check);
      cover (early_pop_q && pop && !pop_early);
    end
  end
`endif

endmodule
