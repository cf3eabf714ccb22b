// Input buffer: IBUF_DEPTH flit slots shared by one linked list per VC and class
//
// Flit data sits in a 1R1W RAM. Each queue keeps its first two entries in
// flops ahead of a linked list of the rest, so the row-bus arbiter sees every
// queue front without a RAM read, and a popped queue is refilled from its list
// in the next cycle, which keeps the link lookup out of the arbitration loop.
// Free slots come from a fill counter after reset and then from a stack
// threaded through the link flops.
module klv_input_buffer
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input front
    input  logic                      front_buffer_valid,
    input  int_flit_t                 front_buffer_flit,
    input  adapt_side_t               front_buffer_side,
    input  logic                      front_buffer_trunc_valid,
    input  vc_t                       front_buffer_trunc_vc,
    output logic        [NUM_VCS-1:0] buffer_front_release,

    // Queue fronts and data to the row-bus arbiter
    output logic        [NUM_QUEUES-1:0]            buffer_arbiter_front_valid,
    output logic        [NUM_QUEUES-1:0]            buffer_arbiter_front_head,
    output logic        [NUM_QUEUES-1:0]            buffer_arbiter_front_tail,
    output logic        [NUM_QUEUES-1:0][COL_W-1:0] buffer_arbiter_front_column,
    output adapt_side_t [NUM_QUEUES-1:0]            buffer_arbiter_front_side,
    output logic                                    buffer_arbiter_bypass_valid,
    output int_flit_t                               buffer_arbiter_bypass_flit,
    output logic        [   NUM_VCS-1:0]            buffer_arbiter_error_tail,
    output logic                                    buffer_arbiter_read_valid,
    output int_flit_t                               buffer_arbiter_read_flit,

    // Picks from the row-bus arbiter
    input logic [NUM_QUEUES-1:0] arbiter_buffer_pop,
    input logic                  arbiter_buffer_bypass
);

  localparam int SLOT_W = IBUF_ADDR_W;
  localparam int FLIT_BITS = $bits(int_flit_t);
  localparam int PREFETCH = 2;

  typedef logic [SLOT_W-1:0] slot_t;

  // What the arbiter needs of a slot before its RAM read
  typedef struct packed {
    logic             head;
    logic             tail;
    logic             mark;
    logic [COL_W-1:0] column;
    adapt_side_t      side;
  } slot_info_t;

  typedef struct packed {
    slot_t      slot;
    slot_info_t info;
  } entry_t;

  // Prefetched queue fronts
  entry_t     [NUM_QUEUES-1:0][PREFETCH-1:0] entry_q;
  logic       [NUM_QUEUES-1:0][PREFETCH-1:0] entry_valid_q;

  // Linked lists behind the prefetched entries
  logic       [NUM_QUEUES-1:0]               list_valid_q;
  slot_t      [NUM_QUEUES-1:0]               list_first_q;
  slot_t      [NUM_QUEUES-1:0]               list_last_q;
  slot_t      [IBUF_DEPTH-1:0]               link_q;
  slot_info_t [IBUF_DEPTH-1:0]               info_q;

  // Free slots
  logic                                      freed_valid_q;
  slot_t                                     freed_slot_q;
  slot_t                                     free_top_q;
  logic       [IBUF_CNT_W-1:0]               free_count_q;
  logic       [IBUF_CNT_W-1:0]               fill_q;

  logic       [NUM_QUEUES-1:0]               refill_q;
  logic       [   NUM_VCS-1:0][SCLASS_W-1:0] last_class_q;
  logic                                      read_valid_q;
  logic                                      read_mark_q;
  logic       [   NUM_VCS-1:0]               release_q;

  logic       [   QUEUE_W-1:0]               write_queue;
  slot_info_t                                write_info;
  logic                                      pop;
  logic                                      store;
  entry_t                                    pop_entry;
  logic       [   NUM_VCS-1:0]               release_next;

  logic       [NUM_QUEUES-1:0]               refill_hit;
  slot_t                                     refill_slot;
  entry_t                                    refill_entry;
  slot_t                                     refill_link;
  logic                                      refill_last;

  logic                                      stack_nonempty;
  logic                                      take_stack;
  logic                                      take_fill;
  logic                                      push_freed;
  slot_t                                     alloc_slot;
  logic                                      append_link;

  logic       [   QUEUE_W-1:0]               mark_queue;
  logic                                      mark_queue_single;
  logic                                      mark_unread;
  logic                                      mark_apply;
  slot_t                                     mark_slot;

  logic       [NUM_QUEUES-1:0]               write_hit;
  logic       [NUM_QUEUES-1:0]               store_to_entry;
  logic       [NUM_QUEUES-1:0]               store_to_list;

  logic       [ FLIT_BITS-1:0]               ram_read_data;
  int_flit_t                                 read_flit;

  // Pick and write decode
  assign write_queue = {front_buffer_flit.vc, front_buffer_flit.sclass};
  assign write_info = '{
          head: front_buffer_flit.head,
          tail: front_buffer_flit.tail,
          mark: 1'b0,
          column: COL_W'(front_buffer_flit.out_port),
          side: front_buffer_side
      };

  assign pop = |arbiter_buffer_pop;
  assign store = front_buffer_valid && !arbiter_buffer_bypass;

  always_comb begin
    pop_entry = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (arbiter_buffer_pop[queue]) begin
        pop_entry = pop_entry | entry_q[queue][0];
      end
    end
  end

  // Refill of the queue popped last cycle
  assign refill_hit = refill_q & list_valid_q;

  always_comb begin
    refill_slot = '0;
    refill_last = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (refill_q[queue]) begin
        refill_slot = refill_slot | list_first_q[queue];
        refill_last = refill_last | (list_first_q[queue] == list_last_q[queue]);
      end
    end
  end

  assign refill_entry = '{slot: refill_slot, info: info_q[refill_slot]};
  assign refill_link = link_q[refill_slot];

  // Free slots. A popped slot waits one cycle in the freed register, where a
  // write can take it back straight away.
  assign stack_nonempty = (free_count_q != '0);
  assign take_stack = store && !freed_valid_q && stack_nonempty;
  assign take_fill = store && !freed_valid_q && !stack_nonempty;
  assign push_freed = freed_valid_q && !store;
  assign append_link = store_to_list[write_queue] && list_valid_q[write_queue];

  always_comb begin
    if (freed_valid_q) begin
      alloc_slot = freed_slot_q;
    end else if (stack_nonempty) begin
      alloc_slot = free_top_q;
    end else begin
      alloc_slot = slot_t'(fill_q);
    end
  end

  // Truncation marks the tail of the queue that took the last flit of the
  // VC. A tail popped in this same cycle has been read already, so the
  // arbiter sends an error tail instead.
  assign mark_queue = {front_buffer_trunc_vc, last_class_q[front_buffer_trunc_vc]};
  assign mark_queue_single = entry_valid_q[mark_queue][0] && !entry_valid_q[mark_queue][1]
                             && !list_valid_q[mark_queue];
  assign mark_unread = entry_valid_q[mark_queue][0]
                       && !(arbiter_buffer_pop[mark_queue] && mark_queue_single);
  assign mark_apply = front_buffer_trunc_valid && mark_unread;

  always_comb begin
    if (list_valid_q[mark_queue]) begin
      mark_slot = list_last_q[mark_queue];
    end else if (entry_valid_q[mark_queue][1]) begin
      mark_slot = entry_q[mark_queue][1].slot;
    end else begin
      mark_slot = entry_q[mark_queue][0].slot;
    end
  end

  always_comb begin
    buffer_arbiter_error_tail = '0;
    if (front_buffer_trunc_valid && !mark_unread) begin
      buffer_arbiter_error_tail[front_buffer_trunc_vc] = 1'b1;
    end
  end

  // Per-queue state
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    entry_t [PREFETCH-1:0] entry_next;
    logic   [PREFETCH-1:0] entry_valid_next;
    logic   [PREFETCH-1:0] match;
    logic   [PREFETCH-1:0] match_next;
    entry_t                push_entry;
    logic                  push_match;
    logic                  push;
    logic                  pop_here;
    logic                  mark_hit;

    assign pop_here = arbiter_buffer_pop[q];
    assign write_hit[q] = store && (write_queue == QUEUE_W'(q));

    // A write goes straight to the prefetch entries while the list is empty
    // and an entry is free after this cycle's pop.
    assign store_to_entry[q] = write_hit[q] && !list_valid_q[q]
                               && (!entry_valid_q[q][1] || pop_here);
    assign store_to_list[q] = write_hit[q] && !store_to_entry[q];

    assign push = store_to_entry[q] || refill_hit[q];
    assign push_entry = refill_hit[q] ? refill_entry : '{slot: alloc_slot, info: write_info};
    assign mark_hit = mark_apply && (mark_queue == QUEUE_W'(q));

    // Slot matches are formed before the pop so that they shift with the
    // entries
    for (genvar index = 0; index < PREFETCH; index++) begin : g_match
      assign match[index] = (entry_q[q][index].slot == mark_slot);
    end
    assign push_match = (push_entry.slot == mark_slot);

    // Two-entry shift
    always_comb begin
      entry_next = entry_q[q];
      entry_valid_next = entry_valid_q[q];
      match_next = match;

      if (pop_here) begin
        entry_next[0] = entry_q[q][1];
        entry_valid_next[0] = entry_valid_q[q][1];
        entry_valid_next[1] = 1'b0;
        match_next[0] = match[1];
      end

      if (push) begin
        if (!entry_valid_next[0]) begin
          entry_next[0] = push_entry;
          entry_valid_next[0] = 1'b1;
          match_next[0] = push_match;
        end else begin
          entry_next[1] = push_entry;
          entry_valid_next[1] = 1'b1;
          match_next[1] = push_match;
        end
      end

      for (int index = 0; index < PREFETCH; index++) begin
        if (mark_hit && entry_valid_next[index] && match_next[index]) begin
          entry_next[index].info.tail = 1'b1;
          entry_next[index].info.mark = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[q] <= '0;
        entry_valid_q[q] <= '0;
      end else if (pop_here || push || mark_hit) begin
        entry_q[q] <= entry_next;
        entry_valid_q[q] <= entry_valid_next;
      end
    end

    // List behind the entries
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_valid_q[q] <= 1'b0;
        list_first_q[q] <= '0;
        list_last_q[q]  <= '0;
      end else if (refill_hit[q] || store_to_list[q]) begin
        if (refill_hit[q] && refill_last && !store_to_list[q]) begin
          list_valid_q[q] <= 1'b0;
        end else begin
          list_valid_q[q] <= 1'b1;
        end

        if (store_to_list[q] && (!list_valid_q[q] || (refill_hit[q] && refill_last))) begin
          list_first_q[q] <= alloc_slot;
        end else if (refill_hit[q] && !refill_last) begin
          list_first_q[q] <= refill_link;
        end

        if (store_to_list[q]) begin
          list_last_q[q] <= alloc_slot;
        end
      end
    end
  end

  // Slot contents are not reset, since a slot is read only after a write
  for (genvar slot = 0; slot < IBUF_DEPTH; slot++) begin : g_slot
    logic link_append;
    logic link_free;
    logic info_write;
    logic info_mark;

    assign link_append = append_link && (list_last_q[write_queue] == SLOT_W'(slot));
    assign link_free   = push_freed && (freed_slot_q == SLOT_W'(slot));
    assign info_write  = store && (alloc_slot == SLOT_W'(slot));
    assign info_mark   = mark_apply && (mark_slot == SLOT_W'(slot));

    always_ff @(posedge clk) begin
      if (link_append) begin
        link_q[slot] <= alloc_slot;
      end else if (link_free) begin
        link_q[slot] <= free_top_q;
      end
    end

    always_ff @(posedge clk) begin
      if (info_write) begin
        info_q[slot] <= write_info;
      end else if (info_mark) begin
        info_q[slot].tail <= 1'b1;
        info_q[slot].mark <= 1'b1;
      end
    end
  end

  // Free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_valid_q <= 1'b0;
      freed_slot_q  <= '0;
    end else begin
      freed_valid_q <= pop;
      if (pop) begin
        freed_slot_q <= pop_entry.slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_top_q <= '0;
    end else if (push_freed) begin
      free_top_q <= freed_slot_q;
    end else if (take_stack) begin
      free_top_q <= link_q[free_top_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
    end else if (push_freed || take_stack) begin
      free_count_q <= push_freed ? free_count_q + IBUF_CNT_W'(1) : free_count_q - IBUF_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (take_fill) begin
      fill_q <= fill_q + IBUF_CNT_W'(1);
    end
  end

  // Refill target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= '0;
    end else begin
      refill_q <= arbiter_buffer_pop;
    end
  end

  // Class of the last flit written per VC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_class_q <= '0;
    end else if (front_buffer_valid) begin
      last_class_q[front_buffer_flit.vc] <= front_buffer_flit.sclass;
    end
  end

  // Flit data
  klv_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(FLIT_BITS)
  ) u_data_ram (
      .clk         (clk),
      .write_enable(store),
      .write_addr  (alloc_slot),
      .write_data  (front_buffer_flit),
      .read_enable (pop),
      .read_addr   (pop_entry.slot),
      .read_data   (ram_read_data)
  );

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_mark_q  <= 1'b0;
    end else begin
      read_valid_q <= pop;
      if (pop) begin
        read_mark_q <= pop_entry.info.mark;
      end
    end
  end

  always_comb begin
    read_flit = int_flit_t'(ram_read_data);
    read_flit.tail = read_flit.tail || read_mark_q;
    read_flit.poison = read_flit.poison || read_mark_q;
  end

  // Slot release to the front, for bypassed flits too
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_release
    assign release_next[vc] = (|arbiter_buffer_pop[vc*NUM_SCLASSES+:NUM_SCLASSES])
        || (arbiter_buffer_bypass && (front_buffer_flit.vc == vc_t'(vc)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= release_next;
    end
  end

  // Outputs
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_front
    assign buffer_arbiter_front_valid[q]  = entry_valid_q[q][0];
    assign buffer_arbiter_front_head[q]   = entry_q[q][0].info.head;
    assign buffer_arbiter_front_tail[q]   = entry_q[q][0].info.tail;
    assign buffer_arbiter_front_column[q] = entry_q[q][0].info.column;
    assign buffer_arbiter_front_side[q]   = entry_q[q][0].info.side;
  end

  assign buffer_arbiter_bypass_valid = front_buffer_valid && !entry_valid_q[write_queue][0];
  assign buffer_arbiter_bypass_flit  = front_buffer_flit;
  assign buffer_arbiter_read_valid   = read_valid_q;
  assign buffer_arbiter_read_flit    = read_flit;
  assign buffer_front_release        = release_q;

endmodule
