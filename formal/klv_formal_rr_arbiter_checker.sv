// Bounded wait of the round-robin arbiter harness, for simulation
module klv_formal_rr_arbiter_checker #(
    parameter int N      = 4,
    parameter int WAIT_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [N-1:0]             req,
    input logic                     advance,
    input logic [N-1:0]             grant,
    input logic [N-1:0][WAIT_W-1:0] wait_count
);

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("round-robin grant without a request");

  for (genvar i = 0; i < N; i++) begin : g_bound
    // Requests are held until granted, so N-1 lost advances are followed by a win
    wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (req[i] && wait_count[i] == WAIT_W'(N - 1) && advance && (req != '0)) |-> grant[i])
    else $error("requester %0d passed over %0d times", i, N);
  end

endmodule

bind klv_formal_rr_arbiter klv_formal_rr_arbiter_checker #(
    .N     (N),
    .WAIT_W(WAIT_W)
) u_formal_rr_arbiter_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .advance   (advance),
    .grant     (grant),
    .wait_count(wait_q)
);
