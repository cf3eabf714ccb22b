// Credit grant checks of the input front
module klv_input_front_credit_checker
  import klv_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   link_up,
    input allot_t [     NUM_VCS-1:0]              cfg_allotment,
    input logic   [     NUM_VCS-1:0]              grant,
    input logic   [     NUM_VCS-1:0][ALLOT_W-1:0] committed_q,
    input logic   [     NUM_VCS-1:0][ALLOT_W-1:0] reservation_q,
    input logic   [     NUM_VCS-1:0][ALLOT_W-1:0] allotment_q,
    input logic   [ALLOT_W+VC_W-1:0]              total_now,
    input logic   [ALLOT_W+VC_W-1:0]              claim_now,
    input logic   [             1:0]              settle_q,
    input logic   [     NUM_VCS-1:0][ALLOT_W-1:0] outstanding_q,
    input logic                                   link_up_s2,
    input logic   [     NUM_VCS-1:0][        1:0] freed
);

  // A separate net keeps Verilator from flagging rst_n as both a synchronous
  // and an asynchronous reset of the unit.
  logic in_reset;

  assign in_reset = !rst_n;

  // Grants. An allotment write reaches the grant rule one cycle after the pins.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_grant
    grant_within_allotment :
    assert property (@(posedge clk) disable iff (in_reset) grant[v] |-> committed_q[v] < $past(
        cfg_allotment[v]
    ))
    else
      $error(
          "VC %0d granted with %0d committed, allotment %0d",
          v,
          committed_q[v],
          $past(
              cfg_allotment[v]
          )
      );

    committed_covers_outstanding :
    assert property (@(posedge clk) disable iff (in_reset) committed_q[v] >= outstanding_q[v])
    else $error("VC %0d committed %0d below outstanding %0d", v, committed_q[v], outstanding_q[v]);

    committed_never_negative :
    assert property (@(posedge clk) disable iff (in_reset)
        int'(committed_q[v]) + int'(grant[v]) >=
        int'(freed[v]) + (link_up_s2 ? 0 : int'(outstanding_q[v])))
    else $error("VC %0d committed count would go below zero", v);
  end

  // The grant rule against sums taken straight from the per-VC counts
  localparam int SUM_W = ALLOT_W + VC_W + 1;

  logic [SUM_W-1:0] true_total;
  logic [SUM_W-1:0] true_claim;
  logic [SUM_W-1:0] grant_count;
  logic [SUM_W-1:0] shared_grant_count;

  always_comb begin
    true_total = '0;
    true_claim = '0;
    grant_count = '0;
    shared_grant_count = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      true_total = true_total + SUM_W'(committed_q[v]);
      true_claim = true_claim + SUM_W'((committed_q[v] > reservation_q[v]) ? committed_q[v] :
                                       reservation_q[v]);
      grant_count = grant_count + SUM_W'(grant[v]);
      shared_grant_count = shared_grant_count +
          SUM_W'(grant[v] && (committed_q[v] >= reservation_q[v]));
    end
  end

  sums_track_counts :
  assert property (@(posedge clk) disable iff (in_reset)
      link_up_s2 && (settle_q == '0) |->
      (SUM_W'(total_now) == true_total) && (SUM_W'(claim_now) == true_claim))
  else
    $error(
        "running sums %0d and %0d, counts give %0d and %0d",
        total_now,
        claim_now,
        true_total,
        true_claim
    );

  grants_fit_buffer :
  assert property (@(posedge clk) disable iff (in_reset)
      (|grant) |-> int'(true_total) + int'(grant_count) <= IBUF_DEPTH)
  else $error("%0d credits granted with %0d committed", grant_count, true_total);

  grants_fit_shared_pool :
  assert property (@(posedge clk) disable iff (in_reset)
      (shared_grant_count != '0) |-> int'(true_claim) + int'(shared_grant_count) <= IBUF_DEPTH)
  else $error("%0d shared credits granted with %0d claimed", shared_grant_count, true_claim);

  // Corner cases reached
  logic [NUM_VCS-1:0] held_by_total;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_held_by_total
    assign held_by_total[v] = (committed_q[v] < allotment_q[v]) &&
        (committed_q[v] < reservation_q[v]) && (int'(total_now) >= IBUF_DEPTH);
  end

  grant_held_by_buffer_total :
  cover property (@(posedge clk) disable iff (in_reset) link_up && (held_by_total != '0));

  link_drops_with_packet_open :
  cover property (@(posedge clk) disable iff (in_reset) $fell(link_up) && (outstanding_q != '0));

endmodule

bind klv_input_front_credit klv_input_front_credit_checker u_credit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .cfg_allotment(cfg_allotment),
    .grant        (grant),
    .committed_q  (committed_q),
    .reservation_q(reservation_q),
    .allotment_q  (allotment_q),
    .total_now    (total_now),
    .claim_now    (claim_now),
    .settle_q     (settle_q),
    .outstanding_q(outstanding_q),
    .link_up_s2   (link_up_s2),
    .freed        (freed)
);
