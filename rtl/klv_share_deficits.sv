// Deficit counters of the fair shares, with the standing of the next round
//
// One signed count in flits per requester, refilled by its weight and charged
// per flit, like klv_deficit_counters. The allocator that uses them picks the
// next owner one packet ahead, while the last owner of a round still holds a
// positive count, so the refill comes after the pick. When no requester is
// positive we therefore rank by the count the next refill will give, or a
// requester whose share is spent would win its turn by round robin. The
// owner that sends its tail is ranked with that flit already counted
// (positive_charged). A requester whose heads wait out of sight, behind a
// flit that belongs to another set of counts, stays in the rounds, so it
// keeps its turns until its heads come to the front.
module klv_share_deficits #(
    parameter  int N         = 8,
    parameter  int WEIGHT_W  = 4,
    parameter  int DEFICIT_W = WEIGHT_W + 4,
    localparam int INDEX_W   = (N > 1) ? $clog2(N) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [      N-1:0]               active,
    input  logic [      N-1:0]               hidden,
    input  logic [      N-1:0]               requesting,
    input  logic [      N-1:0][WEIGHT_W-1:0] weight,
    input  logic                             charge_valid,
    input  logic [INDEX_W-1:0]               charge_index,
    output logic [      N-1:0]               positive,
    output logic [      N-1:0]               positive_charged
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  deficit_t [N-1:0] deficit_q;
  logic     [N-1:0] count_positive;
  logic     [N-1:0] refill_positive;
  logic     [N-1:0] count_spare;
  logic     [N-1:0] refill_spare;
  logic     [N-1:0] charged_q;
  logic     [N-1:0] live;
  logic             refill;
  logic             ahead;

  // Requesters that take part in the rounds
  for (genvar i = 0; i < N; i++) begin : g_live
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        charged_q[i] <= 1'b0;
      end else begin
        charged_q[i] <= charge_valid && (charge_index == INDEX_W'(i));
      end
    end

    assign live[i] = active[i] || hidden[i] || charged_q[i];
  end

  assign refill = (|live) && !(|(live & count_positive));
  assign ahead  = !(|(requesting & count_positive));

  // Standing, after the refill to come when no requester is positive
  for (genvar i = 0; i < N; i++) begin : g_positive
    assign count_positive[i] = (deficit_q[i] > deficit_t'(0));
    assign positive[i] = (refill || ahead) ? refill_positive[i] : count_positive[i];
    assign count_spare[i] = (deficit_q[i] > deficit_t'(1));
    assign positive_charged[i] = (refill || ahead) ? refill_spare[i] : count_spare[i];
  end

  // A weight of 0 is served as 1
  for (genvar i = 0; i < N; i++) begin : g_deficit
    deficit_t quantum;
    deficit_t base;
    logic     charge;

    assign quantum = (weight[i] == '0) ? deficit_t'(1) : deficit_t'({1'b0, weight[i]});

    // A requester alone overdraws without limit, so the count stops at the
    // floor instead of wrapping
    assign charge = charge_valid && (charge_index == INDEX_W'(i)) && (deficit_q[i] != DEFICIT_FLOOR);

    assign refill_positive[i] = live[i] && ((deficit_q[i] + quantum) > deficit_t'(0));
    assign refill_spare[i] = live[i] && ((deficit_q[i] + quantum) > deficit_t'(1));

    always_comb begin
      base = deficit_q[i];
      if (refill && live[i]) begin
        base = deficit_q[i] + quantum;
      end else if (refill && count_positive[i]) begin
        base = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q[i] <= '0;
      end else if (charge || refill) begin
        deficit_q[i] <= charge ? base - deficit_t'(1) : base;
      end
    end
  end

endmodule
