// Grant checks shared by the arbiters
module klv_arbiter_checker #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic [      N-1:0] grant,
    input logic               grant_valid,
    input logic [INDEX_W-1:0] grant_index
);

  // A separate net keeps Verilator from flagging rst_n as used both
  // synchronously and asynchronously in the unit the checker is bound to.
  logic in_reset;

  assign in_reset = !rst_n;

  grant_one_hot :
  assert property (@(posedge clk) disable iff (in_reset) (grant & (grant - N'(1))) == '0)
  else $error("arbiter grant is not one-hot: %b", grant);

  grant_to_requester :
  assert property (@(posedge clk) disable iff (in_reset) (grant & ~req) == '0)
  else $error("arbiter grant %b outside requests %b", grant, req);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid == (|req))
  else $error("arbiter grant_valid %b with requests %b", grant_valid, req);

  grant_valid_matches :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid == (|grant))
  else $error("arbiter grant_valid %b with grant %b", grant_valid, grant);

  grant_index_matches :
  assert property (@(posedge clk) disable iff (in_reset) !grant_valid || grant[grant_index])
  else $error("arbiter grant_index %0d with grant %b", grant_index, grant);

endmodule

bind klv_rr_arbiter klv_arbiter_checker #(
    .N(N)
) u_arbiter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);

bind klv_prio_arbiter klv_arbiter_checker #(
    .N(N)
) u_arbiter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);

bind klv_wrr_arbiter klv_arbiter_checker #(
    .N(N)
) u_arbiter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);

bind klv_dwrr_arbiter klv_arbiter_checker #(
    .N(N)
) u_arbiter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);
