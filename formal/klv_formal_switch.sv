// Formal harness of one switch slice, as tile (0, 0)
//
// Each row input is a sender that follows the row-bus rules: the reserved
// slot or an unblocked shared slot per arrival VC, and no second packet on a
// VC while one is open toward this tile. It also sends single flits for the
// other tile column, which the switch must ignore. Every flit carries its row
// input and a packet parity in two data bits above DATA_BITS free ones, so
// that ownership can be checked on the column channels themselves. The
// column buffers are counts that return a credit for any flit they hold, and
// their blocked bits are free. Heads get a free one-bit stamp against a zero
// cutoff, so the solver chooses which heads are escalated by stamp.
module klv_formal_switch
  import klv_pkg::*;
#(
    parameter int DATA_BITS     = 2,
    parameter int AGE_THRESHOLD = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic    [TILE_COLS-1:0]                send_request,
    input logic    [TILE_COLS-1:0]                send_elsewhere,
    input vc_t     [TILE_COLS-1:0]                send_vc,
    input logic    [TILE_COLS-1:0]                send_tail,
    input logic    [TILE_COLS-1:0][    ROW_W-1:0] send_row,
    input vc_t     [TILE_COLS-1:0]                send_out_vc,
    input sclass_t [TILE_COLS-1:0]                send_class,
    input logic    [TILE_COLS-1:0][DATA_BITS-1:0] send_data,
    input logic    [TILE_COLS-1:0]                send_old,
    input logic    [TILE_COLS-1:0]                track,
    input logic    [TILE_ROWS-1:0][  NUM_VCS-1:0] column_read,
    input logic    [TILE_ROWS-1:0][  NUM_VCS-1:0] column_blocked
);

  localparam int RB_SHARED = RBUF_DEPTH - NUM_VCS;
  localparam int CB_SHARED = CBUF_DEPTH - NUM_VCS;
  localparam int TAG_COL = DATA_BITS;
  localparam int TAG_PARITY = DATA_BITS + COL_W;
  localparam int TAG_W = DATA_BITS + COL_W + 1;
  localparam int AHEAD_W = RBUF_CNT_W + 2;
  localparam int META_W = $bits(int_flit_t) - FLIT_W;

  localparam int OWNER_W = VC_W + COL_W + 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [OWNER_W-1:0] owner_t;

  // The solver picks the tracked flit freely, and simulation picks again
  // once it has left
`ifdef FORMAL
  localparam bit REARM = 1'b0;
`else
  localparam bit REARM = 1'b1;
