// Range and refill checks for the class deficit counters
module klv_deficit_counters_checker #(
    parameter int NUM_CLASSES = 4,
    parameter int WEIGHT_W    = 8,
    parameter int DEFICIT_W   = WEIGHT_W + 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] deficit_q,
    input logic [NUM_CLASSES-1:0]                class_active,
    input logic [NUM_CLASSES-1:0]                count_positive,
    input logic                                  refill
);

  localparam logic signed [DEFICIT_W-1:0] CEILING = DEFICIT_W'(2 ** WEIGHT_W - 1);

  logic in_reset;

  assign in_reset = !rst_n;

  refill_only_when_no_active_class_is_positive :
  assert property (@(posedge clk) disable iff (in_reset)
      refill |-> (|class_active) && !(|(class_active & count_positive)))
  else $error("deficit refill with active %b and positive %b", class_active, count_positive);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic signed [DEFICIT_W-1:0] count;

    assign count = deficit_q[c];

    // A refill only adds to a count at or below zero
    deficit_at_most_one_weight :
    assert property (@(posedge clk) disable iff (in_reset) count <= CEILING)
    else $error("class %0d deficit %0d above one weight", c, count);
  end

endmodule

bind klv_deficit_counters klv_deficit_counters_checker #(
    .NUM_CLASSES(NUM_CLASSES),
    .WEIGHT_W   (WEIGHT_W),
    .DEFICIT_W  (DEFICIT_W)
) u_deficit_counters_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .deficit_q     (deficit_q),
    .class_active  (class_active),
    .count_positive(count_positive),
    .refill        (refill)
);
