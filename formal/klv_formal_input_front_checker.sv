// Flit outcome and credit checks of the input front harness, for simulation
module klv_formal_input_front_checker
  import klv_pkg::*;
#(
    parameter int NUM_VC = 2,
    parameter int SUM_W  = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   outcome_ok,
    input logic                   reason_ok,
    input logic                   no_credit_event,
    input logic [ NUM_VC-1:0]     committed_ok,
    input logic [ NUM_VC-1:0]     allotment_ok,
    input logic [  SUM_W-1:0]     committed_total,
    input logic [  SUM_W-1:0]     claimed_total,
    input logic [  SUM_W-1:0]     held_total
);

  flit_written_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_ok)
  else $error("input front: a flit was lost, written twice or both written and dropped");

  dropped_head_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n) reason_ok)
  else $error("input front: a head was dropped without a reason event");

  never_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !no_credit_event)
  else $error("input front: a flit sent on a held credit was counted as without credit");

  committed_covers_credits :
  assert property (@(posedge clk) disable iff (!rst_n) &committed_ok)
  else $error("input front: committed counts %b do not match credits, flits and held slots",
              committed_ok);

  allotment_kept :
  assert property (@(posedge clk) disable iff (!rst_n) &allotment_ok)
  else $error("input front: a VC committed past its allotment");

  buffer_never_overfilled :
  assert property (@(posedge clk) disable iff (!rst_n) int'(committed_total) <= IBUF_DEPTH)
  else $error("input front: %0d slots committed", committed_total);

  reservations_kept :
  assert property (@(posedge clk) disable iff (!rst_n) int'(claimed_total) <= IBUF_DEPTH)
  else $error("input front: %0d slots claimed with the reservations", claimed_total);

  held_fits :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_total) <= IBUF_DEPTH)
  else $error("input front: %0d flits held in the buffer", held_total);

endmodule

bind klv_formal_input_front klv_formal_input_front_checker #(
    .NUM_VC(NUM_VCS),
    .SUM_W (SUM_W)
) u_formal_input_front_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .outcome_ok     (outcome_ok),
    .reason_ok      (reason_ok),
    .no_credit_event(front_event.reason[REASON_NO_CREDIT]),
    .committed_ok   (committed_ok),
    .allotment_ok   (allotment_ok),
    .committed_total(committed_total),
    .claimed_total  (claimed_total),
    .held_total     (held_total)
);