`endif

  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_WAITING = 2'd1,
    TRACK_LEFT    = 2'd2
  } track_state_e;

  cfg_global_t                                                  cfg_global;

  // Row buses
  logic         [TILE_COLS-1:0]                                 rowbus_valid_q;
  int_flit_t    [TILE_COLS-1:0]                                 rowbus_flit_q;
  stamp_t       [TILE_COLS-1:0]                                 rowbus_stamp_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 rowbuf_credit;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 rowbuf_blocked;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0][RBUF_CNT_W-1:0] sender_count_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 sender_open_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 sender_parity_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0][     ROW_W-1:0] sender_row_q;
  vc_t          [TILE_COLS-1:0][   NUM_VCS-1:0]                 sender_out_vc_q;
  sclass_t      [TILE_COLS-1:0][   NUM_VCS-1:0]                 sender_class_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 arrive_here;

  // Column channels and buffers
  logic         [TILE_ROWS-1:0]                                 colch_valid;
  int_flit_t    [TILE_ROWS-1:0]                                 colch_flit;
  stamp_t       [TILE_ROWS-1:0]                                 colch_stamp;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colch_lifted;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_credit;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_credit_q;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_credit_q2;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_credit_q3;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_blocked_q;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_blocked_q2;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 colbuf_blocked_q3;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][CBUF_CNT_W-1:0] column_count_q;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 column_arrive;
  logic         [TILE_ROWS-1:0][CBUF_CNT_W+1:0]                 column_total;
  logic         [TILE_ROWS-1:0][CBUF_CNT_W+1:0]                 column_shared;
  logic         [TILE_ROWS-1:0][CBUF_CNT_W+1:0]                 grant_shared;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][CBUF_CNT_W+1:0] grant_count;
  logic         [TILE_ROWS-1:0]                                 column_rule_kept;
  logic         [TILE_ROWS-1:0]                                 switch_busy;

  // Column VC owners seen on the channels
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                 column_open_q;
  owner_t       [TILE_ROWS-1:0][   NUM_VCS-1:0]                 column_owner_q;

  // Flits of each row input and arrival VC inside the slice
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0][   AHEAD_W-1:0] inside_q;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 depart;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 credit_prev_q;
  logic         [TILE_COLS-1:0][ TILE_ROWS-1:0]                 depart_row;
  logic         [TILE_COLS-1:0][   NUM_VCS-1:0]                 credit_matches;

  // Tracked flit
  track_state_e                                                 track_state_q;
  logic         [    COL_W-1:0]                                 track_col_q;
  vc_t                                                          track_vc_q;
  logic         [  AHEAD_W-1:0]                                 track_ahead_q;
  logic         [   META_W-1:0]                                 track_meta_q;
  tag_t                                                         track_data_q;
  logic         [    ROW_W-1:0]                                 track_row_q;
  logic                                                         track_pick;
  logic         [    COL_W-1:0]                                 pick_col;
  logic                                                         track_depart;
  logic                                                         track_arrives;
  int_flit_t                                                    depart_flit;
  logic         [    ROW_W-1:0]                                 depart_row_index;
  logic                                                         track_intact;
  owner_t       [TILE_ROWS-1:0]                                 colch_owner;
  logic         [TILE_ROWS-1:0][     ROW_W-1:0]                 colch_row;
  logic         [TILE_ROWS-1:0]                                 colch_head;

  // Configuration: reset weights and a short age threshold
  always_comb begin
    cfg_global               = '0;
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD);
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
    end
  end

  // Row-bus senders
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_sender
    logic [NUM_VCS-1:0] credit_ok;
    logic [RBUF_CNT_W+1:0] shared_used;
    vc_t vc;
    logic head;
    logic send_here;
    logic send_other;
    int_flit_t flit;

    assign vc   = send_vc[col];
    assign head = !sender_open_q[col][vc];

    always_comb begin
      shared_used = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (sender_count_q[col][v] > RBUF_CNT_W'(1)) begin
          shared_used = shared_used + (RBUF_CNT_W + 2)'(sender_count_q[col][v] - RBUF_CNT_W'(1));
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_ok[v] = (sender_count_q[col][v] == '0)
            || ((shared_used < (RBUF_CNT_W + 2)'(RB_SHARED)) && !rowbuf_blocked[col][v]);
      end
    end

    assign send_here  = send_request[col] && !send_elsewhere[col] && credit_ok[vc];
    assign send_other = send_request[col] && send_elsewhere[col] && head;

    always_comb begin
      flit          = '0;
      flit.head     = head;
      flit.tail     = send_tail[col];
      flit.vc       = vc;
      flit.out_vc   = head ? send_out_vc[col] : sender_out_vc_q[col][vc];
      flit.sclass   = head ? send_class[col] : sender_class_q[col][vc];
      flit.out_port = port_t'({head ? send_row[col] : sender_row_q[col][vc], COL_W'(0)});
      if (send_other) begin
        flit.head     = 1'b1;
        flit.tail     = 1'b1;
        flit.out_port = port_t'({send_row[col], COL_W'(1)});
      end
      flit.data[DATA_BITS-1:0] = send_data[col];
      flit.data[TAG_COL+:COL_W] = COL_W'(col);
      flit.data[TAG_PARITY] = sender_parity_q[col][vc] ^ head;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rowbus_valid_q[col] <= 1'b0;
        rowbus_flit_q[col]  <= '0;
        rowbus_stamp_q[col] <= '0;
      end else begin
        rowbus_valid_q[col] <= send_here || send_other;
        rowbus_flit_q[col]  <= flit;
        rowbus_stamp_q[col] <= stamp_t'(!send_old[col]);
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic sent;

      assign sent = send_here && (vc == vc_t'(v));
      assign arrive_here[col][v] = rowbus_valid_q[col] && (rowbus_flit_q[col].vc == vc_t'(v))
          && (rowbus_flit_q[col].out_port[COL_W-1:0] == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sender_count_q[col][v] <= '0;
        end else if (sent != rowbuf_credit[col][v]) begin
          sender_count_q[col][v] <= sent ? sender_count_q[col][v] + RBUF_CNT_W'(1)
                                         : sender_count_q[col][v] - RBUF_CNT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sender_open_q[col][v]   <= 1'b0;
          sender_parity_q[col][v] <= 1'b0;
          sender_row_q[col][v]    <= '0;
          sender_out_vc_q[col][v] <= '0;
          sender_class_q[col][v]  <= '0;
        end else if (sent) begin
          sender_open_q[col][v]   <= !send_tail[col];
          sender_parity_q[col][v] <= flit.data[TAG_PARITY];
          sender_row_q[col][v]    <= flit.out_port[PORT_W-1:COL_W];
          sender_out_vc_q[col][v] <= flit.out_vc;
          sender_class_q[col][v]  <= flit.sclass;
        end
      end
    end
  end

  klv_tile_switch u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_row      ('0),
      .tile_col      ('0),
      .cfg_global    (cfg_global),
      .rowbus_valid  (rowbus_valid_q),
      .rowbus_flit   (rowbus_flit_q),
      .rowbus_stamp  (rowbus_stamp_q),
      .age_cutoff    ('0),
      .rowbuf_credit (rowbuf_credit),
      .rowbuf_blocked(rowbuf_blocked),
      .rowbus_lift   ('0),
      .colch_valid   (colch_valid),
      .colch_flit    (colch_flit),
      .colch_stamp   (colch_stamp),
      .colch_reqcount(colch_reqcount),
      .colch_lifted  (colch_lifted),
      .colbuf_credit (colbuf_credit),
      .colbuf_blocked(column_blocked),
      .switch_busy   (switch_busy)
  );

  // Column buffers
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      assign column_arrive[row][w] = colch_valid[row] && (colch_flit[row].out_vc == vc_t'(w));
      assign colbuf_credit[row][w] = column_read[row][w] && (column_count_q[row][w] != '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          column_count_q[row][w] <= '0;
        end else if (column_arrive[row][w] != colbuf_credit[row][w]) begin
          column_count_q[row][w] <= column_arrive[row][w] ? column_count_q[row][w] + CBUF_CNT_W'(1)
                                                          : column_count_q[row][w] - CBUF_CNT_W'(1);
        end
      end

      // The switch saw this count at its grant, two cycles before the
      // arrival, with the credits of the three cycles before still in flight
      assign grant_count[row][w] = (CBUF_CNT_W + 2)'(column_count_q[row][w])
          + (CBUF_CNT_W + 2)'(colbuf_credit_q[row][w]) + (CBUF_CNT_W + 2)'(colbuf_credit_q2[row][w])
          + (CBUF_CNT_W + 2)'(colbuf_credit_q3[row][w]);
    end

    always_comb begin
      column_total[row]  = '0;
      column_shared[row] = '0;
      grant_shared[row]  = '0;
      for (int w = 0; w < NUM_VCS; w++) begin
        column_total[row] = column_total[row] + (CBUF_CNT_W + 2)'(column_count_q[row][w]);
        if (column_count_q[row][w] > CBUF_CNT_W'(1)) begin
          column_shared[row] = column_shared[row]
              + (CBUF_CNT_W + 2)'(column_count_q[row][w] - CBUF_CNT_W'(1));
        end
        if (grant_count[row][w] > (CBUF_CNT_W + 2)'(1)) begin
          grant_shared[row] = grant_shared[row] + grant_count[row][w] - (CBUF_CNT_W + 2)'(1);
        end
      end
    end

    // A flit beyond its VC's reserved slot needs an unblocked VC and room
    // in the shared pool, both as the switch saw them at its grant
    assign column_rule_kept[row] = !colch_valid[row]
        || (grant_count[row][colch_flit[row].out_vc] == '0)
        || (!colbuf_blocked_q3[row][colch_flit[row].out_vc]
            && (grant_shared[row] < (CBUF_CNT_W + 2)'(CB_SHARED)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit_q   <= '0;
      colbuf_credit_q2  <= '0;
      colbuf_credit_q3  <= '0;
      colbuf_blocked_q  <= '0;
      colbuf_blocked_q2 <= '0;
      colbuf_blocked_q3 <= '0;
    end else begin
      colbuf_credit_q   <= colbuf_credit;
      colbuf_credit_q2  <= colbuf_credit_q;
      colbuf_credit_q3  <= colbuf_credit_q2;
      colbuf_blocked_q  <= column_blocked;
      colbuf_blocked_q2 <= colbuf_blocked_q;
      colbuf_blocked_q3 <= colbuf_blocked_q2;
    end
  end

  // Column VC owners, from the channel flits alone
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_owner
    assign colch_owner[row] = {colch_flit[row].vc, colch_flit[row].data[TAG_PARITY:TAG_COL]};
    assign colch_row[row]   = colch_flit[row].out_port[PORT_W-1:COL_W];
    assign colch_head[row]  = colch_flit[row].head;

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          column_open_q[row][w]  <= 1'b0;
          column_owner_q[row][w] <= '0;
        end else if (column_arrive[row][w]) begin
          column_open_q[row][w]  <= !colch_flit[row].tail;
          column_owner_q[row][w] <= colch_owner[row];
        end
      end
    end
  end

  // Departures per row input and arrival VC. The credit leaves with the
  // read, one cycle ahead of the flit on the column channel.
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_depart
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      assign depart_row[col][row] = colch_valid[row]
          && (colch_flit[row].data[TAG_COL+:COL_W] == COL_W'(col));
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_comb begin
        depart[col][v] = 1'b0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          depart[col][v] = depart[col][v]
              || (depart_row[col][row] && (colch_flit[row].vc == vc_t'(v)));
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inside_q[col][v] <= '0;
        end else if (arrive_here[col][v] != depart[col][v]) begin
          inside_q[col][v] <= arrive_here[col][v] ? inside_q[col][v] + AHEAD_W'(1)
                                                  : inside_q[col][v] - AHEAD_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_prev_q[col][v] <= 1'b0;
        end else begin
          credit_prev_q[col][v] <= rowbuf_credit[col][v];
        end
      end

      // The sender's count is what the slice holds for it plus the flit on
      // the bus, less a flit whose credit came back before it left
      assign credit_matches[col][v] =
          (AHEAD_W'(sender_count_q[col][v]) + AHEAD_W'(credit_prev_q[col][v]))
          == (inside_q[col][v] + AHEAD_W'(arrive_here[col][v]));
    end
  end

  // Exact balance of the row loops over the slice's own state. A flit of a
  // row input and VC that has not been credited is in the entry register or
  // the row buffer, or its credit is on the way back. Its departure on the
  // column channel comes a cycle after the credit.
  logic [TILE_COLS-1:0][NUM_VCS-1:0] row_balanced;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] inside_balanced;

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_row_balance
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic               entry;
      logic [AHEAD_W-1:0] holding;

      assign entry = u_switch.entry_write_s7[col] && (u_switch.entry_meta_s6_q[col].vc == vc_t'(v));
      assign holding = AHEAD_W'(entry)
          + AHEAD_W'(u_switch.g_row_input[col].u_row_buffer.count_q[v])
          + AHEAD_W'(rowbuf_credit[col][v]);
      assign inside_balanced[col][v] = (inside_q[col][v] == holding + AHEAD_W'(depart[col][v]));
      assign row_balanced[col][v] = (AHEAD_W'(sender_count_q[col][v])
          == holding + AHEAD_W'(arrive_here[col][v]));
    end
  end

  // Exact balance of the column loops over the allocator's counts. A flit
  // granted and not yet credited back through the allocator's register is
  // in the crossbar, on the column channel or in the column buffer.
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] column_balanced;

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column_balance
    int_flit_t selected;

    assign selected = u_switch.read_flit_s9[u_switch.u_crossbar.select_source_q[row]];

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic                  crossing;
      logic [CBUF_CNT_W+1:0] holding;

      assign crossing = u_switch.u_crossbar.select_valid_q[row] && (selected.out_vc == vc_t'(w));
      assign holding = (CBUF_CNT_W + 2)'(column_count_q[row][w])
          + (CBUF_CNT_W + 2)'(colbuf_credit_q[row][w]) + (CBUF_CNT_W + 2)'(column_arrive[row][w])
          + (CBUF_CNT_W + 2)'(crossing);
      assign column_balanced[row][w] =
          ((CBUF_CNT_W + 2)'(u_switch.u_alloc.occupancy_q[row][w]) == holding);
    end
  end

  // Tracked flit: picked on the row bus, it must be the departure of its
  // row input and VC that finds nothing ahead
  always_comb begin
    pick_col = '0;
    for (int col = TILE_COLS - 1; col >= 0; col--) begin
      if (track[col]) begin
        pick_col = COL_W'(col);
      end
    end
  end

  assign track_pick = ((track_state_q == TRACK_IDLE) || (REARM && track_state_q == TRACK_LEFT))
      && (|track)
      && (|arrive_here[pick_col]);
  assign track_depart = depart[track_col_q][track_vc_q];

  always_comb begin
    depart_row_index = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      if (depart_row[track_col_q][row]) begin
        depart_row_index = ROW_W'(row);
      end
    end
  end

  assign depart_flit = colch_flit[depart_row_index];
  assign track_arrives = (track_state_q == TRACK_WAITING) && track_depart && (track_ahead_q == '0);
  assign track_intact = (depart_flit[$bits(
      int_flit_t
  )-1:FLIT_W] == track_meta_q) && (depart_flit.data[TAG_W-1:0] == track_data_q) &&
      (depart_row_index == track_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_state_q <= TRACK_IDLE;
      track_col_q   <= '0;
      track_vc_q    <= '0;
      track_ahead_q <= '0;
      track_meta_q  <= '0;
      track_data_q  <= '0;
      track_row_q   <= '0;
    end else if (track_pick) begin
      track_state_q <= TRACK_WAITING;
      track_col_q <= pick_col;
      track_vc_q <= rowbus_flit_q[pick_col].vc;
      track_ahead_q <= inside_q[pick_col][rowbus_flit_q[pick_col].vc]
          - AHEAD_W'(depart[pick_col][rowbus_flit_q[pick_col].vc]);
      track_meta_q <= rowbus_flit_q[pick_col][$bits(int_flit_t)-1:FLIT_W];
      track_data_q <= rowbus_flit_q[pick_col].data[TAG_W-1:0];
      track_row_q <= rowbus_flit_q[pick_col].out_port[PORT_W-1:COL_W];
    end else if ((track_state_q == TRACK_WAITING) && track_depart) begin
      if (track_ahead_q == '0) begin
        track_state_q <= TRACK_LEFT;
      end else begin
        track_ahead_q <= track_ahead_q - AHEAD_W'(1);
      end
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tracked_intact : assert (!track_arrives || track_intact);
      tracked_not_lost :
      assert (track_state_q != TRACK_WAITING || track_ahead_q < inside_q[track_col_q][track_vc_q]);
    end
  end

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_check_input
    always_ff @(posedge clk) begin
      if (rst_n) begin
        one_departure_per_input : assert ((depart_row[col] & (depart_row[col] - 1'b1)) == '0);
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_ff @(posedge clk) begin
        if (rst_n) begin
          row_credit_with_departure : assert (depart[col][v] == credit_prev_q[col][v]);
          row_credit_count : assert (credit_matches[col][v]);
          row_credits_conserved : assert (row_balanced[col][v]);
          inside_lemma : assert (inside_balanced[col][v]);
        end
      end
    end
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_check_column
    always_ff @(posedge clk) begin
      if (rst_n) begin
        column_row_asked : assert (!colch_valid[row] || (colch_row[row] == ROW_W'(row)));
        column_buffer_fits : assert (column_total[row] <= (CBUF_CNT_W + 2)'(CBUF_DEPTH));
        column_shared_fits : assert (column_shared[row] <= (CBUF_CNT_W + 2)'(CB_SHARED));
        column_sharing_rule : assert (column_rule_kept[row]);
        column_credits_conserved : assert (&column_balanced[row]);
      end
    end

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      always_ff @(posedge clk) begin
        if (rst_n) begin
          column_head_on_free_vc :
          assert (!column_arrive[row][w] || (colch_head[row] == !column_open_q[row][w]));
          column_one_owner :
          assert (!column_arrive[row][w] || !column_open_q[row][w]
                  || (colch_owner[row] == column_owner_q[row][w]));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (track_arrives && track_meta_q[META_W-1] == 1'b0 && track_col_q == COL_W'(1));
      cover (column_arrive[1][1] && colch_flit[1].head && column_count_q[1][1] != '0);
      cover (column_total[0] == (CBUF_CNT_W + 2)'(CBUF_DEPTH));
    end
  end
`endif

endmodule
