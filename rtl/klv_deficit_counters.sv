// Signed deficit counters in flits, one per class, with refill by weight
//
// Every charged flit lowers its class by one. A class is active while it has
// a head waiting or had a flit charged in the previous cycle, so a class
// that streams a packet keeps its place in the rounds. The charge is taken
// from a register because the grant that makes it depends on the counts. Whenever some class is active and no active class
// is positive, every active class adds its weight and an idle positive class
// drops to zero. The refill uses the registered counts only, so it never
// waits for the grant that the counts decide. In a refill cycle the standing
// given to the arbiter is the count after the refill, because the choice
// made in that cycle would otherwise ignore the weights.
module klv_deficit_counters #(
    parameter  int NUM_CLASSES = 4,
    parameter  int WEIGHT_W    = 8,
    parameter  int DEFICIT_W   = WEIGHT_W + 2,
    localparam int CLASS_W     = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_CLASSES-1:0]               class_waiting,
    input  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight,
    input  logic                                 charge_valid,
    input  logic [    CLASS_W-1:0]               charge_class,
    output logic [NUM_CLASSES-1:0]               class_positive
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  deficit_t [NUM_CLASSES-1:0] deficit_q;
  logic     [NUM_CLASSES-1:0] count_positive;
  logic     [NUM_CLASSES-1:0] refill_positive;
  logic     [NUM_CLASSES-1:0] class_active;
  logic     [NUM_CLASSES-1:0] charged_q;
  logic                       refill;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_positive
    assign count_positive[c] = (deficit_q[c] > deficit_t'(0));
    assign class_positive[c] = refill ? refill_positive[c] : count_positive[c];
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_active
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        charged_q[c] <= 1'b0;
      end else begin
        charged_q[c] <= charge_valid && (charge_class == CLASS_W'(c));
      end
    end

    assign class_active[c] = class_waiting[c] || charged_q[c];
  end

  assign refill = (|class_active) && !(|(class_active & count_positive));

  // A weight of 0 is served as 1
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_deficit
    deficit_t quantum;
    deficit_t base;
    logic     charge;

    assign quantum = (weight[c] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight[c]});

    // A class that runs alone overdraws without limit, so the count stops at
    // the floor instead of wrapping to a large credit
    assign charge = charge_valid && (charge_class == CLASS_W'(c)) && (deficit_q[c] != DEFICIT_FLOOR);

    assign refill_positive[c] = class_active[c] && ((deficit_q[c] + quantum) > deficit_t'(0));

    always_comb begin
      base = deficit_q[c];
      if (refill && class_active[c]) begin
        base = deficit_q[c] + quantum;
      end else if (refill && count_positive[c]) begin
        base = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q[c] <= '0;
      end else if (charge || refill) begin
        deficit_q[c] <= charge ? base - deficit_t'(1) : base;
      end
    end
  end

endmodule
