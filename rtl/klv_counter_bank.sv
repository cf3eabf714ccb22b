// Event counters of one tile, kept in a RAM
//
// Each counter has a small pending count in flops that takes its events, and
// a scan retires one pending count per cycle into the RAM word by read, add
// and write back. A read or clear from the register block takes the scan's
// slot for one cycle and runs down the same pipeline, so the value returned is
// the RAM word plus the pending count at that cycle, and an event in that
// cycle stays pending for the next access. Two write-back registers forward
// sums that have not reached the RAM yet. A few counters also take a bulk
// amount in one cycle (the flits and packets of a port-reset flush) into a
// wider pending count.
module klv_counter_bank
  import klv_pkg::*;
#(
    parameter  int NUM_COUNTERS = NUM_BANK_COUNTERS,
    parameter  int WIDTH        = COUNTER_W,
    localparam int INDEX_W      = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  port_t                                                 port_id,
    input  counter_request_t                                      counter_request,
    input  logic             [ NUM_COUNTERS-1:0]                  count_event,
    input  logic                                                  count_bulk_valid,
    input  logic             [NUM_BANK_BULK-1:0][BANK_BULK_W-1:0] count_bulk,
    output logic             [        WIDTH-1:0]                  counter_value
);

  // The scan comes back to a counter within NUM_COUNTERS slots plus those
  // taken by register accesses, at most one in eight cycles, and a counter
  // takes at most one event per cycle.
  localparam int PENDING_MAX = NUM_COUNTERS + NUM_COUNTERS / 4 + 4;
  localparam int PENDING_W = $clog2(PENDING_MAX + 1);

  // A port takes at least 35 cycles from one flush to the next, so a scan
  // round sees at most three flushes; we leave room for four
  localparam int BULK_MAX = (1 << BANK_BULK_W) - 1;
  localparam int BULK_PENDING_MAX = PENDING_MAX + 4 * BULK_MAX;
  localparam int BULK_PENDING_W = $clog2(BULK_PENDING_MAX + 1);

  function automatic int bulk_lane(input int counter);
    for (int lane = 0; lane < NUM_BANK_BULK; lane++) begin
      if (bank_bulk_counter(lane) == counter) begin
        return lane;
      end
    end
    return -1;
  endfunction

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic valid;
    logic clear;
    logic reply;
    logic stale;
    index_t index;
    logic [BULK_PENDING_W-1:0] pending;
  } operation_t;

  typedef struct packed {
    logic valid;
    index_t index;
    logic [WIDTH-1:0] value;
  } write_back_t;

  // Register access for this tile
  logic   request_valid_q;
  logic   request_clear_q;
  index_t request_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_clear_q <= 1'b0;
      request_index_q <= '0;
    end else begin
      request_valid_q <= counter_request.valid && (counter_request.port == port_id);
      if (counter_request.valid) begin
        request_clear_q <= counter_request.clear;
        request_index_q <= index_t'(counter_request.index);
      end
    end
  end

  // Issue, the register access first
  index_t scan_q;
  index_t issue_index;

  assign issue_index = request_valid_q ? request_index_q : scan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else if (!request_valid_q) begin
      scan_q <= (int'(scan_q) == NUM_COUNTERS - 1) ? '0 : scan_q + index_t'(1);
    end
  end

  // Pending counts. A word not written since reset is stale and reads as 0,
  // so the RAM needs no clearing pass after reset.
  logic        [NUM_COUNTERS-1:0][BULK_PENDING_W-1:0] pending_q;
  logic        [NUM_COUNTERS-1:0]                     stale_q;
  write_back_t                                        write_q;
  write_back_t                                        write_prev_q;

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_pending
    localparam int Lane = bulk_lane(c);

    logic issued;

    assign issued = (issue_index == index_t'(c));

    if (Lane >= 0) begin : g_bulk
      logic [BULK_PENDING_W-1:0] count_q;
      logic [BULK_PENDING_W-1:0] amount;

      assign amount = BULK_PENDING_W'(count_event[c])
                      + (count_bulk_valid ? BULK_PENDING_W'(count_bulk[Lane]) : '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (issued) begin
          count_q <= amount;
        end else if (count_event[c] || count_bulk_valid) begin
          count_q <= count_q + amount;
        end
      end

      assign pending_q[c] = count_q;
    end else begin : g_single
      logic [PENDING_W-1:0] count_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (issued) begin
          count_q <= PENDING_W'(count_event[c]);
        end else if (count_event[c]) begin
          count_q <= count_q + PENDING_W'(1);
        end
      end

      assign pending_q[c] = BULK_PENDING_W'(count_q);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[c] <= 1'b1;
      end else if (write_q.valid && write_q.index == index_t'(c)) begin
        stale_q[c] <= 1'b0;
      end
    end
  end

  operation_t operation_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_s1_q <= '0;
    end else begin
      operation_s1_q.valid   <= 1'b1;
      operation_s1_q.clear   <= request_valid_q && request_clear_q;
      operation_s1_q.reply   <= request_valid_q;
      operation_s1_q.stale   <= stale_q[issue_index];
      operation_s1_q.index   <= issue_index;
      operation_s1_q.pending <= pending_q[issue_index];
    end
  end

  // Counter words
  logic [WIDTH-1:0] ram_read_data;

  klv_ram_1r1w #(
      .DEPTH(NUM_COUNTERS),
      .WIDTH(WIDTH)
  ) u_counter_ram (
      .clk         (clk),
      .write_enable(write_q.valid),
      .write_addr  (write_q.index),
      .write_data  (write_q.value),
      .read_enable (1'b1),
      .read_addr   (issue_index),
      .read_data   (ram_read_data)
  );

  // Add, with the two sums still on their way to the RAM forwarded. The
  // stale bit was sampled at issue and is only trusted when no write-back of
  // the same word is in flight, which the forward covers.
  logic [WIDTH-1:0] stored;
  logic [WIDTH-1:0] total;

  always_comb begin
    if (write_q.valid && write_q.index == operation_s1_q.index) begin
      stored = write_q.value;
    end else if (write_prev_q.valid && write_prev_q.index == operation_s1_q.index) begin
      stored = write_prev_q.value;
    end else if (operation_s1_q.stale) begin
      stored = '0;
    end else begin
      stored = ram_read_data;
    end
  end

  assign total = stored + WIDTH'(operation_s1_q.pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= '0;
      write_prev_q <= '0;
    end else begin
      write_q.valid <= operation_s1_q.valid;
      write_q.index <= operation_s1_q.index;
      write_q.value <= operation_s1_q.clear ? '0 : total;
      write_prev_q  <= write_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_value <= '0;
    end else if (operation_s1_q.reply) begin
      counter_value <= total;
    end
  end

endmodule
