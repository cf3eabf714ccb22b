// Range and refill checks for the class deficits of the output
module klv_queued_deficits_checker #(
    parameter int NUM_CLASSES = 4,
    parameter int WEIGHT_W    = 8,
    parameter int DEFICIT_W   = WEIGHT_W + 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_CLASSES-1:0][DEFICIT_W-1:0] deficit_q,
    input logic [NUM_CLASSES-1:0][ WEIGHT_W-1:0] weight,
    input logic [NUM_CLASSES-1:0]                class_active,
    input logic [NUM_CLASSES-1:0]                class_kept,
    input logic [NUM_CLASSES-1:0]                count_positive,
    input logic                                  refill
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  logic in_reset;

  assign in_reset = !rst_n;

  refill_only_when_no_active_class_is_positive :
  assert property (@(posedge clk) disable iff (in_reset)
      refill |-> (|class_active) && !(|(class_active & count_positive)))
  else $error("deficit refill with active %b and positive %b", class_active, count_positive);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    deficit_t quantum;

    assign quantum = (weight[c] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight[c]});

    // A kept class leaves a refill with at most one weight
    kept_class_at_most_one_weight :
    assert property (@(posedge clk) disable iff (in_reset) refill && class_kept[c] |=> ($signed(
        deficit_q[c]
    ) <= quantum) || $changed(
        weight[c]
    ))
    else $error("class %0d deficit %0d above its weight after a refill", c, $signed(deficit_q[c]));

    // A class that is neither served nor queued saves nothing
    idle_class_drops_to_zero :
    assert property (@(posedge clk) disable iff (in_reset) refill && !class_kept[c] |=> $signed(
        deficit_q[c]
    ) <= 0)
    else $error("idle class %0d keeps deficit %0d over a refill", c, $signed(deficit_q[c]));
  end

  // Corner case reached
  queued_class_kept_positive :
  cover property (@(posedge clk) disable iff (in_reset)
      refill && ((class_kept & ~class_active & count_positive) != '0));

endmodule

bind klv_queued_deficits klv_queued_deficits_checker #(
    .NUM_CLASSES(NUM_CLASSES),
    .WEIGHT_W   (WEIGHT_W),
    .DEFICIT_W  (DEFICIT_W)
) u_queued_deficits_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .deficit_q     (deficit_q),
    .weight        (weight),
    .class_active  (class_active),
    .class_kept    (class_kept),
    .count_positive(count_positive),
    .refill        (refill)
);
