// Priority-class arbiter with round robin among equals
//
// A requester takes part only when no requester of a higher class is present,
// and the round-robin arbiter below picks among those that remain. The classes
// share one pointer, so a class that comes and goes does not reset the
// rotation of the others.
module klv_prio_arbiter #(
    parameter  int N         = 4,
    parameter  int NUM_PRIOS = 2,
    localparam int PRIO_W    = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1,
    localparam int INDEX_W   = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [      N-1:0]             req,
    input  logic [      N-1:0][PRIO_W-1:0] prio,
    input  logic                           advance,
    output logic [      N-1:0]             grant,
    output logic                           grant_valid,
    output logic [INDEX_W-1:0]             grant_index
);

  localparam int NUM_CODES = 2 ** PRIO_W;

  logic [NUM_CODES-1:0][N-1:0] class_req;
  logic [NUM_CODES-1:0]        class_present;
  logic [NUM_CODES-1:0]        higher_present;
  logic [        N-1:0]        eligible;

  // Classes with a requester
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      for (int i = 0; i < N; i++) begin
        class_req[code][i] = req[i] && (int'(prio[i]) == code);
      end
      class_present[code] = |class_req[code];
    end
  end

  // Classes above each code
  always_comb begin
    higher_present = '0;
    for (int code = NUM_CODES - 2; code >= 0; code--) begin
      higher_present[code] = higher_present[code+1] | class_present[code+1];
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      eligible[i] = req[i] && !higher_present[prio[i]];
    end
  end

  klv_rr_arbiter #(
      .N(N)
  ) u_round_robin (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

endmodule
