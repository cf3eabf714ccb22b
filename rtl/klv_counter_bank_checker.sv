// Counter bank checks: pending counts in range, register accesses spaced
module klv_counter_bank_checker
  import klv_pkg::*;
#(
    parameter  int NUM_COUNTERS = 4,
    parameter  int PENDING_MAX  = 8,
    localparam int PENDING_W    = $clog2(PENDING_MAX + 1),
    localparam int INDEX_W      = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   request_valid,
    input logic [     INDEX_W-1:0]                request_index,
    input logic [NUM_COUNTERS-1:0][PENDING_W-1:0] pending,
    input logic [NUM_COUNTERS-1:0]                count_event
);

  // A separate net keeps Verilator from flagging rst_n as used both
  // synchronously and asynchronously in the unit the checker is bound to.
  logic in_reset;

  assign in_reset = !rst_n;

  // The pending width assumes one register access in eight cycles at most
  localparam int MIN_SPACING = 8;
  localparam int SPACING_W = $clog2(MIN_SPACING + 1);

  logic [SPACING_W-1:0] since_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_request_q <= SPACING_W'(MIN_SPACING);
    end else if (request_valid) begin
      since_request_q <= SPACING_W'(1);
    end else if (int'(since_request_q) < MIN_SPACING) begin
      since_request_q <= since_request_q + SPACING_W'(1);
    end
  end

  request_spacing :
  assert property (@(posedge clk) disable iff (in_reset)
      !request_valid || int'(since_request_q) >= MIN_SPACING)
  else $error("counter access %0d cycles after the previous one", since_request_q);

  request_index_exists :
  assert property (@(posedge clk) disable iff (in_reset)
      !request_valid || int'(request_index) < NUM_COUNTERS)
  else $error("counter access to index %0d of %0d", request_index, NUM_COUNTERS);

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_pending
    pending_in_range :
    assert property (@(posedge clk) disable iff (in_reset) int'(pending[c]) <= PENDING_MAX)
    else $error("counter %0d pending count %0d above %0d", c, pending[c], PENDING_MAX);
  end

  // Corner cases reached
  read_meets_event :
  cover property (@(posedge clk) disable iff (in_reset)
      request_valid && count_event[request_index]);

  read_with_events_pending :
  cover property (@(posedge clk) disable iff (in_reset)
      request_valid && (pending[request_index] != '0));

endmodule

bind klv_counter_bank klv_counter_bank_checker #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .PENDING_MAX (PENDING_MAX)
) u_counter_bank_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .request_valid(request_valid_q),
    .request_index(request_index_q),
    .pending      (pending_q),
    .count_event  (count_event)
);
