// Formal harness of the round-robin arbiter: bounded wait of a held request
//
// A request, once raised, is held here until it is granted on an advance,
// which is how every user of the arbiter treats it. We count the advances
// that go to someone else while a request waits and prove that no more than
// N-1 of them pass before it wins.
module klv_formal_rr_arbiter #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int WAIT_W  = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance
);

  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(N - 1);

  logic [      N-1:0]             req;
  logic [      N-1:0]             grant;
  logic                           grant_valid;
  logic [INDEX_W-1:0]             grant_index;
  logic [      N-1:0]             pending_q;
  logic [      N-1:0][WAIT_W-1:0] wait_q;

  // Held requests
  assign req = request | pending_q;

  klv_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Waiting time in lost advances
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic won;
    logic lost;

    assign won  = advance && grant[i];
    assign lost = advance && grant_valid && req[i] && !grant[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[i] <= 1'b0;
      end else begin
        pending_q[i] <= req[i] && !won;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (won) begin
        wait_q[i] <= '0;
      end else if (lost && wait_q[i] != '1) begin
        wait_q[i] <= wait_q[i] + WAIT_W'(1);
      end
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      grant_one_hot : assert ((grant & (grant - N'(1))) == '0);
      grant_requested : assert ((grant & ~req) == '0);
      grant_when_asked : assert (grant_valid == (req != '0));
      grant_index_matches : assert (!grant_valid || grant[grant_index]);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_bound
    always_ff @(posedge clk) begin
      if (rst_n) begin
        wait_bounded : assert (wait_q[i] <= WAIT_LIMIT);
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (advance && grant[i] && (wait_q[i] == WAIT_LIMIT));
      end
    end
  end
`endif

endmodule
