// Output allocator of one port: link VC ownership and the per-flit pick
//
// A head at the front of column buffer k, queue w, asks for link VC w, and
// the winner owns that VC until its tail has been picked. While a packet
// streams we already choose the next owner, so a head from another row goes
// out on the cycle after the tail, and with nobody waiting the last owner
// stays parked on the VC for its own next head. The next owner is chosen by
// escalation first, then by class deficit, then by a deficit per row and
// class refilled with the row's requester count, so every input of a hotspot
// gets the same share of its class whatever its row. At the owner's tail the
// head queued behind it competes against that choice by the same rule, and
// keeps the VC if it ranks higher. Escalated heads go in the order they
// escalated and take the place of a next owner that is not escalated. A head
// escalates by its stamp, by its wait here, or when its subswitch reports its
// column VC lifted, and once that lift ends the row takes the link VC at the
// next tail for the escalated head on its way. Every cycle one flit is picked
// among the link VCs whose owner has a flit and a credit, by escalation,
// class deficit and tokens loaded from the requester count of the VC summed
// over all rows. When the link drops with a packet open on the wire, the
// owner keeps its VC until the rest of that packet has been thrown away.
//
// The pick is registered and the column buffer reads the flit in the next
// cycle, so no buffer state waits for the arbiters. For that one cycle the
// allocator sees the flit behind a picked front in its place.
module klv_output_alloc
  import klv_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       link_up,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_front_valid,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_front_head,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_front_tail,
    input  sclass_t [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_front_class,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0][  CBUF_CNT_W-1:0] buffer_alloc_occupancy,
    input  stamp_t  [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_front_stamp,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_second_valid,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_second_head,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_second_tail,
    input  sclass_t [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_second_class,
    input  stamp_t  [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   buffer_alloc_second_stamp,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0][NUM_SCLASSES-1:0] buffer_alloc_queued,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0][  REQCOUNT_W-1:0] colch_alloc_reqcount,
    input  logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   colch_alloc_lifted,
    input  logic    [NUM_SCLASSES-1:0][WEIGHT_W-1:0]                   cfg_class_weight,
    input  logic    [       AGE_W-1:0]                                 cfg_age_threshold,
    input  stamp_t                                                     age_cutoff,
    input  logic    [     NUM_VCS-1:0]                                 port_alloc_credit_ok,
    output logic    [   TILE_ROWS-1:0]                                 alloc_buffer_read_valid,
    output vc_t                                                        alloc_buffer_read_vc,
    output logic                                                       alloc_port_grant_valid_s11,
    output logic    [       ROW_W-1:0]                                 alloc_port_grant_row_s11,
    output vc_t                                                        alloc_port_grant_vc_s11,
    output logic                                                       alloc_port_grant_tail_s11,
    output logic                                                       alloc_port_grant_discard_s11,
    output logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   alloc_colbuf_credit,
    output logic    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                   alloc_colbuf_blocked
);

  typedef logic [ROW_W-1:0] row_t;

  // Flits a waiting packet may hold in its column buffer when not blocked
  localparam int NEXT_FILL = (CBUF_DEPTH / 4 > 2) ? CBUF_DEPTH / 4 - 1 : 1;

  // Flits a waiting packet may hold while nothing else of its row is here
  localparam int ALONE_FILL = (CBUF_DEPTH / 2 > 1) ? CBUF_DEPTH / 2 : 1;
  localparam int ROW_DEFICIT_W = REQCOUNT_W + 4;
  localparam int TOKEN_W = REQCOUNT_W + ROW_W;

  typedef enum logic [1:0] {
    VC_FREE    = 2'd0,
    VC_OWNED   = 2'd1,
    VC_OPEN    = 2'd2,
    VC_DISCARD = 2'd3
  } vc_state_e;

  // Per link VC: state, owner row and the owner chosen to follow it
  typedef struct packed {
    vc_state_e state;
    row_t      owner;
    logic      next_valid;
    row_t      next_owner;
  } link_vc_t;

  link_vc_t [     NUM_VCS-1:0]                               link_vc_q;

  logic     [     NUM_VCS-1:0]                               held;
  row_t     [     NUM_VCS-1:0]                               owner;
  logic     [     NUM_VCS-1:0]                               next_valid;
  row_t     [     NUM_VCS-1:0]                               next_owner;
  logic     [     NUM_VCS-1:0]                               owner_front_valid;
  logic     [     NUM_VCS-1:0]                               owner_front_tail;
  logic     [     NUM_VCS-1:0]                               send_request;
  logic     [     NUM_VCS-1:0]                               discard_request;
  sclass_t  [     NUM_VCS-1:0]                               owner_class;
  sclass_t  [     NUM_VCS-1:0]                               owner_class_q;
  sclass_t  [     NUM_VCS-1:0]                               owner_packet_class;

  // Requester counts, escalation and class deficits
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0][REQCOUNT_W-1:0] reqcount_q;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 head_waiting;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 escalated;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 age_escalated;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 head_leaves;
  logic     [NUM_SCLASSES-1:0][WEIGHT_W-1:0]                 class_weight_q;
  logic     [       AGE_W-1:0]                               age_threshold_q;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 column_lifted_q;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 column_lifted_d;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 lift_ended;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 coming_q;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 coming;
  logic     [     NUM_VCS-1:0][ TOKEN_W-1:0]                 vc_reqcount_q;
  logic     [     NUM_VCS-1:0]                               lifted;
  logic     [     NUM_VCS-1:0]                               owner_lifted_q;
  logic     [   TILE_ROWS-1:0]                               row_streaming;
  logic     [NUM_SCLASSES-1:0]                               class_waiting;
  logic     [NUM_SCLASSES-1:0]                               class_queued;
  logic     [NUM_SCLASSES-1:0]                               class_positive;
  logic                                                      charge_valid;
  sclass_t                                                   charge_class;

  // Flit tokens per link VC
  logic     [     NUM_VCS-1:0][ TOKEN_W-1:0]                 tokens_q;
  logic     [     NUM_VCS-1:0]                               has_token;
  logic     [     NUM_VCS-1:0]                               switch_request;
  logic     [     NUM_VCS-1:0][         2:0]                 switch_standing;
  logic                                                      token_reload;

  logic     [     NUM_VCS-1:0]                               switch_grant;
  logic                                                      switch_valid;
  vc_t                                                       switch_vc;
  row_t                                                      switch_row;
  logic                                                      switch_discard;

  // Fronts as the pick sees them. The flit picked in the cycle before is
  // still at its front until the read, so that queue shows the flit behind it.
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_valid;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_head;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_tail;
  sclass_t  [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_class;
  stamp_t   [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_stamp;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy;
  logic     [   TILE_ROWS-1:0]                               pick_read;
  logic     [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 pending;

  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_front
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      assign pending[k][w] = alloc_port_grant_valid_s11 && (alloc_port_grant_row_s11 == row_t'(k))
          && (alloc_port_grant_vc_s11 == vc_t'(w));

      assign front_valid[k][w] = pending[k][w] ? buffer_alloc_second_valid[k][w]
                                               : buffer_alloc_front_valid[k][w];
      assign front_head[k][w] = pending[k][w] ? buffer_alloc_second_head[k][w]
                                              : buffer_alloc_front_head[k][w];
      assign front_tail[k][w] = pending[k][w] ? buffer_alloc_second_tail[k][w]
                                              : buffer_alloc_front_tail[k][w];
      assign front_class[k][w] = pending[k][w] ? buffer_alloc_second_class[k][w]
                                               : buffer_alloc_front_class[k][w];
      assign front_stamp[k][w] = pending[k][w] ? buffer_alloc_second_stamp[k][w]
                                               : buffer_alloc_front_stamp[k][w];
      assign occupancy[k][w] = buffer_alloc_occupancy[k][w] - CBUF_CNT_W'(pending[k][w]);
    end
  end

  // Owner requests
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_request
    assign held[w] = (link_vc_q[w].state == VC_OWNED) || (link_vc_q[w].state == VC_OPEN);
    assign owner[w] = link_vc_q[w].owner;
    assign next_valid[w] = link_vc_q[w].next_valid;
    assign next_owner[w] = link_vc_q[w].next_owner;
    assign owner_front_valid[w] = front_valid[owner[w]][w];
    assign owner_front_tail[w] = front_tail[owner[w]][w];
    assign owner_class[w] = front_class[owner[w]][w];

    assign send_request[w] = link_up && held[w] && owner_front_valid[w] && port_alloc_credit_ok[w];
    assign discard_request[w] = (link_vc_q[w].state == VC_DISCARD) && owner_front_valid[w];

    // Class of the owner's packet, kept over the cycles its queue is empty
    assign owner_packet_class[w] = owner_front_valid[w] ? owner_class[w] : owner_class_q[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_class_q[w] <= '0;
      end else begin
        owner_class_q[w] <= owner_packet_class[w];
      end
    end
  end

  // Requester counts and lifted column VCs from the subswitches, registered
  // here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqcount_q      <= '0;
      column_lifted_q <= '0;
    end else begin
      reqcount_q      <= colch_alloc_reqcount;
      column_lifted_q <= colch_alloc_lifted;
    end
  end

  // Inputs waiting for or holding each link VC, summed over the rows. A link
  // VC that carries one input must get one share of the link, not one share
  // per row that holds it.
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc_reqcount
    logic [TOKEN_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int row = 0; row < TILE_ROWS; row++) begin
        sum = sum + TOKEN_W'(reqcount_q[row][w]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vc_reqcount_q[w] <= '0;
      end else begin
        vc_reqcount_q[w] <= sum;
      end
    end
  end

  // Escalated heads on their way. The subswitch drops its lift of column VC
  // (k, w) only when the escalated head that waited for it goes onto the
  // column channel behind the holder's tail, and that head is in queue (k, w)
  // here before the end of the lift arrives. While the queue holds it, the
  // row takes link VC w at the next tail. The mark ends with the first head
  // picked from the queue after the lift, which is the escalated head unless
  // the holder had not started on the link by then, and it never outlives an
  // empty queue, so a parked VC is not held for a head that has gone.
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_coming_row
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_coming_vc
      logic head_picked;

      assign head_picked = pick_read[k] && switch_grant[w] && front_head[k][w];
      assign lift_ended[k][w] = column_lifted_d[k][w] && !column_lifted_q[k][w];
      assign coming[k][w] = (coming_q[k][w] || lift_ended[k][w]) && front_valid[k][w];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          column_lifted_d[k][w] <= 1'b0;
          coming_q[k][w]        <= 1'b0;
        end else begin
          column_lifted_d[k][w] <= column_lifted_q[k][w];
          coming_q[k][w]        <= link_up && coming[k][w] && !head_picked;
        end
      end
    end
  end

  // Wait of every head, from its stamp and at this column buffer front. A
  // head whose column VC an escalated head waits for is escalated here too.
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_wait_row
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_wait_vc
      assign head_waiting[k][w] = front_valid[k][w] && front_head[k][w];

      assign head_leaves[k][w]  = pick_read[k] && switch_grant[w];

      /* verilator lint_off PINCONNECTEMPTY */  // the stamp came with the head
      klv_escalation_check #(
          .STAMPED(1'b1)
      ) u_escalation (
          .clk       (clk),
          .rst_n     (rst_n),
          .waiting   (head_waiting[k][w]),
          .clear     (!head_waiting[k][w] || head_leaves[k][w]),
          .threshold (age_threshold_q),
          .age_cutoff(age_cutoff),
          .stamp     (front_stamp[k][w]),
          .escalated (age_escalated[k][w]),
          .count     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign escalated[k][w] = age_escalated[k][w] || (head_waiting[k][w] && column_lifted_q[k][w]);
    end
  end

  // An escalated head lifts the packet that holds its link VC, and so does a
  // lifted column VC whose packet streams here. The owner stays lifted until
  // its tail. The subswitch drops its lift as soon as the escalated head
  // behind the owner takes the column VC, while the rest of the owner's packet
  // still sits in the column buffer ahead of that head.
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_lift
    logic [TILE_ROWS-1:0] escalated_vc;
    logic                 owner_lifted_next;

    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
      assign escalated_vc[k] = escalated[k][w];
    end

    assign lifted[w] = (|escalated_vc) || (held[w] && column_lifted_q[owner[w]][w])
        || owner_lifted_q[w];

    // Cleared by the tail, a dropped link, or an owner replaced before its head left
    assign owner_lifted_next = lifted[w] && held[w] && link_up
        && !(switch_grant[w] && owner_front_tail[w])
        && !((link_vc_q[w].state == VC_OWNED) && !owner_front_valid[w]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_lifted_q[w] <= 1'b0;
      end else begin
        owner_lifted_q[w] <= owner_lifted_next;
      end
    end
  end

  // Class deficits, charged per flit sent. An owner with a flit to send
  // keeps its class active, so a body that lost a cycle is still refilled.
  // A class whose heads sit behind a flit of another class keeps its count.
  always_comb begin
    class_waiting = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (head_waiting[k][w]) begin
          class_waiting[front_class[k][w]] = 1'b1;
        end
      end
    end
    for (int w = 0; w < NUM_VCS; w++) begin
      if (send_request[w]) begin
        class_waiting[owner_class[w]] = 1'b1;
      end
    end
  end

  always_comb begin
    class_queued = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        class_queued = class_queued | buffer_alloc_queued[k][w];
      end
    end
  end

  // Class weights and age threshold, on registers of our own because they
  // reach every front and deficit of the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_weight_q  <= CFG_GLOBAL_RESET.class_weight;
      age_threshold_q <= CFG_GLOBAL_RESET.age_threshold;
    end else begin
      class_weight_q  <= cfg_class_weight;
      age_threshold_q <= cfg_age_threshold;
    end
  end

  assign charge_valid = switch_valid && !discard_request[switch_vc];
  assign charge_class = owner_class[switch_vc];

  klv_queued_deficits #(
      .NUM_CLASSES(NUM_SCLASSES),
      .WEIGHT_W   (WEIGHT_W)
  ) u_class_deficit (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_waiting (class_waiting),
      .class_queued  (class_queued),
      .weight        (class_weight_q),
      .charge_valid  (charge_valid),
      .charge_class  (charge_class),
      .class_positive(class_positive)
  );

  // Switch pick over the link VCs: escalation, class deficit, then tokens
  // loaded from the owner's requester count
  assign switch_request = send_request | discard_request;

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_switch_standing
    assign has_token[w] = (tokens_q[w] != '0);
    assign switch_standing[w] = {lifted[w], class_positive[owner_class[w]], has_token[w]};
  end

  assign token_reload = !(|(switch_request & has_token));

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_tokens
    logic [TOKEN_W-1:0] start;

    always_comb begin
      start = token_reload ? vc_reqcount_q[w] : tokens_q[w];
      if (token_reload && (start == '0)) begin
        start = TOKEN_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tokens_q[w] <= '0;
      end else if (switch_valid) begin
        tokens_q[w] <= (switch_grant[w] && (start != '0)) ? start - TOKEN_W'(1) : start;
      end
    end
  end

  klv_prio_arbiter #(
      .N        (NUM_VCS),
      .NUM_PRIOS(8)
  ) u_switch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (switch_request),
      .prio       (switch_standing),
      .advance    (1'b1),
      .grant      (switch_grant),
      .grant_valid(switch_valid),
      .grant_index(switch_vc)
  );

  assign switch_row     = owner[switch_vc];
  assign switch_discard = discard_request[switch_vc];

  // The column buffer reads the registered pick. Its credit goes back from
  // the pick itself, a cycle before the slot frees, because a new flit takes
  // at least five cycles to arrive.
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_read
    assign pick_read[k] = switch_valid && (switch_row == row_t'(k));
    assign alloc_buffer_read_valid[k] = alloc_port_grant_valid_s11
        && (alloc_port_grant_row_s11 == row_t'(k));
  end

  assign alloc_buffer_read_vc = alloc_port_grant_vc_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_colbuf_credit <= '0;
    end else begin
      for (int k = 0; k < TILE_ROWS; k++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          alloc_colbuf_credit[k][w] <= pick_read[k] && switch_grant[w];
        end
      end
    end
  end

  // Link VC allocation and ownership
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
    logic     [   TILE_ROWS-1:0]                 head_request;
    logic     [   TILE_ROWS-1:0]                 owner_onehot;
    logic     [   TILE_ROWS-1:0]                 next_onehot;
    logic     [   TILE_ROWS-1:0]                 escalated_rows;
    logic     [   TILE_ROWS-1:0]                 escalated_rows_q;
    logic     [   TILE_ROWS-1:0]                 newly_escalated;
    logic     [   TILE_ROWS-1:0][ TILE_ROWS-1:0] before_q;
    logic     [   TILE_ROWS-1:0]                 escalated_request;
    logic     [   TILE_ROWS-1:0]                 first_escalated;
    logic     [   TILE_ROWS-1:0]                 vc_request;
    logic     [   TILE_ROWS-1:0][REQCOUNT_W-1:0] row_weight;
    logic     [NUM_SCLASSES-1:0][ TILE_ROWS-1:0] class_row_positive;
    logic     [NUM_SCLASSES-1:0][ TILE_ROWS-1:0] class_row_positive_charged;
    logic     [   TILE_ROWS-1:0]                 row_positive;
    logic     [   TILE_ROWS-1:0][           2:0] standing;
    logic                                        pick_enable;
    logic                                        displace;
    logic                                        pick_valid;
    row_t                                        pick_row;
    logic                                        granted_tail;
    logic                                        update;
    link_vc_t                                    link_vc_next;
    logic     [   TILE_ROWS-1:0]                 coming_rows;
    logic                                        owner_coming;
    logic                                        next_escalated;
    logic                                        coming_valid;
    row_t                                        coming_row;
    logic                                        behind_valid;
    sclass_t                                     behind_class;
    logic     [NUM_SCLASSES-1:0]                 behind_classes;
    logic     [NUM_SCLASSES-1:0]                 owner_row_charged;
    logic     [   TILE_ROWS-1:0]                 behind_onehot;
    logic     [             1:0]                 behind_standing;
    logic     [   TILE_ROWS-1:0]                 behind_beats;
    logic                                        owner_again;

    // The owner and the chosen next owner no longer compete
    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
      logic is_owner;
      logic is_next;

      assign owner_onehot[k] = (owner[w] == row_t'(k));
      assign next_onehot[k] = next_valid[w] && (next_owner[w] == row_t'(k));
      assign escalated_rows[k] = escalated[k][w];
      assign is_owner = held[w] && (owner[w] == row_t'(k));
      assign is_next = next_valid[w] && (next_owner[w] == row_t'(k));
      assign head_request[k] = front_valid[k][w] && front_head[k][w] && !is_owner && !is_next;
    end

    // An escalated head takes the place of a next owner that is not
    assign displace = held[w] && next_valid[w] && !escalated[next_owner[w]][w]
                      && (|(head_request & escalated_rows));

    assign pick_enable = link_up && ((link_vc_q[w].state == VC_FREE)
                                     || (held[w] && !next_valid[w]) || displace);

    // Head queued behind the owner's tail. Right after a pick of the owner
    // the flit behind its tail is not visible yet. We then count it among
    // the requesters of the class of the packet that ends, and rank it as
    // the lowest of that class and the classes queued behind the owner's
    // front, so a head of a spent class never keeps the VC unseen. Its
    // escalation is left to its own front.
    assign behind_valid = held[w] && owner_front_tail[w] && (int'(occupancy[owner[w]][w]) > 1);
    assign behind_class = pending[owner[w]][w] ? owner_class[w]
                                               : buffer_alloc_second_class[owner[w]][w];
    assign behind_onehot = owner_onehot & {TILE_ROWS{behind_valid}};
    assign behind_classes = pending[owner[w]][w]
        ? (buffer_alloc_queued[owner[w]][w] | (NUM_SCLASSES'(1) << owner_class[w]))
        : (NUM_SCLASSES'(1) << behind_class);

    // Row deficits per class, refilled by the rows' requester counts and
    // charged per flit of that class the row sends on this VC, so what a row
    // sends in one class costs it no turn in another. The chosen next owner
    // stays active, or a refill while it waits would drop its count to zero
    // and it would miss its quantum in every round. It also ranks as a
    // requester, with the owner's next head, for the choice at the tail.
    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_standing
      assign row_weight[k] = reqcount_q[k][w];
      assign row_positive[k] = class_row_positive[front_class[k][w]][k];
      assign standing[k] = {escalated[k][w], class_positive[front_class[k][w]], row_positive[k]};
    end

    for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_class
      logic [TILE_ROWS-1:0] class_rows;
      logic [TILE_ROWS-1:0] class_heads;
      logic [TILE_ROWS-1:0] class_hidden_rows;
      logic                 owner_in_class;
      logic                 behind_in_class;

      for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
        assign class_rows[k] = (front_class[k][w] == sclass_t'(c));
        assign class_hidden_rows[k] = buffer_alloc_queued[k][w][c] && !class_rows[k];
      end

      assign class_heads = (head_request | next_onehot) & class_rows;
      assign owner_in_class = held[w] && (owner_packet_class[w] == sclass_t'(c));
      assign behind_in_class = (behind_class == sclass_t'(c));

      klv_share_deficits #(
          .N        (TILE_ROWS),
          .WEIGHT_W (REQCOUNT_W),
          .DEFICIT_W(ROW_DEFICIT_W)
      ) u_row_deficit (
          .clk(clk),
          .rst_n(rst_n),
          .active(class_heads | ({TILE_ROWS{owner_in_class}} & owner_onehot)),
          .hidden(class_hidden_rows),
          .requesting(class_heads | ({TILE_ROWS{behind_in_class}} & behind_onehot)),
          .weight(row_weight),
          .charge_valid(switch_grant[w] && !discard_request[w] && (owner_class[w] == sclass_t'(c))),
          .charge_index(owner[w]),
          .positive(class_row_positive[c]),
          .positive_charged(class_row_positive_charged[c])
      );
    end

    // The head behind the tail keeps the VC only if it ranks above the next
    // owner, or above every head this cycle's pick chooses from. On equal
    // standing the VC goes to the other row, as round robin would.
    for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_owner_charged
      assign owner_row_charged[c] = class_row_positive_charged[c][owner[w]];
    end

    assign behind_standing = {
      &(class_positive | ~behind_classes), &(owner_row_charged | ~behind_classes)
    };

    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_behind
      assign behind_beats[k] = !head_request[k] || (behind_standing > standing[k][1:0]);
    end

    assign owner_again = behind_valid && !(|escalated_request)
        && (next_valid[w] ? (behind_standing > standing[next_owner[w]][1:0]) : (&behind_beats));

    // Escalated heads go in the order they escalated. before_q[i][j] is set
    // when row i escalated before row j; rows that escalate together go in
    // row order.
    assign newly_escalated = escalated_rows & ~escalated_rows_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        escalated_rows_q <= '0;
      end else begin
        escalated_rows_q <= escalated_rows;
      end
    end

    for (genvar j = 0; j < TILE_ROWS; j++) begin : g_order
      for (genvar i = 0; i < TILE_ROWS; i++) begin : g_pair
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            before_q[i][j] <= 1'b0;
          end else if (newly_escalated[i] || newly_escalated[j]) begin
            before_q[i][j] <= newly_escalated[j]
                && (newly_escalated[i] ? (i < j) : escalated_rows_q[i]);
          end
        end
      end

      always_comb begin
        first_escalated[j] = escalated_request[j];
        for (int i = 0; i < TILE_ROWS; i++) begin
          if (escalated_request[i] && before_q[i][j]) begin
            first_escalated[j] = 1'b0;
          end
        end
      end
    end

    assign escalated_request = head_request & escalated_rows;
    assign vc_request = (|escalated_request) ? first_escalated : head_request;

    /* verilator lint_off PINCONNECTEMPTY */  // the winner is taken by index
    klv_prio_arbiter #(
        .N        (TILE_ROWS),
        .NUM_PRIOS(8)
    ) u_vc_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (vc_request & {TILE_ROWS{pick_enable}}),
        .prio       (standing),
        .advance    (1'b1),
        .grant      (),
        .grant_valid(pick_valid),
        .grant_index(pick_row)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Rows with an escalated head on its way to this VC, lowest row first
    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_coming
      assign coming_rows[k] = coming[k][w];
    end

    always_comb begin
      coming_row = '0;
      for (int k = TILE_ROWS - 1; k >= 0; k--) begin
        if (coming_rows[k]) begin
          coming_row = row_t'(k);
        end
      end
    end

    assign coming_valid = |coming_rows;
    assign owner_coming = coming_rows[owner[w]];
    assign next_escalated = next_valid[w] && escalated[next_owner[w]][w];

    assign granted_tail = switch_grant[w] && owner_front_tail[w];
    assign update = !link_up || switch_grant[w] || pick_valid || next_valid[w] || coming_valid;

    // A tail hands the VC to an escalated next owner, else to a row with an
    // escalated head on its way, else to the head behind it if that ranks
    // higher, else to the chosen next owner, else to this cycle's winner,
    // else parks it on its own row. An owner whose head has
    // not left yet can still be replaced, so a parked owner with nothing
    // queued gives the VC straight to a waiting row, unless an escalated head
    // is on its way to that owner's queue.
    always_comb begin
      link_vc_next = link_vc_q[w];
      if (!link_up) begin
        link_vc_next.next_valid = 1'b0;
        unique case (link_vc_q[w].state)
          VC_OPEN:    link_vc_next.state = VC_DISCARD;
          VC_OWNED:   link_vc_next.state = VC_FREE;
          VC_DISCARD: link_vc_next.state = granted_tail ? VC_FREE : VC_DISCARD;
          VC_FREE:    link_vc_next.state = VC_FREE;
        endcase
      end else begin
        unique case (link_vc_q[w].state)
          VC_FREE: begin
            if (coming_valid) begin
              link_vc_next.state = VC_OWNED;
              link_vc_next.owner = coming_row;
            end else if (pick_valid) begin
              link_vc_next.state = VC_OWNED;
              link_vc_next.owner = pick_row;
            end
          end
          VC_OWNED, VC_OPEN: begin
            if (granted_tail) begin
              link_vc_next.state      = VC_OWNED;
              link_vc_next.next_valid = 1'b0;
              if (next_escalated) begin
                link_vc_next.owner = next_owner[w];
              end else if (owner_coming) begin
                link_vc_next.owner = owner[w];
              end else if (coming_valid) begin
                link_vc_next.owner = coming_row;
              end else if (owner_again) begin
                link_vc_next.owner = owner[w];
              end else if (next_valid[w] && !displace) begin
                link_vc_next.owner = next_owner[w];
              end else if (pick_valid) begin
                link_vc_next.owner = pick_row;
              end
            end else if (link_vc_q[w].state == VC_OWNED && !owner_front_valid[w]) begin
              if (next_escalated) begin
                link_vc_next.next_valid = 1'b0;
                link_vc_next.owner      = next_owner[w];
              end else if (owner_coming) begin
                link_vc_next.next_valid = 1'b0;
              end else if (coming_valid) begin
                link_vc_next.next_valid = 1'b0;
                link_vc_next.owner      = coming_row;
              end else begin
                link_vc_next.next_valid = 1'b0;
                if (next_valid[w] && !displace) begin
                  link_vc_next.owner = next_owner[w];
                end else if (pick_valid) begin
                  link_vc_next.owner = pick_row;
                end
              end
            end else begin
              if (switch_grant[w]) begin
                link_vc_next.state = VC_OPEN;
              end
              if (pick_valid) begin
                link_vc_next.next_valid = 1'b1;
                link_vc_next.next_owner = pick_row;
              end
            end
          end
          VC_DISCARD: begin
            if (granted_tail) begin
              link_vc_next.state = VC_FREE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_vc_q[w] <= '{state: VC_FREE, owner: '0, next_valid: 1'b0, next_owner: '0};
      end else if (update) begin
        link_vc_q[w] <= link_vc_next;
      end
    end
  end

  // Blocked heads, back to the subswitches. A waiting packet may fill its
  // column buffer up to ALONE_FILL flits while its row owns no link VC and
  // has nothing else at a front here, so that a whole 8-flit packet leaves
  // the row buffer. As the chosen next owner it may hold NEXT_FILL flits, so
  // that its body is here at the handover. The smaller limit leaves an owner
  // of the same row enough shared slots to cover its credit loop.
  always_comb begin
    row_streaming = '0;
    for (int w = 0; w < NUM_VCS; w++) begin
      if (held[w]) begin
        row_streaming[owner[w]] = 1'b1;
      end
    end
  end

  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_blocked
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic alone;
      logic fill_ok;

      assign alone = !row_streaming[k] && !(|(front_valid[k] & ~(NUM_VCS'(1) << w)));
      assign fill_ok = (alone && (int'(occupancy[k][w]) < ALONE_FILL))
          || (next_valid[w] && (next_owner[w] == row_t'(k))
              && (int'(occupancy[k][w]) < NEXT_FILL));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alloc_colbuf_blocked[k][w] <= 1'b0;
        end else begin
          alloc_colbuf_blocked[k][w] <= head_waiting[k][w]
              && !(held[w] && (owner[w] == row_t'(k))) && !fill_ok;
        end
      end
    end
  end

  // Grant register, edge 11
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_port_grant_valid_s11 <= 1'b0;
    end else begin
      alloc_port_grant_valid_s11 <= switch_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_port_grant_row_s11     <= '0;
      alloc_port_grant_vc_s11      <= '0;
      alloc_port_grant_tail_s11    <= 1'b0;
      alloc_port_grant_discard_s11 <= 1'b0;
    end else if (switch_valid) begin
      alloc_port_grant_row_s11     <= switch_row;
      alloc_port_grant_vc_s11      <= switch_vc;
      alloc_port_grant_tail_s11    <= owner_front_tail[switch_vc];
      alloc_port_grant_discard_s11 <= switch_discard;
    end
  end

endmodule
