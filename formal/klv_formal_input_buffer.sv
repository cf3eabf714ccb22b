// Formal harness of the input buffer: tracked flits through the column-queue lists
//
// The harness plays the input front and the row-bus arbiter. It writes only
// while a slot is free, keeps packets framed per arrival VC with the route of
// their head, truncates only an open packet, and pops or bypasses only what
// the arbiter may. Two tracked flits of one list must come out of the read
// stage intact and in order, and every truncation either marks the last flit
// of its VC or asks for an error tail.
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
    int_flit_t          flit;
  } tracked_flit_t;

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
      .arbiter_buffer_bypass      (bypass)
  );

  // Shadow counts
  logic [COUNT_W-1:0] held_next;

  assign held_next = model_held_q + COUNT_W'(store) - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q <= '0;
    end else begin
      model_held_q <= held_next;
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
  tracked_flit_t first_next;
  tracked_flit_t second_next;
  list_t         tracked_list_q;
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

  logic first_intact;
  logic second_intact;
  logic second_behind;
  logic counts_match;
  logic first_front_ok;

  assign first_intact = !first_q.check || (read_valid && read_matches(first_q, read_flit));
  assign second_intact = !second_q.check || (read_valid && read_matches(second_q, read_flit));
  assign second_behind = (second_q.state != TRACK_WAITING) || (first_q.state == TRACK_LEFT)
                         || (second_q.ahead > first_q.ahead);
  assign counts_match = (list_valid == model_valid());
  assign first_front_ok = !((first_q.state == TRACK_WAITING) && (first_q.ahead == '0))
                          || (list_tail[tracked_list_q] == (first_q.flit.tail || first_q.marked));

  function automatic logic [NUM_LISTS-1:0] model_valid();
    for (int l = 0; l < NUM_LISTS; l++) begin
      model_valid[l] = (model_count_q[l] != '0);
    end
  endfunction

  // Induction lemmas. Ghost state follows every slot into its list, with its
  // position from the front, or into the free stack, with its depth. The
  // lemmas tie the buffer's heads, tails, links, tail bits and free stack to
  // that picture, and the tracked flits to their slots and RAM words. Only
  // the unbounded attempt reads them, since they slow the bounded check.
`ifdef KLV_FORMAL_LEMMAS
  localparam int SLOT_W = IBUF_ADDR_W;

  typedef logic [SLOT_W-1:0] slot_t;

  logic  [IBUF_DEPTH-1:0]              ghost_listed_q;
  list_t [IBUF_DEPTH-1:0]              ghost_list_q;
  logic  [IBUF_DEPTH-1:0][COUNT_W-1:0] ghost_position_q;
  logic  [IBUF_DEPTH-1:0]              ghost_stacked_q;
  logic  [IBUF_DEPTH-1:0][COUNT_W-1:0] ghost_depth_q;
  slot_t                               first_slot_q;
  slot_t                               second_slot_q;
  slot_t                               alloc_slot;
  slot_t                               pop_slot;

  assign alloc_slot = u_buffer.alloc_slot;
  assign pop_slot   = u_buffer.pop_slot;

  for (genvar s = 0; s < IBUF_DEPTH; s++) begin : g_ghost
    logic allocated;
    logic popped;

    assign allocated = store && (alloc_slot == SLOT_W'(s));
    assign popped = pop && ghost_listed_q[s] && (ghost_list_q[s] == pop_list);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ghost_listed_q[s]   <= 1'b0;
        ghost_list_q[s]     <= '0;
        ghost_position_q[s] <= '0;
      end else if (allocated) begin
        ghost_listed_q[s]   <= 1'b1;
        ghost_list_q[s]     <= write_list;
        ghost_position_q[s] <= (pop && (pop_list == write_list)) ? model_count_q[write_list] - ONE
                                                                 : model_count_q[write_list];
      end else if (popped) begin
        if (ghost_position_q[s] == '0) begin
          ghost_listed_q[s] <= 1'b0;
        end else begin
          ghost_position_q[s] <= ghost_position_q[s] - ONE;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ghost_stacked_q[s] <= 1'b0;
        ghost_depth_q[s]   <= '0;
      end else if (u_buffer.push_freed && (u_buffer.freed_slot_q == SLOT_W'(s))) begin
        ghost_stacked_q[s] <= 1'b1;
        ghost_depth_q[s]   <= u_buffer.free_count_q;
      end else if (u_buffer.take_stack && (u_buffer.free_top_q == SLOT_W'(s))) begin
        ghost_stacked_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_slot_q  <= '0;
      second_slot_q <= '0;
    end else begin
      if (pick_first) begin
        first_slot_q <= alloc_slot;
      end
      if (pick_second) begin
        second_slot_q <= alloc_slot;
      end
    end
  end

  // A RAM word as written, before any truncation mark
  function automatic logic word_matches(input tracked_flit_t tracked, input int_flit_t word);
    return (word.head == tracked.flit.head) && (word.tail == tracked.flit.tail)
           && (word.poison == tracked.flit.poison) && (word.vc == tracked.flit.vc)
           && (word.out_vc == tracked.flit.out_vc) && (word.out_port == tracked.flit.out_port)
           && (word.sclass == tracked.flit.sclass)
           && (word.data[DATA_W-1:0] == tracked.flit.data[DATA_W-1:0]);
  endfunction

  function automatic logic [COUNT_W-1:0] listed_in(input list_t list);
    listed_in = '0;
    for (int s = 0; s < IBUF_DEPTH; s++) begin
      if (ghost_listed_q[s] && (ghost_list_q[s] == list)) begin
        listed_in = listed_in + ONE;
      end
    end
  endfunction

  logic [COUNT_W-1:0] listed_total;
  logic [COUNT_W-1:0] stacked_total;

  always_comb begin
    listed_total  = '0;
    stacked_total = '0;
    for (int s = 0; s < IBUF_DEPTH; s++) begin
      listed_total  = listed_total + COUNT_W'(ghost_listed_q[s]);
      stacked_total = stacked_total + COUNT_W'(ghost_stacked_q[s]);
    end
  end

  // A tracked flit waiting in its list, or in the read address stage
  function automatic logic tracked_in_slot(input tracked_flit_t tracked, input slot_t slot);
    int_flit_t word;
    list_t     list;
    logic      is_last;
    word    = int_flit_t'(u_buffer.g_ram_group[0].u_data_ram.g_flops.memory[slot]);
    list    = ghost_list_q[slot];
    is_last = (u_buffer.last_list_q[tracked.flit.vc] == list)
              && (ghost_position_q[slot] + ONE == model_count_q[list]);
    if (tracked.state == TRACK_WAITING) begin
      return ghost_listed_q[slot] && (list == tracked_list_q)
             && (ghost_position_q[slot] == tracked.ahead) && word_matches(tracked, word)
             && (u_buffer.info_q[slot].mark == tracked.marked)
             && (u_buffer.info_q[slot].tail == (tracked.flit.tail || tracked.marked))
             && (tracked.last == is_last) && !tracked.reading && !tracked.check;
    end
    if (tracked.reading) begin
      return u_buffer.address_valid_q && (u_buffer.address_slot_q == slot)
             && (u_buffer.address_mark_q == tracked.marked)
             && u_buffer.g_ram_group[0].read_enable_q
             && (u_buffer.g_ram_group[0].read_addr_q == slot) && word_matches(tracked, word)
             && (tracked.state == TRACK_LEFT);
    end
    return 1'b1;
  endfunction

  always_comb begin
    if (rst_n) begin
      lemma_held : assert (model_held_q == listed_total + COUNT_W'(u_buffer.address_valid_q));
      lemma_reading : assert (pop_reading_q == u_buffer.address_valid_q);
      lemma_stack_count : assert (stacked_total == u_buffer.free_count_q);
      lemma_fill : assert (u_buffer.fill_q <= COUNT_W'(IBUF_DEPTH));
      lemma_last_list : assert (last_list_q == u_buffer.last_list_q);
      lemma_release : assert (u_buffer.release_q == expected_release_q);
      lemma_first : assert (tracked_in_slot(first_q, first_slot_q));
      lemma_second : assert (tracked_in_slot(second_q, second_slot_q));
      lemma_second_list :
      assert (second_q.state != TRACK_WAITING || first_q.state != TRACK_WAITING
              || second_slot_q != first_slot_q);
      lemma_states :
      assert (first_q.state inside {TRACK_IDLE, TRACK_WAITING, TRACK_LEFT}
              && second_q.state inside {TRACK_IDLE, TRACK_WAITING, TRACK_LEFT});
      lemma_second_idle : assert (first_q.state != TRACK_IDLE || second_q.state == TRACK_IDLE);
      lemma_first_flags : assert (first_q.state != TRACK_IDLE || (!first_q.reading && !first_q.check));
      lemma_second_flags :
      assert (second_q.state != TRACK_IDLE || (!second_q.reading && !second_q.check));
      lemma_second_vc : assert (second_q.state == TRACK_IDLE || second_q.flit.vc == first_q.flit.vc);
      lemma_first_list :
      assert (first_q.state == TRACK_IDLE || tracked_list_q == list_of(
          first_q.flit.out_port, first_q.flit.vc, first_q.flit.sclass
      ));
      lemma_second_list_of :
      assert (second_q.state == TRACK_IDLE || tracked_list_q == list_of(
          second_q.flit.out_port, second_q.flit.vc, second_q.flit.sclass
      ));
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_lemma
    always_comb begin
      if (rst_n) begin
        lemma_open_list :
        assert (!open_q[v] || last_list_q[v] == list_of(open_port_q[v], vc_t'(v), open_class_q[v]));
      end
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list_lemma
    always_comb begin
      if (rst_n) begin
        lemma_list_count : assert (listed_in(list_t'(l)) == model_count_q[l]);
      end
    end
  end

  for (genvar s = 0; s < IBUF_DEPTH; s++) begin : g_slot_lemma
    list_t list;
    logic  reading;
    logic  freed;
    logic  unfilled;

    assign list     = ghost_list_q[s];
    assign reading  = u_buffer.address_valid_q && (u_buffer.address_slot_q == SLOT_W'(s));
    assign freed    = u_buffer.freed_valid_q && (u_buffer.freed_slot_q == SLOT_W'(s));
    assign unfilled = (COUNT_W'(s) >= u_buffer.fill_q);

    always_comb begin
      if (rst_n) begin
        lemma_one_place :
        assert (3'(ghost_listed_q[s]) + 3'(reading) + 3'(freed) + 3'(ghost_stacked_q[s])
                + 3'(unfilled) == 3'd1);
        lemma_position : assert (!ghost_listed_q[s] || ghost_position_q[s] < model_count_q[list]);
        lemma_front :
        assert (!ghost_listed_q[s] || ghost_position_q[s] != '0
                || (u_buffer.list_head_q[list] == SLOT_W'(s)
                    && u_buffer.front_tail_q[list] == u_buffer.info_q[s].tail));
        lemma_back :
        assert (!ghost_listed_q[s] || ghost_position_q[s] + ONE != model_count_q[list]
                || u_buffer.list_tail_q[list] == SLOT_W'(s));
        lemma_depth :
        assert (!ghost_stacked_q[s] || ghost_depth_q[s] < u_buffer.free_count_q);
        lemma_stack_top :
        assert (!ghost_stacked_q[s] || ghost_depth_q[s] + ONE != u_buffer.free_count_q
                || u_buffer.free_top_q == SLOT_W'(s));
        lemma_mark_tail :
        assert (!ghost_listed_q[s] || !u_buffer.info_q[s].mark || u_buffer.info_q[s].tail);
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_comb begin
        if (rst_n) begin
          lemma_before :
          assert (!ghost_listed_q[s] || list != u_buffer.last_list_q[v]
                  || vc_t'(list >> SCLASS_W) != vc_t'(v)
                  || ghost_position_q[s] + COUNT_W'(2) != model_count_q[list]
                  || u_buffer.last_before_q[v] == SLOT_W'(s));
        end
      end
    end

    for (genvar t = 0; t < IBUF_DEPTH; t++) begin : g_pair
      if (t != s) begin : g_other
        always_comb begin
          if (rst_n) begin
            lemma_positions_differ :
            assert (!ghost_listed_q[s] || !ghost_listed_q[t] || ghost_list_q[t] != list
                    || ghost_position_q[s] != ghost_position_q[t]);
            lemma_link :
            assert (!ghost_listed_q[s] || !ghost_listed_q[t] || ghost_list_q[t] != list
                    || ghost_position_q[t] != ghost_position_q[s] + ONE
                    || (u_buffer.link_q[s] == SLOT_W'(t)
                        && u_buffer.next_tail_q[s] == u_buffer.info_q[t].tail));
            lemma_depths_differ :
            assert (!ghost_stacked_q[s] || !ghost_stacked_q[t]
                    || ghost_depth_q[s] != ghost_depth_q[t]);
            lemma_stack_link :
            assert (!ghost_stacked_q[s] || !ghost_stacked_q[t]
                    || ghost_depth_q[t] + ONE != ghost_depth_q[s] || u_buffer.link_q[s] == SLOT_W'(t));
          end
        end
      end
    end
  end
`endif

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
      bypass_offer_matches : assert (bypass_valid == (front_valid && (model_count_q[write_list] == '0)));
      first_front_tail : assert (first_front_ok);
      truncation_outcome : assert (error_tail == (TILE_COLS * NUM_VCS)'(expected_error_tail));
      release_matches : assert (release_credit == expected_release_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (second_q.check && first_q.state == TRACK_LEFT);
      cover (first_q.check && first_q.marked);
      cover (trunc_valid && !trunc_unread);
      cover (model_held_q == COUNT_W'(IBUF_DEPTH) && pop);
      cover (u_buffer.take_stack && pick_first);
    end
  end
`endif

endmodule
