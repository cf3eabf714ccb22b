// Token-weighted round-robin arbiter
//
// Each requester holds tokens loaded from its weight, and a weight of 0 loads
// one token. Requesters with tokens go before those without, round robin among
// themselves, and a grant taken with advance spends one token of the winner.
// When no requester has a token left, a granted advance reloads every index
// from its weight and spends the winner's first token at once.
module klv_wrr_arbiter #(
    parameter  int N        = 4,
    parameter  int WEIGHT_W = 4,
    localparam int INDEX_W  = (N > 1) ? $clog2(N) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [      N-1:0]               req,
    input  logic [      N-1:0][WEIGHT_W-1:0] weight,
    input  logic                             advance,
    output logic [      N-1:0]               grant,
    output logic                             grant_valid,
    output logic [INDEX_W-1:0]               grant_index
);

  logic [N-1:0][WEIGHT_W-1:0] tokens_q;
  logic [N-1:0][WEIGHT_W-1:0] tokens_next;
  logic [N-1:0]               tokens_enable;
  logic [N-1:0]               has_token;
  logic [N-1:0]               req_with_token;
  logic                       reload;
  logic [N-1:0]               eligible;

  // Requesters with tokens first
  always_comb begin
    for (int i = 0; i < N; i++) begin
      has_token[i] = |tokens_q[i];
    end
  end

  assign req_with_token = req & has_token;
  assign reload         = !(|req_with_token);
  assign eligible       = reload ? req : req_with_token;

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

  // Token spend and reload
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic [WEIGHT_W-1:0] start_tokens;
      start_tokens = reload ? weight[i] : tokens_q[i];
      if (reload && (weight[i] == '0)) begin
        start_tokens = WEIGHT_W'(1);
      end
      tokens_next[i]   = start_tokens - WEIGHT_W'(grant[i]);
      tokens_enable[i] = advance && grant_valid && (reload || grant[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (tokens_enable[i]) begin
          tokens_q[i] <= tokens_next[i];
        end
      end
    end
  end

endmodule
