// Multi-queue flit buffer with shared slots
//
// DEPTH slots are shared by NUM_QUEUES queues. Each queue is a linked list of
// slot indices held in flops, and a free bitmap hands out the lowest free slot
// on a write. Flit data sits in a 1R1W RAM and metadata in flops, and each
// queue keeps a copy of its front metadata in a register, so every front is
// visible early in the cycle without a RAM read. A write into an empty queue shows
// as that queue's front in the same cycle, and if that front is also read in
// that cycle the flit passes through a bypass register without taking a slot.
// A user that never reads a flit in its write cycle clears READ_BYPASS, which
// removes that register. A user that reads a cycle after its pick looks past
// a front it has already picked at the flit behind it (second_valid,
// second_meta). Every stored slot that is not a front is also shown, by
// queue, with its metadata (slot_behind, slot_meta).
module klv_vc_buffer #(
    parameter  int DEPTH       = 16,
    parameter  int NUM_QUEUES  = 8,
    parameter  int WIDTH       = 512,
    parameter  int META_W      = 16,
    parameter  bit READ_BYPASS = 1'b1,
    localparam int QUEUE_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int SLOT_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W     = $clog2(DEPTH + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               write_valid,
    input  logic [   QUEUE_W-1:0]              write_queue,
    input  logic [    META_W-1:0]              write_meta,
    input  logic [     WIDTH-1:0]              write_data,
    output logic [NUM_QUEUES-1:0]              front_valid,
    output logic [NUM_QUEUES-1:0][ META_W-1:0] front_meta,
    output logic [NUM_QUEUES-1:0]              second_valid,
    output logic [NUM_QUEUES-1:0][ META_W-1:0] second_meta,
    input  logic                               read_valid,
    input  logic [   QUEUE_W-1:0]              read_queue,
    output logic [     WIDTH-1:0]              read_data,
    output logic [    META_W-1:0]              read_meta,
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] occupancy,
    output logic [NUM_QUEUES-1:0][  DEPTH-1:0] slot_behind,
    output logic [     DEPTH-1:0][ META_W-1:0] slot_meta
);

  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);

  logic [NUM_QUEUES-1:0][COUNT_W-1:0] count_q;
  logic [NUM_QUEUES-1:0][ SLOT_W-1:0] first_slot_q;
  logic [NUM_QUEUES-1:0][ SLOT_W-1:0] last_slot_q;
  logic [     DEPTH-1:0][ SLOT_W-1:0] next_slot_q;
  logic [     DEPTH-1:0][ META_W-1:0] slot_meta_q;
  logic [     DEPTH-1:0][QUEUE_W-1:0] slot_queue_q;
  logic [NUM_QUEUES-1:0][ META_W-1:0] front_meta_q;
  logic [     DEPTH-1:0]              free_q;

  logic [NUM_QUEUES-1:0]              queue_empty;
  logic [NUM_QUEUES-1:0]              write_hit;
  logic [NUM_QUEUES-1:0]              read_hit;
  logic                               pass_through;
  logic                               store;
  logic                               release_slot;
  logic [     DEPTH-1:0]              free_lowest;
  logic                               slot_free;
  logic [    SLOT_W-1:0]              write_slot;
  logic [    SLOT_W-1:0]              read_slot;
  logic [    META_W-1:0]              read_meta_q;
  logic [     WIDTH-1:0]              ram_read_data;

  // Queue fronts
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_front
    assign queue_empty[q] = (count_q[q] == '0);
    assign write_hit[q] = write_valid && (write_queue == QUEUE_W'(q));
    assign read_hit[q] = read_valid && (read_queue == QUEUE_W'(q));
    assign front_valid[q] = !queue_empty[q] || write_hit[q];
    assign front_meta[q] = queue_empty[q] ? write_meta : front_meta_q[q];
    assign second_valid[q] = (count_q[q] > ONE) || ((count_q[q] == ONE) && write_hit[q]);
    assign second_meta[q] = (count_q[q] == ONE) ? write_meta
                                                : slot_meta_q[next_slot_q[first_slot_q[q]]];
  end

  assign occupancy = count_q;

  // Stored slots behind each front
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_behind
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      assign slot_behind[q][slot] = !free_q[slot] && (slot_queue_q[slot] == QUEUE_W'(q))
          && (first_slot_q[q] != SLOT_W'(slot));
    end
  end

  assign slot_meta = slot_meta_q;

  // Write and read decode
  assign pass_through = READ_BYPASS && write_valid && read_valid
                        && (write_queue == read_queue) && queue_empty[write_queue];
  assign store = write_valid && !pass_through;
  assign release_slot = read_valid && !pass_through;
  assign read_slot = first_slot_q[read_queue];

  // Lowest free slot
  assign free_lowest = free_q & ~(free_q - DEPTH'(1));
  assign slot_free = |free_q;

  always_comb begin
    write_slot = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (free_lowest[slot]) begin
        write_slot = write_slot | SLOT_W'(slot);
      end
    end
  end

  // Free bitmap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (store || release_slot) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (store && write_slot == SLOT_W'(slot)) begin
          free_q[slot] <= 1'b0;
        end else if (release_slot && read_slot == SLOT_W'(slot)) begin
          free_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Slot metadata and links
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_meta_q  <= '0;
      slot_queue_q <= '0;
    end else if (store) begin
      slot_meta_q[write_slot]  <= write_meta;
      slot_queue_q[write_slot] <= write_queue;
    end
  end

  // The tail's link is written only while the queue holds a flit, because an
  // empty queue's last_slot_q is stale and may name another queue's slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
    end else if (store && !queue_empty[write_queue]) begin
      next_slot_q[last_slot_q[write_queue]] <= write_slot;
    end
  end

  // Per-queue list heads, tails and counts
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic store_hit;
    logic release_hit;
    logic take_write_slot;

    assign store_hit = store && write_hit[q];
    assign release_hit = release_slot && read_hit[q];

    // With one flit left, a pop and a push in the same cycle hand the head
    // straight to the new slot, because the old tail's link is being written.
    assign take_write_slot = store_hit && (queue_empty[q] || (release_hit && count_q[q] == ONE));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_slot_q[q] <= '0;
      end else if (take_write_slot) begin
        first_slot_q[q] <= write_slot;
      end else if (release_hit && count_q[q] != ONE) begin
        first_slot_q[q] <= next_slot_q[first_slot_q[q]];
      end
    end

    // The metadata behind the front is looked up from flops in parallel, so
    // the read only selects it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        front_meta_q[q] <= '0;
      end else if (take_write_slot) begin
        front_meta_q[q] <= write_meta;
      end else if (release_hit && count_q[q] != ONE) begin
        front_meta_q[q] <= slot_meta_q[next_slot_q[first_slot_q[q]]];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_slot_q[q] <= '0;
      end else if (store_hit) begin
        last_slot_q[q] <= write_slot;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[q] <= '0;
      end else if (store_hit != release_hit) begin
        count_q[q] <= store_hit ? count_q[q] + ONE : count_q[q] - ONE;
      end
    end
  end

  // Flit data. The RAM is written on every write while a slot is free, also
  // when the flit passes straight through, so its enable never waits for the
  // read grant. A passed flit leaves its slot free.
  klv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_data_ram (
      .clk         (clk),
      .write_enable(write_valid && slot_free),
      .write_addr  (write_slot),
      .write_data  (write_data),
      .read_enable (release_slot),
      .read_addr   (read_slot),
      .read_data   (ram_read_data)
  );

  // Read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_meta_q <= '0;
    end else if (read_valid) begin
      read_meta_q <= front_meta[read_queue];
    end
  end

  assign read_meta = read_meta_q;

  if (READ_BYPASS) begin : g_read_bypass
    logic             read_bypass_q;
    logic [WIDTH-1:0] bypass_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bypass_q <= 1'b0;
      end else if (read_valid) begin
        read_bypass_q <= pass_through;
      end
    end

    always_ff @(posedge clk) begin
      if (pass_through) begin
        bypass_data_q <= write_data;
      end
    end

    assign read_data = read_bypass_q ? bypass_data_q : ram_read_data;
  end else begin : g_no_read_bypass
    assign read_data = ram_read_data;
  end

endmodule
