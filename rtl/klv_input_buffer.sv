// Input buffer: IBUF_DEPTH flit slots shared by one linked list per column, VC and class
//
// Flits sit in a 1R1W RAM, and the list heads, tails, links and front tail
// bits sit in flops, so the row-bus arbiter sees every list without a RAM
// read. Free slots come from a fill counter after reset and then from a stack
// threaded through the link flops. A pick is read through an address register
// per macro group, which in idle cycles holds the front of the arbiter's early
// list so that a pick of that list is read one edge sooner.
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
    output logic                                   buffer_arbiter_early_valid,
    output logic      [   LIST_W-1:0]              buffer_arbiter_early_list,

    // Picks from the row-bus arbiter
    input logic              arbiter_buffer_pop,
    input logic [LIST_W-1:0] arbiter_buffer_pop_list,
    input logic              arbiter_buffer_bypass,
    input logic              arbiter_buffer_early_valid,
    input logic [LIST_W-1:0] arbiter_buffer_early_list
);

  localparam int SLOT_W = IBUF_ADDR_W;
  localparam int FLIT_BITS = $bits(int_flit_t);

  // The full-width RAM is split by bit range into groups of macros, each read
  // through its own address register, so that no one net drives every macro.
  // Narrow builds keep one RAM, so the layout build still maps to macros.
  localparam int RAM_GROUPS = (FLIT_BITS > 384) ? 3 : 1;
  localparam int MACRO_BITS = 64;
  localparam int GROUP_BITS = (FLIT_BITS + RAM_GROUPS * MACRO_BITS - 1)
      / (RAM_GROUPS * MACRO_BITS) * MACRO_BITS;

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
  logic       [IBUF_DEPTH-1:0] next_tail_q;
  slot_info_t [IBUF_DEPTH-1:0] info_q;

  // Free slots
  logic                        freed_valid_q;
  slot_t                       freed_slot_q;
  slot_t                       free_top_q;
  logic       [IBUF_CNT_W-1:0] free_count_q;
  logic       [IBUF_CNT_W-1:0] fill_q;

  list_t      [   NUM_VCS-1:0] last_list_q;
  slot_t      [   NUM_VCS-1:0] last_before_q;
  logic                        read_valid_q;
  logic                        read_mark_q;
  logic                        address_valid_q;
  slot_t                       address_slot_q;
  logic                        address_mark_q;
  logic                        address_early_q;
  logic                        early_valid_q;
  list_t                       early_list_q;
  logic       [   NUM_VCS-1:0] release_q;

  // Write and pick decode
  list_t                       write_list;
  slot_info_t                  write_info;
  logic                        store;
  slot_t                       pop_slot;
  slot_t                       pop_link;
  logic                        pop_single;
  /* verilator lint_off UNUSEDSIGNAL */  // the mark of the slot read
  slot_info_t                  pop_info;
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

  // Free slots. A popped slot waits for its read in the address register and
  // then one cycle in the freed register, where a write can take it back
  // straight away. Its write then lands on the edge after its read.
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
  // arbiter sends an error tail instead. The tail bit of a slot behind the
  // front is kept beside the link that names it, so the mark also sets that
  // bit in the slot before it, which the VC remembers from its last write.
  list_t mark_list;
  slot_t mark_slot;
  slot_t mark_before;
  logic  mark_popped;
  logic  mark_unread;
  logic  mark_apply;

  assign mark_list   = last_list_q[front_buffer_trunc_vc];
  assign mark_slot   = list_tail_q[mark_list];
  assign mark_before = last_before_q[front_buffer_trunc_vc];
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
    assign link_marked = mark_apply && (mark_list == list_t'(l)) && (mark_slot != list_head_q[l])
        && (mark_before == list_head_q[l]);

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
        front_tail_q[l] <= next_tail_q[pop_slot] || link_marked;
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

  logic mark_behind_front;

  assign mark_behind_front = mark_apply && (mark_slot != list_head_q[mark_list]);

  for (genvar slot = 0; slot < IBUF_DEPTH; slot++) begin : g_slot
    logic link_append;
    logic link_free;
    logic info_write;
    logic info_mark;
    logic link_mark;

    assign link_append = append_link && (append_after == SLOT_W'(slot));
    assign link_free   = push_freed && (freed_slot_q == SLOT_W'(slot));
    assign info_write  = store && (alloc_slot == SLOT_W'(slot));
    assign info_mark   = mark_apply && (mark_slot == SLOT_W'(slot));
    assign link_mark   = mark_behind_front && (mark_before == SLOT_W'(slot));

    always_ff @(posedge clk) begin
      if (link_append) begin
        link_q[slot] <= alloc_slot;
      end else if (link_free) begin
        link_q[slot] <= free_top_q;
      end
    end

    always_ff @(posedge clk) begin
      if (link_append) begin
        next_tail_q[slot] <= write_info.tail;
      end else if (link_mark) begin
        next_tail_q[slot] <= 1'b1;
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
      freed_valid_q <= address_valid_q;
      if (address_valid_q) begin
        freed_slot_q <= address_slot_q;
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

  // List of the last flit written per VC, bypassed or stored, and the slot
  // before it in that list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_list_q   <= '0;
      last_before_q <= '0;
    end else if (front_buffer_valid) begin
      last_list_q[front_buffer_flit.vc]   <= write_list;
      last_before_q[front_buffer_flit.vc] <= append_after;
    end
  end

  // Early reads. The address registers hold the front of the early list, so
  // a pick of that list is read on the next edge. Its next front follows it
  // there while the list stays non-empty. Any other pick takes the registers
  // for its own slot, and no list is early in the cycle after it, so an early
  // read never lands on the same edge as the read of an earlier pick.
  logic  pop_early;
  logic  early_next;
  slot_t early_slot;
  slot_t read_slot;
  logic  read_next;

  assign pop_early = arbiter_buffer_pop && early_valid_q
      && (arbiter_buffer_pop_list == early_list_q);
  assign early_next = arbiter_buffer_pop ? (pop_early && !pop_single) : arbiter_buffer_early_valid;
  assign early_slot = arbiter_buffer_pop ? pop_link : list_head_q[arbiter_buffer_early_list];
  assign read_slot = (arbiter_buffer_pop && !pop_early) ? pop_slot : early_slot;
  assign read_next = (arbiter_buffer_pop && !pop_early) || early_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_q <= 1'b0;
      early_list_q  <= '0;
    end else if (fault_input_flush) begin
      early_valid_q <= 1'b0;
    end else begin
      early_valid_q <= early_next;
      if (!arbiter_buffer_pop) begin
        early_list_q <= arbiter_buffer_early_list;
      end
    end
  end

  // Read address stage. The slot leaves the free-list count here and comes
  // back through the freed register once it has been read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_valid_q <= 1'b0;
      address_slot_q  <= '0;
      address_mark_q  <= 1'b0;
      address_early_q <= 1'b0;
    end else begin
      address_valid_q <= arbiter_buffer_pop;
      address_early_q <= pop_early;
      if (arbiter_buffer_pop) begin
        address_slot_q <= pop_slot;
        address_mark_q <= pop_info.mark;
      end
    end
  end

  // Flit data, one RAM and one read address register per group
  logic      [FLIT_BITS-1:0] ram_write_data;
  logic      [FLIT_BITS-1:0] ram_read_data;
  int_flit_t                 read_flit;

  assign ram_write_data = front_buffer_flit;

  for (genvar group = 0; group < RAM_GROUPS; group++) begin : g_ram_group
    localparam int LSB = group * GROUP_BITS;
    localparam int WIDTH = (FLIT_BITS - LSB < GROUP_BITS) ? FLIT_BITS - LSB : GROUP_BITS;

    (* keep *) logic  read_enable_q;
    (* keep *) slot_t read_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_enable_q <= 1'b0;
      end else begin
        read_enable_q <= read_next;
      end
    end

    always_ff @(posedge clk) begin
      if (read_next) begin
        read_addr_q <= read_slot;
      end
    end

    klv_ram_1r1w #(
        .DEPTH(IBUF_DEPTH),
        .WIDTH(WIDTH)
    ) u_data_ram (
        .clk         (clk),
        .write_enable(store),
        .write_addr  (alloc_slot),
        .write_data  (ram_write_data[LSB+:WIDTH]),
        .read_enable (read_enable_q),
        .read_addr   (read_addr_q),
        .read_data   (ram_read_data[LSB+:WIDTH])
    );
  end

  // Read data stage, one edge after an early pick and two after any other
  logic read_late;

  assign read_late = address_valid_q && !address_early_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_mark_q  <= 1'b0;
    end else begin
      read_valid_q <= read_late || pop_early;
      if (pop_early) begin
        read_mark_q <= pop_info.mark;
      end else if (read_late) begin
        read_mark_q <= address_mark_q;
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
  assign buffer_arbiter_bypass_valid = front_buffer_valid;
  assign buffer_arbiter_bypass_flit  = front_buffer_flit;
  assign buffer_arbiter_read_valid   = read_valid_q;
  assign buffer_arbiter_read_flit    = read_flit;
  assign buffer_front_release        = release_q;
  assign buffer_arbiter_early_valid  = early_valid_q;
  assign buffer_arbiter_early_list   = early_list_q;

endmodule
