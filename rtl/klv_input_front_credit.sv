// Credit grant of one input port
//
// We keep a committed count per VC (credits outstanding, flits on their way
// through the front and flits held in the buffer) and grant a credit while the
// VC is below its allotment, the buffer total has room and the VC is below its
// reservation or the shared pool has room. The totals behind that rule are
// rebuilt from the counts every cycle with the latest changes added on top,
// and near the limits only one VC is granted per cycle.
module klv_input_front_credit
  import klv_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 link_up,
    input  logic                 link_up_s2,
    input  logic                 fault_input_flush,
    input  allot_t [NUM_VCS-1:0] cfg_allotment,
    input  allot_t [NUM_VCS-1:0] cfg_reservation,
    // Flits taken per VC, and slots freed by drops and buffer releases
    input  logic   [NUM_VCS-1:0] arrival,
    input  logic   [NUM_VCS-1:0] drop_here,
    input  logic   [NUM_VCS-1:0] drop_late,
    input  logic   [NUM_VCS-1:0] buffer_front_release,
    output logic   [NUM_VCS-1:0] credit_outstanding,
    output logic   [NUM_VCS-1:0] rx_credit
);

  localparam int SUM_W = ALLOT_W + VC_W;
  localparam int DELTA_W = VC_W + 3;
  localparam int NUM_PAIRS = NUM_VCS / 2;
  localparam int FREED_W = 2;
  localparam int EXCESS_W = 2;

  // Credit returns per VC
  logic [NUM_VCS-1:0][FREED_W-1:0] freed;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_freed
    assign freed[v] = FREED_W'(drop_here[v]) + FREED_W'(drop_late[v]) +
        FREED_W'(buffer_front_release[v]);
  end

  // Totals for the grant rule. The claimed count is the sum over VCs of
  // max(committed, reservation), which is below IBUF_DEPTH exactly when the
  // shared pool has room. We rebuild both sums from the per-VC counts every
  // cycle, which takes two cycles, and add the changes made since on top, so
  // no wide add sits behind the grant. A reservation write or the link going
  // down moves the counts without such a change, so grants pause for two
  // cycles until the rebuilt sums catch up.
  logic        [  NUM_VCS-1:0][ALLOT_W-1:0] committed_q;
  logic        [  NUM_VCS-1:0][ALLOT_W-1:0] outstanding_q;
  logic        [  NUM_VCS-1:0][ALLOT_W-1:0] reservation_q;
  logic        [  NUM_VCS-1:0][ALLOT_W-1:0] allotment_q;
  logic        [NUM_PAIRS-1:0][  SUM_W-1:0] pair_total_q;
  logic        [NUM_PAIRS-1:0][  SUM_W-1:0] pair_claim_q;
  logic        [    SUM_W-1:0]              base_total_q;
  logic        [    SUM_W-1:0]              base_claim_q;
  logic signed [  DELTA_W-1:0]              delta_total_q;
  logic signed [  DELTA_W-1:0]              delta_claim_q;
  logic        [    SUM_W-1:0]              total_now;
  logic        [    SUM_W-1:0]              claim_now;
  logic        [    SUM_W-1:0]              base_total_next;
  logic        [    SUM_W-1:0]              base_claim_next;

  function automatic logic [SUM_W-1:0] claim_of(input logic [ALLOT_W-1:0] committed,
                                                input logic [ALLOT_W-1:0] reservation);
    return SUM_W'((committed > reservation) ? committed : reservation);
  endfunction

  function automatic logic [SUM_W-1:0] widen(input logic signed [DELTA_W-1:0] delta);
    return SUM_W'(delta);
  endfunction

  assign total_now = base_total_q + widen(delta_total_q);
  assign claim_now = base_claim_q + widen(delta_claim_q);

  always_comb begin
    base_total_next = widen(delta_total_q);
    base_claim_next = widen(delta_claim_q);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      base_total_next = base_total_next + pair_total_q[pair];
      base_claim_next = base_claim_next + pair_claim_q[pair];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_total_q <= '0;
      pair_claim_q <= '0;
      base_total_q <= '0;
      base_claim_q <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        pair_total_q[pair] <= SUM_W'(committed_q[2*pair]) + SUM_W'(committed_q[2*pair+1]);
        pair_claim_q[pair] <= claim_of(
            committed_q[2*pair], reservation_q[2*pair]
        ) + claim_of(
            committed_q[2*pair+1], reservation_q[2*pair+1]
        );
      end
      base_total_q <= base_total_next;
      base_claim_q <= base_claim_next;
    end
  end

  // Grant decision
  logic               reservation_change;
  logic [        1:0] settle_q;
  logic               grant_enable;
  logic               room_total;
  logic               room_shared;
  logic               wide_open;
  logic [NUM_VCS-1:0] eligible;
  logic [NUM_VCS-1:0] grant;
  logic [NUM_VCS-1:0] single_grant;
  logic               single_grant_valid;
  logic [NUM_VCS-1:0] grant_q;

  assign reservation_change = (cfg_reservation != reservation_q);
  assign grant_enable = link_up && link_up_s2 && (settle_q == '0);
  assign room_total = (total_now < SUM_W'(IBUF_DEPTH));
  assign room_shared = (claim_now < SUM_W'(IBUF_DEPTH));
  assign wide_open = (total_now <= SUM_W'(IBUF_DEPTH - NUM_VCS)) &&
      (claim_now <= SUM_W'(IBUF_DEPTH - NUM_VCS));

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_eligible
    assign eligible[v] = grant_enable && room_total &&
        (committed_q[v] < allotment_q[v]) &&
        ((committed_q[v] < reservation_q[v]) || room_shared);
  end

  // Near the limits one VC at a time, so that the totals cannot overshoot
  klv_rr_arbiter #(
      .N(NUM_VCS)
  ) u_grant_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (!wide_open && single_grant_valid),
      .grant      (single_grant),
      .grant_valid(single_grant_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the grant is used one-hot
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign grant = wide_open ? eligible : single_grant;

  // The allotment is taken from a register, because the compare and the
  // delta sums behind the grant leave too little of the cycle for the wire
  // from the register block. A write reaches the grants one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_q <= '0;
      reservation_q <= '0;
      settle_q <= '1;
      grant_q <= '0;
    end else begin
      allotment_q <= cfg_allotment;
      if (reservation_change) begin
        reservation_q <= cfg_reservation;
      end
      settle_q <= {settle_q[0], reservation_change || !link_up_s2};
      grant_q  <= grant;
    end
  end

  assign rx_credit = grant_q & {NUM_VCS{link_up}};

  // Committed and outstanding counts, and the change of the totals
  logic        [NUM_VCS-1:0]               claim_at_or_above;
  logic        [NUM_VCS-1:0][EXCESS_W-1:0] excess;
  logic signed [DELTA_W-1:0]               delta_total_next;
  logic signed [DELTA_W-1:0]               delta_claim_next;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_committed
    logic [ALLOT_W-1:0] above_reservation;

    assign claim_at_or_above[v] = (committed_q[v] >= reservation_q[v]);
    assign above_reservation = committed_q[v] - reservation_q[v];
    assign excess[v] = (above_reservation > ALLOT_W'(3)) ? EXCESS_W'(3) :
        above_reservation[EXCESS_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_q[v]   <= '0;
        outstanding_q[v] <= '0;
      end else if (fault_input_flush) begin
        committed_q[v]   <= '0;
        outstanding_q[v] <= '0;
      end else if (!link_up_s2) begin
        committed_q[v]   <= committed_q[v] - outstanding_q[v] - ALLOT_W'(freed[v]);
        outstanding_q[v] <= '0;
      end else begin
        committed_q[v]   <= committed_q[v] + ALLOT_W'(grant[v]) - ALLOT_W'(freed[v]);
        outstanding_q[v] <= outstanding_q[v] + ALLOT_W'(grant[v]) - ALLOT_W'(arrival[v]);
      end
    end

    assign credit_outstanding[v] = (outstanding_q[v] != '0);
  end

  // Above its reservation a VC's claim moves with its committed count, and a
  // fall stops at the reservation.
  always_comb begin
    int total_change;
    int claim_change;
    total_change = 0;
    claim_change = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      int net;
      int floor;
      net = int'(grant[v]) - int'(freed[v]);
      floor = -int'(excess[v]);
      total_change = total_change + net;
      if (claim_at_or_above[v]) begin
        claim_change = claim_change + ((net > floor) ? net : floor);
      end
    end
    delta_total_next = DELTA_W'(total_change);
    delta_claim_next = DELTA_W'(claim_change);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_total_q <= '0;
      delta_claim_q <= '0;
    end else begin
      delta_total_q <= delta_total_next;
      delta_claim_q <= delta_claim_next;
    end
  end

endmodule
