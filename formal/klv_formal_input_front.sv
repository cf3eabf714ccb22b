// Formal harness of the input front: every flit written or counted as dropped, credits conserved
//
// A link partner sends any flit on a VC for which it holds a credit, with a
// header whose length and classes it picks freely, so framing errors are
// included. The route unit is a two-stage delay that routes or drops each
// head at will, and the input buffer returns a slot for any flit it holds.
// Each flit the partner sends must come out of stage 4 four cycles later as
// exactly one buffer write or one counted drop, and the committed count of
// every VC must cover its outstanding credits and held flits.
module klv_formal_input_front
  import klv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        send_request,
    input vc_t                         send_vc,
    input logic                        send_head,
    input logic                        send_tail,
    input logic                        send_poison,
    input logic    [              1:0] send_length,
    input logic                        send_mclass,
    input sclass_t                     send_class,
    input logic                        route_drop,
    input logic    [              1:0] route_reason,
    input port_t                       route_port,
    input vc_t                         route_vc,
    input logic    [      NUM_VCS-1:0] release_request,
    input logic    [NUM_VCS-1:0][ 2:0] config_allotment,
    input logic    [NUM_VCS-1:0][ 2:0] config_reservation,
    input logic    [              1:0] config_timeout,
    input logic    [              1:0] config_role
);

  localparam int COUNT_W = 4;
  localparam int SUM_W = COUNT_W + 3;
  localparam int PIPE_STAGES = 4;
  localparam logic [NUM_REASONS-1:0] STAGE2_REASONS = NUM_REASONS'(
      (1 << REASON_NO_CREDIT) | (1 << REASON_ORPHAN_FLIT) | (1 << REASON_BAD_LENGTH)
      | (1 << REASON_BAD_VC) | (1 << REASON_CLASS_MISMATCH));
  localparam logic [NUM_REASONS-1:0] ROUTE_REASONS = NUM_REASONS'(
      (1 << REASON_UNROUTABLE) | (1 << REASON_ROUTE_ERROR) | (1 << REASON_ORDERED_DEAD));

  typedef struct packed {
    logic valid;
    vc_t  vc;
    logic head;
    logic stage2_reason;
  } sent_t;

  // Configuration, taken during reset and held
  logic         [NUM_VCS-1:0][ALLOT_W-1:0] allotment_q;
  logic         [NUM_VCS-1:0][ALLOT_W-1:0] reservation_q;
  logic         [TIMEOUT_W-1:0]            timeout_q;
  port_role_e                              role_q;
  logic         [  SUM_W-1:0]              reservation_sum;
  cfg_global_t                             cfg_global;
  cfg_port_t                               cfg_port;

  always_comb begin
    reservation_sum = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      reservation_sum = reservation_sum + SUM_W'(config_reservation[v]);
    end
  end

  // Reservations that do not fit the buffer together are not a legal setting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= TIMEOUT_W'(config_timeout);
      role_q    <= port_role_e'(config_role);
      for (int v = 0; v < NUM_VCS; v++) begin
        allotment_q[v]   <= ALLOT_W'(config_allotment[v]);
        reservation_q[v] <= (reservation_sum <= SUM_W'(IBUF_DEPTH)) ? ALLOT_W'(config_reservation[v])
                                                                     : '0;
      end
    end
  end

  always_comb begin
    cfg_global = CFG_GLOBAL_RESET;
    cfg_global.input_timeout = timeout_q;
    cfg_global.port_role = '0;
    cfg_global.port_role[0] = role_q;
    cfg_port = '0;
    cfg_port.allotment = allotment_q;
    cfg_port.reservation = reservation_q;
  end

  // Link partner
  logic    [NUM_VCS-1:0][COUNT_W-1:0] partner_credit_q;
  logic                               rx_valid;
  header_t                            send_header;
  logic    [NUM_VCS-1:0]              rx_credit;

  assign rx_valid = send_request && (partner_credit_q[send_vc] != '0);

  always_comb begin
    send_header        = '0;
    send_header.length = LEN_W'(send_length);
    send_header.mclass = send_mclass;
    send_header.sclass = send_class;
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_partner
    logic sent_here;

    assign sent_here = rx_valid && (send_vc == vc_t'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partner_credit_q[v] <= '0;
      end else begin
        partner_credit_q[v] <= partner_credit_q[v] + COUNT_W'(rx_credit[v]) - COUNT_W'(sent_here);
      end
    end
  end

  // Route unit stand-in
  logic                                   route_valid_s2;
  header_t                                route_header_s2;
  vc_t                                    route_vc_s2;
  logic    [1:0]                          route_valid_q;
  reason_e                                route_reason_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_valid_q <= '0;
    end else begin
      route_valid_q <= {route_valid_q[0], route_valid_s2};
    end
  end

  always_comb begin
    case (route_reason)
      2'd0: route_reason_s4 = REASON_ROUTE_ERROR;
      2'd1: route_reason_s4 = REASON_ORDERED_DEAD;
      default: route_reason_s4 = REASON_UNROUTABLE;
    endcase
  end

  // Input buffer stand-in
  logic      [NUM_VCS-1:0][COUNT_W-1:0] held_q;
  logic      [NUM_VCS-1:0]              release_credit;
  logic                                 buffer_valid;
  int_flit_t                            buffer_flit;
  logic                                 trunc_valid;
  vc_t                                  trunc_vc;
  in_event_t                            front_event;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_buffer
    logic written_here;

    assign written_here = buffer_valid && (buffer_flit.vc == vc_t'(v));
    assign release_credit[v] = release_request[v] && (held_q[v] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[v] <= '0;
      end else begin
        held_q[v] <= held_q[v] + COUNT_W'(written_here) - COUNT_W'(release_credit[v]);
      end
    end
  end

  klv_input_front u_front (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .port_id                 ('0),
      .link_up                 (1'b1),
      .fault_input_end         (1'b0),
      .fault_input_flush       (1'b0),
      .rx_valid                (rx_valid),
      .rx_head                 (send_head),
      .rx_tail                 (send_tail),
      .rx_poison               (send_poison),
      .rx_vc                   (send_vc),
      .rx_data                 (FLIT_W'(send_header)),
      .rx_credit               (rx_credit),
      .cfg_global              (cfg_global),
      .cfg_port                (cfg_port),
      .front_route_valid_s2    (route_valid_s2),
      .front_route_header_s2   (route_header_s2),
      .front_route_vc_s2       (route_vc_s2),
      .route_front_valid_s4    (route_valid_q[1]),
      .route_front_port_s4     (route_port),
      .route_front_vc_s4       (route_vc),
      .route_front_drop_s4     (route_drop),
      .route_front_reason_s4   (route_reason_s4),
      .front_buffer_valid      (buffer_valid),
      .front_buffer_flit       (buffer_flit),
      .front_buffer_trunc_valid(trunc_valid),
      .front_buffer_trunc_vc   (trunc_vc),
      .buffer_front_release    (release_credit),
      .front_event             (front_event)
  );

  // Flits on their way through the front, with the stage 2 reason seen
  sent_t [PIPE_STAGES:1] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q[1] <= '{valid: rx_valid, vc: send_vc, head: send_head, stage2_reason: 1'b0};
      sent_q[2] <= sent_q[1];
      sent_q[3] <= sent_q[2];
      sent_q[3].stage2_reason <= |(front_event.reason & STAGE2_REASONS);
      sent_q[4] <= sent_q[3];
    end
  end

  // Stage 4 outcome of the oldest flit
  sent_t oldest;
  logic  written_now;
  logic  dropped_now;
  logic  outcome_ok;
  logic  reason_ok;

  assign oldest = sent_q[PIPE_STAGES];
  assign written_now = buffer_valid && (buffer_flit.vc == oldest.vc);
  assign dropped_now = front_event.drop && (front_event.drop_vc == oldest.vc);
  assign outcome_ok = oldest.valid ? (written_now != dropped_now)
                                   : (!buffer_valid && !front_event.drop);
  assign reason_ok = !(oldest.valid && oldest.head && dropped_now)
                     || oldest.stage2_reason || |(front_event.reason & ROUTE_REASONS);

  // Credit accounting per VC
  logic [NUM_VCS-1:0][SUM_W-1:0] covered;
  logic [NUM_VCS-1:0][SUM_W-1:0] on_the_way;
  logic [NUM_VCS-1:0]            committed_ok;
  logic [NUM_VCS-1:0]            allotment_ok;
  logic [  SUM_W-1:0]            committed_total;
  logic [  SUM_W-1:0]            claimed_total;
  logic [  SUM_W-1:0]            held_total;

  always_comb begin
    committed_total = '0;
    claimed_total   = '0;
    held_total      = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      covered[v] = SUM_W'(partner_credit_q[v]) + SUM_W'(rx_credit[v]) + SUM_W'(held_q[v]);
      on_the_way[v] = '0;
      for (int s = 1; s <= PIPE_STAGES; s++) begin
        on_the_way[v] = on_the_way[v] + SUM_W'(sent_q[s].valid && (sent_q[s].vc == vc_t'(v)));
      end
      committed_ok[v] = (SUM_W'(u_front.u_credit.committed_q[v]) >= covered[v])
                        && (SUM_W'(u_front.u_credit.committed_q[v]) <= covered[v] + on_the_way[v]);
      allotment_ok[v] = (u_front.u_credit.committed_q[v] <= allotment_q[v]);
      committed_total = committed_total + SUM_W'(u_front.u_credit.committed_q[v]);
      claimed_total = claimed_total + SUM_W'((u_front.u_credit.committed_q[v] > reservation_q[v])
                                             ? u_front.u_credit.committed_q[v] : reservation_q[v]);
      held_total = held_total + SUM_W'(held_q[v]);
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker. They and
  // the lemmas below are checked in the cycle itself rather than at the next
  // edge, so that k-induction assumes them on every step it unrolls.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      flit_written_or_dropped : assert (outcome_ok);
      dropped_head_has_reason : assert (reason_ok);
      never_without_credit : assert (!front_event.reason[REASON_NO_CREDIT]);
      committed_covers_credits : assert (&committed_ok);
      allotment_kept : assert (&allotment_ok);
      buffer_never_overfilled : assert (committed_total <= SUM_W'(IBUF_DEPTH));
      reservations_kept : assert (claimed_total <= SUM_W'(IBUF_DEPTH));
      held_fits : assert (held_total <= SUM_W'(IBUF_DEPTH));
    end
  end

  // Strengthening for the unbounded proof: the front's own counts and
  // pipeline against the partner and the flits sent
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_lemma
    always_comb begin
      if (rst_n) begin
        outstanding_lemma :
        assert (SUM_W'(u_front.u_credit.outstanding_q[v])
                == SUM_W'(partner_credit_q[v]) + SUM_W'(rx_credit[v])
                + SUM_W'(sent_q[1].valid && (sent_q[1].vc == vc_t'(v))));
        committed_lemma :
        assert (SUM_W'(u_front.u_credit.committed_q[v]) == SUM_W'(u_front.u_credit.outstanding_q[v])
                + SUM_W'(u_front.slot_s3.forward && u_front.slot_s3.vc == vc_t'(v))
                + SUM_W'(u_front.slot_s4.forward && u_front.slot_s4.vc == vc_t'(v))
                + SUM_W'(buffer_valid && buffer_flit.vc == vc_t'(v)) + SUM_W'(held_q[v]));
        timer_lemma :
        assert (u_front.idle_cycles_q[v] == '0 || u_front.idle_cycles_q[v] < timeout_q);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      sums_lemma :
      assert (!(u_front.link_up_s2 && (u_front.u_credit.settle_q == '0))
              || ((SUM_W'(u_front.u_credit.total_now) == committed_total)
                  && (SUM_W'(u_front.u_credit.claim_now) == claimed_total)));
      config_lemma :
      assert ((!u_front.link_up_s2
               || (u_front.u_credit.allotment_q == allotment_q
                   && u_front.u_credit.reservation_q == reservation_q))
              && timeout_q <= TIMEOUT_W'(3)
              && SUM_W'(reservation_q[0]) + SUM_W'(reservation_q[1]) <= SUM_W'(IBUF_DEPTH)
              && allotment_q[0] <= ALLOT_W'(7) && allotment_q[1] <= ALLOT_W'(7));
      reason_s3_lemma :
      assert (!(sent_q[2].valid && sent_q[2].head && u_front.drop_s3)
              || |(front_event.reason & STAGE2_REASONS));
      reason_s4_lemma :
      assert (!(sent_q[3].valid && sent_q[3].head && u_front.drop_s4) || sent_q[3].stage2_reason);
      start_lemma :
      assert (u_front.link_up_s2 || (committed_total == '0 && held_total == '0
              && partner_credit_q == '0 && u_front.u_credit.outstanding_q == '0 && !sent_q[1].valid
              && !sent_q[2].valid && !sent_q[3].valid && !sent_q[4].valid
              && u_front.u_credit.grant_q == '0 && u_front.u_credit.delta_total_q == '0
              && u_front.u_credit.delta_claim_q == '0));
      link_stage_lemma :
      assert ((u_front.link_valid_s2 == sent_q[1].valid)
              && (!sent_q[1].valid || (u_front.link_vc_s2 == sent_q[1].vc)));
      stage3_lemma :
      assert ((u_front.drop_s3 || u_front.slot_s3.forward) == sent_q[2].valid
              && (!sent_q[2].valid || (u_front.slot_s3.vc == sent_q[2].vc))
              && (!u_front.drop_s3 || (u_front.drop_vc_s3 == sent_q[2].vc)));
      stage4_lemma :
      assert ((u_front.drop_s4 || u_front.slot_s4.forward) == sent_q[3].valid
              && (!sent_q[3].valid || (u_front.slot_s4.vc == sent_q[3].vc))
              && (!u_front.drop_s4 || (u_front.drop_vc_s4 == sent_q[3].vc))
              && !(u_front.drop_s4 && u_front.slot_s4.forward)
              && (!u_front.slot_s4.forward || (u_front.slot_s4.head == sent_q[3].head)));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (oldest.valid && oldest.head && dropped_now && oldest.stage2_reason);
      cover (oldest.valid && oldest.head && dropped_now && !oldest.stage2_reason);
      cover (held_total == SUM_W'(IBUF_DEPTH));
      cover (trunc_valid);
      cover (u_front.u_credit.committed_q[0] > reservation_q[0] && reservation_q[1] != '0);
    end
  end
`endif

endmodule
