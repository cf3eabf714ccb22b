// Class deficit counters that keep the standing of classes queued out of sight
//
// These are the counters of klv_deficit_counters for a point whose queues
// carry several classes, where a head can sit behind a flit of another class
// and nobody can serve it yet. The refill still comes when no class that can
// be served now is positive. A class with a head anywhere in the queues keeps
// its count at a refill and takes its weight too, up to one weight, so a
// class held back behind another saves up at most one round.
module klv_queued_deficits #(
    parameter  int NUM_CLASSES = 4,
    parameter  int WEIGHT_W    = 8,
    parameter  int DEFICIT_W   = WEIGHT_W + 2,
    localparam int CLASS_W     = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_CLASSES-1:0]               class_waiting,
    input  logic [NUM_CLASSES-1:0]               class_queued,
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
  logic     [NUM_CLASSES-1:0] class_kept;
  logic     [NUM_CLASSES-1:0] charged_q;
  logic                       refill;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_positive
    assign count_positive[c] = (deficit_q[c] > deficit_t'(0));
    assign class_positive[c] = refill ? refill_positive[c] : count_positive[c];
  end

  // Servable classes and classes that keep their place
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_active
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        charged_q[c] <= 1'b0;
      end else begin
        charged_q[c] <= charge_valid && (charge_class == CLASS_W'(c));
      end
    end

    assign class_active[c] = class_waiting[c] || charged_q[c];
    assign class_kept[c]   = class_active[c] || class_queued[c];
  end

  assign refill = (|class_active) && !(|(class_active & count_positive));

  // A weight of 0 is served as 1
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_deficit
    deficit_t quantum;
    deficit_t sum;
    deficit_t base;
    logic     charge;

    assign quantum = (weight[c] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight[c]});

    // A class that runs alone overdraws without limit, so the count stops at
    // the floor instead of wrapping to a large credit
    assign charge = charge_valid && (charge_class == CLASS_W'(c)) && (deficit_q[c] != DEFICIT_FLOOR);

    assign sum = deficit_q[c] + quantum;
    assign refill_positive[c] = class_kept[c] && (sum > deficit_t'(0));

    // Only a class that cannot be served is positive at a refill, and it
    // stops at one weight. A class with no head here saves nothing, and pays
    // back what it overdrew at its weight per round as if it were waiting.
    always_comb begin
      base = deficit_q[c];
      if (refill && class_kept[c]) begin
        base = count_positive[c] ? quantum : sum;
      end else if (refill) begin
        base = (sum > deficit_t'(0)) ? deficit_t'(0) : sum;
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
