// Link ownership and credit checks of the output port harness, for simulation
module klv_formal_output_checker
  import klv_pkg::*;
#(
    parameter int ALLOT         = 4,
    parameter int SUM_W         = 10,
    parameter bit LINK_TOGGLE   = 1'b0,
    parameter int BODY_WAIT_MAX = 24
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_read,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_valid,
    input logic [  NUM_VCS-1:0]              spend,
    input logic [  NUM_VCS-1:0][ALLOT_W-1:0] credit,
    input logic [  NUM_VCS-1:0][  SUM_W-1:0] credit_total,
    input logic [  NUM_VCS-1:0]              tx_on_vc,
    input logic                              tx_head,
    input logic [    ROW_W-1:0]              tx_row,
    input logic [  NUM_VCS-1:0]              link_open,
    input logic [  NUM_VCS-1:0][  ROW_W-1:0] link_owner,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] body_wait_over
);

  read_of_front :
  assert property (@(posedge clk) disable iff (!rst_n) (front_read & ~front_valid) == '0)
  else $error("output allocator read an empty column buffer queue");

  body_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || LINK_TOGGLE) body_wait_over == '0)
  else $error("body flit with a credit passed over more than %0d times", BODY_WAIT_MAX);

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
    spend_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n || LINK_TOGGLE) spend[w] |-> (credit[w] != '0))
    else $error("flit sent on VC %0d without a credit", w);

    credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n || LINK_TOGGLE)
        credit_total[w] == SUM_W'(ALLOT))
    else $error("VC %0d credits plus flits in flight are %0d, not %0d", w, credit_total[w], ALLOT);

    head_opens :
    assert property (@(posedge clk) disable iff (!rst_n) tx_on_vc[w] |-> (tx_head == !link_open[w]))
    else $error("VC %0d head inside an open packet, or body flit outside one", w);

    one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tx_on_vc[w] && link_open[w]) |-> (tx_row == link_owner[w]))
    else $error("VC %0d carries row %0d inside a packet of row %0d", w, tx_row, link_owner[w]);
  end

endmodule

bind klv_formal_output klv_formal_output_checker #(
    .ALLOT        (ALLOT),
    .SUM_W        (SUM_W),
    .LINK_TOGGLE  (LINK_TOGGLE),
    .BODY_WAIT_MAX(BODY_WAIT_MAX)
) u_formal_output_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .front_read    (front_read),
    .front_valid   (front_valid_q),
    .spend         (spend_s11),
    .credit        (port_estimator_credit),
    .credit_total  (credit_total),
    .tx_on_vc      (tx_on_vc),
    .tx_head       (tx_head),
    .tx_row        (tx_data[ROW_W-1:0]),
    .link_open     (link_open_q),
    .link_owner    (link_owner_q),
    .body_wait_over(body_wait_over)
);
