// Input buffer: IBUF_DEPTH flit slots shared by one linked list per column, VC and class
//
// Flit data sits in a 1R1W RAM and every flit is linked into its list at its
// write, since it arrives with its final route. Heads, tails, non-empty bits
// and the tail bit of every list front are flops, so the row-bus arbiter sees
// all 256 lists without a RAM read. Free slots come from a fill counter after
// reset and then from a stack threaded through the link flops.
module klv_input_buffer
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fault_input_flush,

    // Input front, after the adaptive decision
    input  logic                    front_buffer_valid,
    input  int_flit_t               front_buffer_flit,
    input  logic                    front_buffer_trunc_valid,
    input  vc_t                     front_buffer_trunc_vc,
    output logic      [NUM_VCS-1:0] buffer_front_release,

    // List fronts and data to the row-bus arbiter
    output logic      [NUM_LISTS-1:0]              buffer_arbiter_list_valid,
    output logic      [NUM_LISTS-1:0]              buffer_arbiter_list_tail,
    output logic                                   buffer_arbiter_bypass_valid,
    output int_flit_t                              buffer_arbiter_bypass_flit,
    output logic      [TILE_COLS-1:0][NUM_VCS-1:0] buffer_arbiter_error_tail,
    output logic                                   buffer_arbiter_read_valid,
    output int_flit_t                              buffer_arbiter_read_flit,

    // Picks from the row-bus arbiter
    input logic              arbiter_buffer_pop,
    input logic [LIST_W-1:0] arbiter_buffer_pop_list,
    input logic              arbiter_buffer_bypass
);

  localparam int SLOT_W = IBUF_ADDR_W;
  localparam int FLIT_BITS = $bits(int_flit_t);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [COL_W-1:0] column_t;

  // What the arbiter needs of a slot before its RAM read
  typedef struct packed {
    logic tail;
    logic mark;
  } slot_info_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the row bits
  function automatic list_t list_of(input port_t port, input vc_t vc, input sclass_t sclass);
    column_t column;
    column = column_t'(port);
    return list_t'({column, vc, sclass});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lists
  logic       [ NUM_LISTS-1:0] list_valid_q;
  slot_t      [ NUM_LISTS-1:0] list_head_q;
  slot_t      [ NUM_LISTS-1:0] list_tail_q;
  logic       [ NUM_LISTS-1:0] front_tail_q;
  slot_t      [IBUF_DEPTH-1:0] link_q;
  slot_info_t [IBUF_DEPTH-1:0] info_q;

  // Free slots
  logic                        freed_valid_q;
  slot_t                       freed_slot_q;
  slot_t                       free_top_q;
  logic       [IBUF_CNT_W-1:0] free_count_q;
  logic       [IBUF_CNT_W-1:0] fill_q;

  list_t      [   NUM_VCS-1:0] last_list_q;
  logic                        read_valid_q;
  logic                        read_mark_q;
  logic       [   NUM_VCS-1:0] release_q;

  // Write and pick decode
  list_t                       write_list;
  slot_info_t                  write_info;
  logic                        store;
  slot_t                       pop_slot;
  slot_t                       pop_link;
  logic                        pop_single;
  /* verilator lint_off UNUSEDSIGNAL */  // the mark of the slot read, the tail of the next
  slot_info_t                  pop_info;
  slot_info_t                  pop_link_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_list = list_of(
      front_buffer_flit.out_port, front_buffer_flit.vc, front_buffer_flit.sclass
  );
  assign write_info = '{tail: front_buffer_flit.tail, mark: 1'b0};
  assign store = front_buffer_valid && !arbiter_buffer_bypass;

  assign pop_slot = list_head_q[arbiter_buffer_pop_list];
  assign pop_single = (pop_slot == list_tail_q[arbiter_buffer_pop_list]);
  assign pop_link = link_q[pop_slot];
  assign pop_info = info_q[pop_slot];
  assign pop_link_info = info_q[pop_link];

  // Free slots. A popped slot waits one cycle in the freed register, where a
  // write can take it back straight away.
  logic  stack_nonempty;
  logic  take_stack;
  logic  take_fill;
  logic  push_freed;
  slot_t alloc_slot;

  assign stack_nonempty = (free_count_q != '0);
  assign take_stack = store && !freed_valid_q && stack_nonempty;
  assign take_fill = store && !freed_valid_q && !stack_nonempty;
  assign push_freed = freed_valid_q && !store;

  always_comb begin
    if (freed_valid_q) begin
      alloc_slot = freed_slot_q;
    end else if (stack_nonempty) begin
      alloc_slot = free_top_q;
    end else begin
      alloc_slot = slot_t'(fill_q);
    end
  end

  // Truncation marks the tail of the list that took the last flit of the
  // VC. A tail popped in this same cycle has been read already, so the
  // arbiter sends an error tail instead.
  list_t mark_list;
  slot_t mark_slot;
  logic  mark_popped;
  logic  mark_unread;
  logic  mark_apply;

  assign mark_list   = last_list_q[front_buffer_trunc_vc];
  assign mark_slot   = list_tail_q[mark_list];
  assign mark_popped = arbiter_buffer_pop && (arbiter_buffer_pop_list == mark_list) && pop_single;
  assign mark_unread = list_valid_q[mark_list] && !mark_popped;
  assign mark_apply  = front_buffer_trunc_valid && mark_unread;

  logic [NUM_INPUT_PAIRS-1:0] error_tail;

  always_comb begin
    error_tail = '0;
    if (front_buffer_trunc_valid && !mark_unread) begin
      error_tail[INPUT_PAIR_W'(mark_list>>SCLASS_W)] = 1'b1;
    end
  end

  assign buffer_arbiter_error_tail = error_tail;

  // Per-list state
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    logic pop_here;
    logic append_here;
    logic emptied;
    logic start_fresh;
    logic front_marked;
    logic link_marked;

    assign pop_here = arbiter_buffer_pop && (arbiter_buffer_pop_list == list_t'(l));
    assign append_here = store && (write_list == list_t'(l));
    assign emptied = pop_here && pop_single;
    assign start_fresh = append_here && (!list_valid_q[l] || emptied);
    assign front_marked = mark_apply && (mark_list == list_t'(l)) && (mark_slot == list_head_q[l]);
    assign link_marked = mark_apply && (mark_list == list_t'(l)) && (mark_slot == pop_link);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_valid_q[l] <= 1'b0;
      end else if (fault_input_flush) begin
        list_valid_q[l] <= 1'b0;
      end else if (pop_here || append_here) begin
        list_valid_q[l] <= append_here || !emptied;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_head_q[l]  <= '0;
        front_tail_q[l] <= 1'b0;
      end else if (start_fresh) begin
        list_head_q[l]  <= alloc_slot;
        front_tail_q[l] <= write_info.tail;
      end else if (pop_here && !pop_single) begin
        list_head_q[l]  <= pop_link;
        front_tail_q[l] <= pop_link_info.tail || link_marked;
      end else if (front_marked && !pop_here) begin
        front_tail_q[l] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_tail_q[l] <= '0;
      end else if (append_here) begin
        list_tail_q[l] <= alloc_slot;
      end
    end
  end

  // Slot contents are not reset, since a slot is read only after a write
  logic  append_link;
  slot_t append_after;

  assign append_after = list_tail_q[write_list];
  assign append_link = store && list_valid_q[write_list] && !(arbiter_buffer_pop
      && (arbiter_buffer_pop_list == write_list) && pop_single);

  for (genvar slot = 0; slot < IBUF_DEPTH; slot++) begin : g_slot
    logic link_append;
    logic link_free;
    logic info_write;
    logic info_mark;

    assign link_append = append_link && (append_after == SLOT_W'(slot));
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
        info_q[slot] <= '{tail: 1'b1, mark: 1'b1};
      end
    end
  end

  // Free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_valid_q <= 1'b0;
      freed_slot_q  <= '0;
    end else if (fault_input_flush) begin
      freed_valid_q <= 1'b0;
    end else begin
      freed_valid_q <= arbiter_buffer_pop;
      if (arbiter_buffer_pop) begin
        freed_slot_q <= pop_slot;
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
    end else if (fault_input_flush) begin
      free_count_q <= '0;
    end else if (push_freed || take_stack) begin
      free_count_q <= push_freed ? free_count_q + IBUF_CNT_W'(1) : free_count_q - IBUF_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (fault_input_flush) begin
      fill_q <= '0;
    end else if (take_fill) begin
      fill_q <= fill_q + IBUF_CNT_W'(1);
    end
  end

  // List of the last flit written per VC, bypassed or stored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_list_q <= '0;
    end else if (front_buffer_valid) begin
      last_list_q[front_buffer_flit.vc] <= write_list;
    end
  end

  // Flit data
  logic      [FLIT_BITS-1:0] ram_read_data;
  int_flit_t                 read_flit;

  klv_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(FLIT_BITS)
  ) u_data_ram (
      .clk         (clk),
      .write_enable(store),
      .write_addr  (alloc_slot),
      .write_data  (front_buffer_flit),
      .read_enable (arbiter_buffer_pop),
      .read_addr   (pop_slot),
      .read_data   (ram_read_data)
  );

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_mark_q  <= 1'b0;
    end else begin
      read_valid_q <= arbiter_buffer_pop;
      if (arbiter_buffer_pop) begin
        read_mark_q <= pop_info.mark;
      end
    end
  end

  always_comb begin
    read_flit = int_flit_t'(ram_read_data);
    read_flit.tail = read_flit.tail || read_mark_q;
    read_flit.poison = read_flit.poison || read_mark_q;
  end

  // Slot release to the front, for bypassed flits too
  vc_t pop_vc;

  assign pop_vc = vc_t'(arbiter_buffer_pop_list >> SCLASS_W);

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_q[vc] <= 1'b0;
      end else begin
        release_q[vc] <= (arbiter_buffer_pop && (pop_vc == vc_t'(vc)))
            || (arbiter_buffer_bypass && (front_buffer_flit.vc == vc_t'(vc)));
      end
    end
  end

  // Outputs
  assign buffer_arbiter_list_valid   = list_valid_q;
  assign buffer_arbiter_list_tail    = front_tail_q;
  assign buffer_arbiter_bypass_valid = front_buffer_valid && !list_valid_q[write_list];
  assign buffer_arbiter_bypass_flit  = front_buffer_flit;
  assign buffer_arbiter_read_valid   = read_valid_q;
  assign buffer_arbiter_read_flit    = read_flit;
  assign buffer_front_release        = release_q;

endmodule
