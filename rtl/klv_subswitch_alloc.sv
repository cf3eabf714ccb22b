// Column VC and switch allocation of one subswitch
//
// A head takes a free column VC in the cycle it wins switch allocation, so at
// zero load it needs no separate allocation step. While a column VC carries a
// packet, VC allocation picks its next owner from the waiting heads and
// reserves the VC for it, and that head goes in the cycle after the tail.
// Once the owner's tail is at its front, the owner's own next head, seen
// behind it, asks for the VC as well and takes the reservation from a lower
// ranked head. Both allocators are input-first and separable, with ownership
// and column-buffer credit folded into their requests. Both rank by
// escalation and then by the class deficits of the column output, and switch
// allocation then by tokens loaded from the requester count of the column VC
// each row input sends on, so a crowded column VC gets its share.
// A head is escalated by its own wait, or while an escalated head waits
// behind it for the same row-buffer queue, in the queue or at its input. A
// body flit at the front in that case lifts the column VC its packet holds.
module klv_subswitch_alloc
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Row buffer fronts
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 front_valid,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 front_head,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 front_tail,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] front_row,
    input vc_t     [TILE_COLS-1:0][NUM_VCS-1:0]                 front_out_vc,
    input sclass_t [TILE_COLS-1:0][NUM_VCS-1:0]                 front_class,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][RBUF_CNT_W-1:0] front_count,
    input stamp_t  [TILE_COLS-1:0][NUM_VCS-1:0]                 front_stamp,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 front_lift,

    // Flit behind each front
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]            second_valid,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]            second_head,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][ROW_W-1:0] second_row,
    input vc_t     [TILE_COLS-1:0][NUM_VCS-1:0]            second_out_vc,
    input sclass_t [TILE_COLS-1:0][NUM_VCS-1:0]            second_class,

    // Configuration
    input logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] cfg_class_weight,
    input logic [AGE_W-1:0] cfg_age_threshold,
    input stamp_t age_cutoff,

    // Column buffer credits
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] colbuf_credit,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] colbuf_blocked,

    // Switch grants
    output logic [TILE_COLS-1:0]            read_valid,
    output vc_t  [TILE_COLS-1:0]            read_vc,
    output logic [TILE_ROWS-1:0]            column_valid,
    output logic [TILE_ROWS-1:0][COL_W-1:0] column_source,

    // Waiting state, registered by the caller
    output logic [TILE_COLS-1:0][NUM_VCS-1:0]                 queue_blocked,
    output logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] column_reqcount,
    output logic [TILE_ROWS-1:0][NUM_VCS-1:0]                 column_lifted
);

  localparam int SHARED_SLOTS = CBUF_DEPTH - NUM_VCS;
  localparam logic [CBUF_CNT_W-1:0] CREDIT_ONE = CBUF_CNT_W'(1);
  localparam logic [CBUF_CNT_W-1:0] SHARED_LIMIT = CBUF_CNT_W'(SHARED_SLOTS);

  // A next owner behind another row input may fill its row buffer up to this
  // many flits while the owner streams, so its body is there at the handover
  localparam int NEXT_FILL = (RBUF_DEPTH / 2 > 1) ? RBUF_DEPTH / 2 : 1;
  localparam int TOKEN_W = REQCOUNT_W;

  // Column VC state
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 busy_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][     COL_W-1:0] holder_col_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 reserved_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][     COL_W-1:0] reserved_col_q;
  vc_t     [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 reserved_vc_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 reserved_escalated_q;
  sclass_t [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 reserved_class_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy_q;
  logic    [   TILE_ROWS-1:0][  CBUF_CNT_W-1:0]                 shared_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 credit_ok;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 colbuf_credit_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 colbuf_blocked_q;

  // Per-queue view of the column VC its front wants
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 target_busy;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 target_reserved;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 target_mine;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 target_displace;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 target_credit;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 switch_eligible;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 vc_waiting;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 vc_escalated;
  sclass_t [   TILE_COLS-1:0][     NUM_VCS-1:0]                 vc_class;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 front_positive;

  // Switch allocation, input stage
  logic    [   TILE_COLS-1:0]                                   switch_pick_valid;
  vc_t     [   TILE_COLS-1:0]                                   switch_pick_vc;
  logic    [   TILE_COLS-1:0][       ROW_W-1:0]                 switch_pick_row;
  logic    [   TILE_COLS-1:0]                                   switch_pick_head;
  logic    [   TILE_COLS-1:0]                                   switch_pick_tail;
  vc_t     [   TILE_COLS-1:0]                                   switch_pick_out_vc;
  sclass_t [   TILE_COLS-1:0]                                   switch_pick_class;

  // Switch allocation, output stage
  logic    [   TILE_ROWS-1:0][   TILE_COLS-1:0]                 switch_request;
  logic    [   TILE_ROWS-1:0][   TILE_COLS-1:0]                 switch_grant;
  logic    [   TILE_ROWS-1:0]                                   send_head;
  logic    [   TILE_ROWS-1:0]                                   send_tail;
  vc_t     [   TILE_ROWS-1:0]                                   send_out_vc;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 sent;

  // VC allocation
  logic    [   TILE_COLS-1:0]                                   vc_pick_valid;
  vc_t     [   TILE_COLS-1:0]                                   vc_pick_vc;
  logic    [   TILE_COLS-1:0][       ROW_W-1:0]                 vc_pick_row;
  vc_t     [   TILE_COLS-1:0]                                   vc_pick_out_vc;
  logic    [   TILE_COLS-1:0]                                   vc_pick_won;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][ TILE_COLS-1:0] vc_request;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][ TILE_COLS-1:0] vc_grant;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 vc_win;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][     COL_W-1:0] vc_win_col;

  // Escalation, class deficits and requester-count tokens
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 head_waiting;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 escalated;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 age_escalated;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 head_leaves;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 switch_pick_grant;
  logic    [NUM_SCLASSES-1:0][    WEIGHT_W-1:0]                 class_weight_q;
  logic    [       AGE_W-1:0]                                   age_threshold_q;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 column_vc_lifted;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0]                 column_vc_lifted_next;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 queue_lifted;
  logic    [   TILE_COLS-1:0][     NUM_VCS-1:0]                 body_pushed;
  logic    [   TILE_ROWS-1:0][NUM_SCLASSES-1:0]                 class_positive;
  sclass_t [   TILE_ROWS-1:0]                                   send_class;
  logic    [   TILE_ROWS-1:0][     NUM_VCS-1:0][REQCOUNT_W-1:0] reqcount_q;
  logic    [   TILE_COLS-1:0]                                   switch_pick_lifted;
  logic    [   TILE_COLS-1:0]                                   switch_pick_positive;
  logic    [   TILE_COLS-1:0]                                   vc_pick_escalated;
  sclass_t [   TILE_COLS-1:0]                                   vc_pick_class;

  // Row index is the port number above the column bits
  if ((1 << COL_W) != TILE_COLS || (1 << ROW_W) != TILE_ROWS) begin : g_size_check
    $error("klv_subswitch_alloc needs power-of-two tile rows and columns");
  end

  // Column buffer returns, flop to flop across the array. A credit that lands
  // a cycle later only lengthens the loop, and a blocked bit a cycle late lets
  // a blocked VC take at most one more shared slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit_q  <= '0;
      colbuf_blocked_q <= '0;
    end else begin
      colbuf_credit_q  <= colbuf_credit;
      colbuf_blocked_q <= colbuf_blocked;
    end
  end

  // Column buffer credit rule
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_credit_ok
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign credit_ok[row][vc] = (occupancy_q[row][vc] == '0)
          || ((shared_q[row] < SHARED_LIMIT) && !colbuf_blocked_q[row][vc]);
    end
  end

  // Front lookups
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_front
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic [ROW_W-1:0] row;
      vc_t              out_vc;
      logic             may_take;
      logic             owner_next;
      logic             owner_outranks;

      assign row = front_row[col][vc];
      assign out_vc = front_out_vc[col][vc];
      assign target_busy[col][vc] = busy_q[row][out_vc];
      assign target_reserved[col][vc] = reserved_q[row][out_vc];
      assign target_mine[col][vc] = reserved_q[row][out_vc]
          && (reserved_col_q[row][out_vc] == COL_W'(col))
          && (reserved_vc_q[row][out_vc] == VC_W'(vc));
      assign target_credit[col][vc] = credit_ok[row][out_vc];

      // A head may take a column VC that is idle and reserved for no other head
      assign may_take = !target_busy[col][vc]
          && (!target_reserved[col][vc] || target_mine[col][vc]);

      // A flit in its write cycle can go at once through the row buffer's
      // read bypass
      assign switch_eligible[col][vc] = front_valid[col][vc] && target_credit[col][vc]
          && (!front_head[col][vc] || may_take);

      // An escalated head takes the reservation from a next owner that is not
      assign target_displace[col][vc] = target_reserved[col][vc] && !target_mine[col][vc]
          && !reserved_escalated_q[row][out_vc] && escalated[col][vc];

      // The owner's tail is at the front and its next head, right behind,
      // wants the same column VC. That head ranks by the lift of this queue,
      // which an escalated head behind the front raises, and by its own class.
      assign owner_next = front_valid[col][vc] && front_tail[col][vc] && !front_head[col][vc]
          && target_busy[col][vc] && second_valid[col][vc] && second_head[col][vc]
          && (second_row[col][vc] == row) && (second_out_vc[col][vc] == out_vc);

      assign owner_outranks = front_lift[col][vc] ? !reserved_escalated_q[row][out_vc]
          : (!reserved_escalated_q[row][out_vc]
             && class_positive[row][second_class[col][vc]]
             && !class_positive[row][reserved_class_q[row][out_vc]]);

      assign vc_waiting[col][vc] = (front_valid[col][vc] && front_head[col][vc]
          && target_busy[col][vc] && (!target_reserved[col][vc] || target_displace[col][vc]))
          || (owner_next && (!target_reserved[col][vc]
                             || (!target_mine[col][vc] && owner_outranks)));

      assign vc_escalated[col][vc] = owner_next ? front_lift[col][vc] : escalated[col][vc];
      assign vc_class[col][vc] = owner_next ? second_class[col][vc] : front_class[col][vc];
      assign front_positive[col][vc] = class_positive[row][front_class[col][vc]];

      // A reserved next owner streams in, unless the owner is the same row
      // input, whose shared slots the owner needs
      assign queue_blocked[col][vc] = front_valid[col][vc] && front_head[col][vc] && !may_take
          && !(target_mine[col][vc] && target_busy[col][vc]
               && (holder_col_q[row][out_vc] != COL_W'(col))
               && (int'(front_count[col][vc]) < NEXT_FILL));

      // Wait of the head, from its stamp and at this row buffer front
      assign head_waiting[col][vc] = front_valid[col][vc] && front_head[col][vc];
      assign head_leaves[col][vc] = read_valid[col] && switch_pick_grant[col][vc];

      /* verilator lint_off PINCONNECTEMPTY */  // the stamp came with the head
      klv_escalation_check #(
          .STAMPED(1'b1)
      ) u_escalation (
          .clk       (clk),
          .rst_n     (rst_n),
          .waiting   (head_waiting[col][vc]),
          .clear     (!head_waiting[col][vc] || head_leaves[col][vc]),
          .threshold (age_threshold_q),
          .age_cutoff(age_cutoff),
          .stamp     (front_stamp[col][vc]),
          .escalated (age_escalated[col][vc]),
          .count     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // The front frees the slots and the queue place of an escalated head
      // behind it
      assign escalated[col][vc] = age_escalated[col][vc]
          || (head_waiting[col][vc] && front_lift[col][vc]);
      assign body_pushed[col][vc] = front_valid[col][vc] && !front_head[col][vc]
          && front_lift[col][vc];

      assign queue_lifted[col][vc] = escalated[col][vc] || column_vc_lifted[row][out_vc];
    end
  end

  // An escalated head lifts the packet that holds its column VC, and a pushed
  // body lifts its own. The OR over all fronts is registered because it sits
  // in front of both arbiters, so a lift reaches the holder one cycle after
  // its head escalates.
  always_comb begin
    column_vc_lifted_next = '0;
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (escalated[col][vc] || body_pushed[col][vc]) begin
          column_vc_lifted_next[front_row[col][vc]][front_out_vc[col][vc]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_vc_lifted <= '0;
    end else begin
      column_vc_lifted <= column_vc_lifted_next;
    end
  end

  assign column_lifted = column_vc_lifted;

  // Requester counts, registered for the token loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqcount_q <= '0;
    end else begin
      reqcount_q <= column_reqcount;
    end
  end

  // Class weights and age threshold, on registers of our own because they
  // reach every front and column output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_weight_q  <= CFG_GLOBAL_RESET.class_weight;
      age_threshold_q <= CFG_GLOBAL_RESET.age_threshold;
    end else begin
      class_weight_q  <= cfg_class_weight;
      age_threshold_q <= cfg_age_threshold;
    end
  end

  // Class deficits per column output, charged per flit sent. Every flit at a
  // front keeps its class active, so a body that lost a cycle in switch
  // allocation stays in the refills. Credit is left out because the standing
  // feeds the switch arbiter beside the credit lookups.
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_class_deficit
    logic [NUM_SCLASSES-1:0] class_waiting;

    always_comb begin
      class_waiting = '0;
      for (int col = 0; col < TILE_COLS; col++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (front_valid[col][vc] && (front_row[col][vc] == ROW_W'(row))) begin
            class_waiting[front_class[col][vc]] = 1'b1;
          end
        end
      end
    end

    klv_deficit_counters #(
        .NUM_CLASSES(NUM_SCLASSES),
        .WEIGHT_W   (WEIGHT_W)
    ) u_class_deficit (
        .clk           (clk),
        .rst_n         (rst_n),
        .class_waiting (class_waiting),
        .weight        (class_weight_q),
        .charge_valid  (column_valid[row]),
        .charge_class  (send_class[row]),
        .class_positive(class_positive[row])
    );
  end

  // Switch allocation, one VC per row input. The one-hot grants drive the
  // selects, which keeps the index encoders off the path to the state flops.
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_switch_input
    logic    [NUM_VCS-1:0] pick_grant;
    logic    [  ROW_W-1:0] pick_row;
    logic                  pick_head;
    logic                  pick_tail;
    vc_t                   pick_out_vc;
    sclass_t               pick_class;

    klv_prio_arbiter #(
        .N        (NUM_VCS),
        .NUM_PRIOS(2)
    ) u_input_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (switch_eligible[col]),
        .prio       (queue_lifted[col]),
        .advance    (read_valid[col]),
        .grant      (pick_grant),
        .grant_valid(switch_pick_valid[col]),
        .grant_index(switch_pick_vc[col])
    );

    always_comb begin
      pick_row    = '0;
      pick_head   = 1'b0;
      pick_tail   = 1'b0;
      pick_out_vc = '0;
      pick_class  = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        pick_row    = pick_row | (front_row[col][vc] & {ROW_W{pick_grant[vc]}});
        pick_head   = pick_head | (front_head[col][vc] & pick_grant[vc]);
        pick_tail   = pick_tail | (front_tail[col][vc] & pick_grant[vc]);
        pick_out_vc = pick_out_vc | (front_out_vc[col][vc] & {VC_W{pick_grant[vc]}});
        pick_class  = pick_class | (front_class[col][vc] & {SCLASS_W{pick_grant[vc]}});
      end
    end

    assign switch_pick_grant[col] = pick_grant;
    assign switch_pick_lifted[col] = |(pick_grant & queue_lifted[col]);
    assign switch_pick_positive[col] = |(pick_grant & front_positive[col]);
    assign switch_pick_class[col] = pick_class;

    assign switch_pick_row[col] = pick_row;
    assign switch_pick_head[col] = pick_head;
    assign switch_pick_tail[col] = pick_tail;
    assign switch_pick_out_vc[col] = pick_out_vc;
    assign read_vc[col] = switch_pick_vc[col];
  end

  // Switch allocation, one row input per column output
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_switch_output
    for (genvar col = 0; col < TILE_COLS; col++) begin : g_request
      assign switch_request[row][col] = switch_pick_valid[col]
          && (switch_pick_row[col] == ROW_W'(row));
    end

    // Tokens per row input, loaded from the requester count of the column
    // VC it sends on
    logic [TILE_COLS-1:0][TOKEN_W-1:0] tokens_q;
    logic [TILE_COLS-1:0]              has_token;
    logic [TILE_COLS-1:0][        2:0] standing;
    logic                              token_reload;

    for (genvar col = 0; col < TILE_COLS; col++) begin : g_token
      logic [TOKEN_W-1:0] start;

      assign has_token[col] = (tokens_q[col] != '0);
      assign standing[col]  = {switch_pick_lifted[col], switch_pick_positive[col], has_token[col]};

      always_comb begin
        start = token_reload ? reqcount_q[row][switch_pick_out_vc[col]] : tokens_q[col];
        if (token_reload && (start == '0)) begin
          start = TOKEN_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tokens_q[col] <= '0;
        end else if (column_valid[row] && (token_reload || switch_grant[row][col])) begin
          tokens_q[col] <= (switch_grant[row][col] && (start != '0)) ? start - TOKEN_W'(1) : start;
        end
      end
    end

    assign token_reload = !(|(switch_request[row] & has_token));

    klv_prio_arbiter #(
        .N        (TILE_COLS),
        .NUM_PRIOS(8)
    ) u_output_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (switch_request[row]),
        .prio       (standing),
        .advance    (1'b1),
        .grant      (switch_grant[row]),
        .grant_valid(column_valid[row]),
        .grant_index(column_source[row])
    );

    always_comb begin
      send_head[row]   = 1'b0;
      send_tail[row]   = 1'b0;
      send_out_vc[row] = '0;
      send_class[row]  = '0;
      for (int col = 0; col < TILE_COLS; col++) begin
        send_head[row] = send_head[row] | (switch_pick_head[col] & switch_grant[row][col]);
        send_tail[row] = send_tail[row] | (switch_pick_tail[col] & switch_grant[row][col]);
        send_out_vc[row] = send_out_vc[row]
            | (switch_pick_out_vc[col] & {VC_W{switch_grant[row][col]}});
        send_class[row] = send_class[row]
            | (switch_pick_class[col] & {SCLASS_W{switch_grant[row][col]}});
      end
    end

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_sent
      assign sent[row][vc] = column_valid[row] && (send_out_vc[row] == VC_W'(vc));
    end
  end

  always_comb begin
    read_valid = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      read_valid = read_valid | switch_grant[row];
    end
  end

  // VC allocation, one waiting head per row input
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_vc_input
    logic    [NUM_VCS-1:0] pick_grant;
    logic    [  ROW_W-1:0] pick_row;
    vc_t                   pick_out_vc;
    sclass_t               pick_class;
    logic                  pick_won;

    klv_prio_arbiter #(
        .N        (NUM_VCS),
        .NUM_PRIOS(2)
    ) u_input_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (vc_waiting[col]),
        .prio       (vc_escalated[col]),
        .advance    (vc_pick_won[col]),
        .grant      (pick_grant),
        .grant_valid(vc_pick_valid[col]),
        .grant_index(vc_pick_vc[col])
    );

    // A row input asks for one column VC, so any grant to it is a win
    always_comb begin
      pick_row    = '0;
      pick_out_vc = '0;
      pick_class  = '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        pick_row    = pick_row | (front_row[col][vc] & {ROW_W{pick_grant[vc]}});
        pick_out_vc = pick_out_vc | (front_out_vc[col][vc] & {VC_W{pick_grant[vc]}});
        pick_class  = pick_class | (vc_class[col][vc] & {SCLASS_W{pick_grant[vc]}});
      end
      pick_won = 1'b0;
      for (int row = 0; row < TILE_ROWS; row++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          pick_won = pick_won | vc_grant[row][vc][col];
        end
      end
    end

    assign vc_pick_row[col] = pick_row;
    assign vc_pick_out_vc[col] = pick_out_vc;
    assign vc_pick_class[col] = pick_class;
    assign vc_pick_escalated[col] = |(pick_grant & vc_escalated[col]);
    assign vc_pick_won[col] = pick_won;
  end

  // VC allocation, one row input per column VC
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_vc_output
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_request
        assign vc_request[row][vc][col] = vc_pick_valid[col]
            && (vc_pick_row[col] == ROW_W'(row)) && (vc_pick_out_vc[col] == VC_W'(vc));
      end

      logic [TILE_COLS-1:0][1:0] standing;

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_standing
        assign standing[col] = {vc_pick_escalated[col], class_positive[row][vc_pick_class[col]]};
      end

      klv_prio_arbiter #(
          .N        (TILE_COLS),
          .NUM_PRIOS(4)
      ) u_output_arbiter (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (vc_request[row][vc]),
          .prio       (standing),
          .advance    (1'b1),
          .grant      (vc_grant[row][vc]),
          .grant_valid(vc_win[row][vc]),
          .grant_index(vc_win_col[row][vc])
      );
    end
  end

  // Column VC ownership and reservations
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column_vc
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic head_sent;
      logic open_packet;

      assign head_sent   = sent[row][vc] && send_head[row];
      assign open_packet = head_sent && !send_tail[row];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[row][vc] <= 1'b0;
        end else if (sent[row][vc] && (send_head[row] || send_tail[row])) begin
          busy_q[row][vc] <= open_packet;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          holder_col_q[row][vc] <= '0;
        end else if (open_packet) begin
          holder_col_q[row][vc] <= column_source[row];
        end
      end

      // A reservation is made only while the VC is busy and used only once
      // it is idle, so the set and the clear never meet in one cycle.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserved_q[row][vc]           <= 1'b0;
          reserved_col_q[row][vc]       <= '0;
          reserved_vc_q[row][vc]        <= '0;
          reserved_escalated_q[row][vc] <= 1'b0;
          reserved_class_q[row][vc]     <= '0;
        end else if (vc_win[row][vc]) begin
          reserved_q[row][vc]           <= 1'b1;
          reserved_col_q[row][vc]       <= vc_win_col[row][vc];
          reserved_vc_q[row][vc]        <= vc_pick_vc[vc_win_col[row][vc]];
          reserved_escalated_q[row][vc] <= vc_pick_escalated[vc_win_col[row][vc]];
          reserved_class_q[row][vc]     <= vc_pick_class[vc_win_col[row][vc]];
        end else if (head_sent) begin
          reserved_q[row][vc]           <= 1'b0;
          reserved_escalated_q[row][vc] <= 1'b0;
        end
      end
    end
  end

  // Column buffer occupancy
  //
  // The grant arrives late in the cycle, so the shared-slot count is formed
  // from the credits alone and the grant only picks between it and one more.
  // A credit frees a shared slot when its VC holds two or more, and a flit
  // takes one when its VC already holds one, counted after that VC's credit.
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_occupancy
    logic [          NUM_VCS-1:0] credit_frees_shared;
    logic [          NUM_VCS-1:0] send_takes_shared;
    logic [$clog2(NUM_VCS+1)-1:0] freed_count;
    logic [       CBUF_CNT_W-1:0] shared_after_credits;

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic credit;

      assign credit = colbuf_credit_q[row][vc];
      assign credit_frees_shared[vc] = credit && (occupancy_q[row][vc] > CREDIT_ONE);
      assign send_takes_shared[vc] = credit ? (occupancy_q[row][vc] > CREDIT_ONE)
                                            : (occupancy_q[row][vc] != '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occupancy_q[row][vc] <= '0;
        end else if (sent[row][vc] != credit) begin
          occupancy_q[row][vc] <= sent[row][vc] ? occupancy_q[row][vc] + CREDIT_ONE
                                                : occupancy_q[row][vc] - CREDIT_ONE;
        end
      end
    end

    klv_popcount #(
        .N(NUM_VCS)
    ) u_freed_count (
        .in   (credit_frees_shared),
        .count(freed_count)
    );

    assign shared_after_credits = shared_q[row] - CBUF_CNT_W'(freed_count);

    // At most one flit is sent per column output, so the pool grows by one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shared_q[row] <= '0;
      end else if (|(sent[row] & send_takes_shared)) begin
        shared_q[row] <= shared_after_credits + CREDIT_ONE;
      end else begin
        shared_q[row] <= shared_after_credits;
      end
    end
  end

  // Requester counts per column VC
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_reqcount
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic [TILE_COLS-1:0] interested;

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [NUM_VCS-1:0] head_waits;

        for (genvar in_vc = 0; in_vc < NUM_VCS; in_vc++) begin : g_in_vc
          assign head_waits[in_vc] = front_valid[col][in_vc] && front_head[col][in_vc]
              && (front_row[col][in_vc] == ROW_W'(row)) && (front_out_vc[col][in_vc] == VC_W'(vc));
        end

        assign interested[col] = (|head_waits)
            || (busy_q[row][vc] && (holder_col_q[row][vc] == COL_W'(col)));
      end

      klv_popcount #(
          .N(TILE_COLS)
      ) u_count (
          .in   (interested),
          .count(column_reqcount[row][vc])
      );
    end
  end

endmodule
