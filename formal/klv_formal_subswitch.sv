// Formal harness of the subswitch allocator
//
// Each row buffer queue is modelled by its front only. A front holds until it
// is read, takes its head flag from the last tail read, and keeps the target
// row, column VC and class of its head for the whole packet, so every queue
// carries well-formed packets. The queue depth behind the front is free. Each
// column buffer is a count per VC that returns a credit for any flit it
// holds, with free blocked bits. Heads get a free one-bit stamp against a
// zero cutoff, so the solver chooses which heads are escalated by stamp,
// and the lift requests of the row inputs are free as well. The flit shown
// behind each front is free too, so a reservation for an owner's next head
// may name a head that never comes. The properties are about grants and
// credits and hold for any such choice.
module klv_formal_subswitch
  import klv_pkg::*;
#(
    parameter int AGE_THRESHOLD = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 arrive,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 arrive_tail,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] arrive_row,
    input vc_t     [TILE_COLS-1:0][NUM_VCS-1:0]                 arrive_out_vc,
    input sclass_t [TILE_COLS-1:0][NUM_VCS-1:0]                 arrive_class,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 arrive_old,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 lift,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][RBUF_CNT_W-1:0] queue_count,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 next_valid,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0]                 next_head,
    input logic    [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] next_row,
    input vc_t     [TILE_COLS-1:0][NUM_VCS-1:0]                 next_out_vc,
    input sclass_t [TILE_COLS-1:0][NUM_VCS-1:0]                 next_class,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 column_read,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 column_blocked
);

  localparam int CB_SHARED = CBUF_DEPTH - NUM_VCS;
  localparam int SUM_W = CBUF_CNT_W + 2;

  // Row buffer fronts
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_valid_q;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_tail_q;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 inside_packet_q;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0][     ROW_W-1:0] front_row_q;
  vc_t     [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_out_vc_q;
  sclass_t [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_class_q;
  stamp_t  [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_stamp_q;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_head;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0][RBUF_CNT_W-1:0] front_count;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 front_read;

  // Allocator outputs
  logic    [   TILE_COLS-1:0]                                read_valid;
  vc_t     [   TILE_COLS-1:0]                                read_vc;
  logic    [   TILE_ROWS-1:0]                                column_valid;
  logic    [   TILE_ROWS-1:0][    COL_W-1:0]                 column_source;
  logic    [   TILE_COLS-1:0][  NUM_VCS-1:0]                 queue_blocked;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0][REQCOUNT_W-1:0] column_reqcount;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 column_lifted;
  logic    [NUM_SCLASSES-1:0][ WEIGHT_W-1:0]                 class_weight;

  // Grants seen per column output
  logic    [   TILE_ROWS-1:0]                                grant_head;
  logic    [   TILE_ROWS-1:0]                                grant_tail;
  vc_t     [   TILE_ROWS-1:0]                                grant_out_vc;
  vc_t     [   TILE_ROWS-1:0]                                grant_in_vc;
  logic    [   TILE_ROWS-1:0]                                grant_row_ok;
  logic    [   TILE_COLS-1:0][TILE_ROWS-1:0]                 granted;
  logic    [   TILE_COLS-1:0]                                read_of_front;

  // Column VC owners and column buffers
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 column_open_q;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0][     COL_W-1:0] column_owner_col_q;
  vc_t     [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 column_owner_vc_q;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0][CBUF_CNT_W-1:0] column_count_q;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 column_send;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 colbuf_credit;
  logic    [   TILE_ROWS-1:0][    SUM_W-1:0]                 column_total;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0][    SUM_W-1:0]   column_seen;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 colbuf_credit_q;
  logic    [   TILE_ROWS-1:0][  NUM_VCS-1:0]                 colbuf_blocked_q;
  logic    [   TILE_ROWS-1:0][    SUM_W-1:0]                 column_shared;
  logic    [   TILE_ROWS-1:0]                                head_ok;
  logic    [   TILE_ROWS-1:0]                                owner_ok;
  logic    [   TILE_ROWS-1:0]                                credit_ok;

  for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_weight
    assign class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
  end

  // Row buffer fronts
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_front_col
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_front_vc
      assign front_head[col][v] = !inside_packet_q[col][v];
      assign front_read[col][v] = read_valid[col] && (read_vc[col] == vc_t'(v));
      assign front_count[col][v] = (queue_count[col][v] > RBUF_CNT_W'(RBUF_DEPTH))
          ? RBUF_CNT_W'(RBUF_DEPTH) : queue_count[col][v];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          front_valid_q[col][v]   <= 1'b0;
          front_tail_q[col][v]    <= 1'b0;
          front_row_q[col][v]     <= '0;
          front_out_vc_q[col][v]  <= '0;
          front_class_q[col][v]   <= '0;
          front_stamp_q[col][v]   <= '0;
          inside_packet_q[col][v] <= 1'b0;
        end else begin
          if (!front_valid_q[col][v] || front_read[col][v]) begin
            front_valid_q[col][v] <= arrive[col][v];
            front_tail_q[col][v]  <= arrive_tail[col][v];
            front_stamp_q[col][v] <= stamp_t'(!arrive_old[col][v]);
          end

          // A new packet takes its target once its head is at the front
          if ((!front_valid_q[col][v] || front_read[col][v])
              && (front_read[col][v] ? front_tail_q[col][v] : !inside_packet_q[col][v])) begin
            front_row_q[col][v]    <= arrive_row[col][v];
            front_out_vc_q[col][v] <= arrive_out_vc[col][v];
            front_class_q[col][v]  <= arrive_class[col][v];
          end

          if (front_read[col][v]) begin
            inside_packet_q[col][v] <= !front_tail_q[col][v];
          end
        end
      end
    end
  end

  klv_subswitch_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_valid      (front_valid_q),
      .front_head       (front_head),
      .front_tail       (front_tail_q),
      .front_row        (front_row_q),
      .front_out_vc     (front_out_vc_q),
      .front_class      (front_class_q),
      .front_count      (front_count),
      .front_stamp      (front_stamp_q),
      .cfg_class_weight (class_weight),
      .cfg_age_threshold(AGE_W'(AGE_THRESHOLD)),
      .age_cutoff       ('0),
      .colbuf_credit    (colbuf_credit),
      .colbuf_blocked   (column_blocked),
      .front_lift       (lift),
      .second_valid     (next_valid),
      .second_head      (next_head),
      .second_row       (next_row),
      .second_out_vc    (next_out_vc),
      .second_class     (next_class),
      .read_valid       (read_valid),
      .read_vc          (read_vc),
      .column_valid     (column_valid),
      .column_source    (column_source),
      .queue_blocked    (queue_blocked),
      .column_reqcount  (column_reqcount),
      .column_lifted    (column_lifted)
  );

  // Grants, looked up at their row input
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_granted
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      assign granted[col][row] = column_valid[row] && (column_source[row] == COL_W'(col));
    end

    assign read_of_front[col] = !read_valid[col] || front_valid_q[col][read_vc[col]];
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_grant
    logic [COL_W-1:0] source;

    assign source = column_source[row];
    assign grant_in_vc[row] = read_vc[source];
    assign grant_head[row] = front_head[source][grant_in_vc[row]];
    assign grant_tail[row] = front_tail_q[source][grant_in_vc[row]];
    assign grant_out_vc[row] = front_out_vc_q[source][grant_in_vc[row]];
    assign grant_row_ok[row] = !column_valid[row]
        || (read_valid[source] && front_row_q[source][grant_in_vc[row]] == ROW_W'(row));

    // A head only on a free column VC, every other flit from its owner
    assign head_ok[row] = !column_valid[row]
        || (grant_head[row] == !column_open_q[row][grant_out_vc[row]]);
    assign owner_ok[row] = !column_valid[row] || grant_head[row]
        || ((column_owner_col_q[row][grant_out_vc[row]] == source)
            && (column_owner_vc_q[row][grant_out_vc[row]] == grant_in_vc[row]));

    // The allocator takes credits and blocked bits through a register, so
    // at a grant it still counts the credit returned in the cycle before
    always_comb begin
      column_total[row]  = '0;
      column_shared[row] = '0;
      for (int w = 0; w < NUM_VCS; w++) begin
        column_seen[row][w] = SUM_W'(column_count_q[row][w]) + SUM_W'(colbuf_credit_q[row][w]);
        column_total[row] = column_total[row] + SUM_W'(column_count_q[row][w]);
        if (column_seen[row][w] > SUM_W'(1)) begin
          column_shared[row] = column_shared[row] + column_seen[row][w] - SUM_W'(1);
        end
      end
    end

    // The reserved slot, or a shared slot for a VC that is not blocked
    assign credit_ok[row] = !column_valid[row]
        || (column_seen[row][grant_out_vc[row]] == '0)
        || ((column_shared[row] < SUM_W'(CB_SHARED)) && !colbuf_blocked_q[row][grant_out_vc[row]]);

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      assign column_send[row][w]   = column_valid[row] && (grant_out_vc[row] == vc_t'(w));
      assign colbuf_credit[row][w] = column_read[row][w] && (column_count_q[row][w] != '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          column_count_q[row][w] <= '0;
        end else if (column_send[row][w] != colbuf_credit[row][w]) begin
          column_count_q[row][w] <= column_send[row][w] ? column_count_q[row][w] + CBUF_CNT_W'(1)
                                                        : column_count_q[row][w] - CBUF_CNT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          column_open_q[row][w]      <= 1'b0;
          column_owner_col_q[row][w] <= '0;
          column_owner_vc_q[row][w]  <= '0;
        end else if (column_send[row][w]) begin
          column_open_q[row][w]      <= !grant_tail[row];
          column_owner_col_q[row][w] <= source;
          column_owner_vc_q[row][w]  <= grant_in_vc[row];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit_q  <= '0;
      colbuf_blocked_q <= '0;
    end else begin
      colbuf_credit_q  <= colbuf_credit;
      colbuf_blocked_q <= column_blocked;
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_check_input
    always_ff @(posedge clk) begin
      if (rst_n) begin
        one_grant_per_input : assert ((granted[col] & (granted[col] - 1'b1)) == '0);
        read_matches_grant : assert (read_valid[col] == (|granted[col]));
        read_of_valid_front : assert (read_of_front[col]);
      end
    end
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_check_column
    always_ff @(posedge clk) begin
      if (rst_n) begin
        grant_to_own_row : assert (grant_row_ok[row]);
        head_on_free_vc : assert (head_ok[row]);
        body_from_owner : assert (owner_ok[row]);
        send_with_credit : assert (credit_ok[row]);
        column_buffer_fits : assert (column_total[row] <= SUM_W'(CBUF_DEPTH));
        shared_lemma : assert (SUM_W'(u_alloc.shared_q[row]) == column_shared[row]);
      end
    end

    // Strengthening for the unbounded proof: the allocator's counts are the
    // model's with the registered credit added back
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_lemma
      always_ff @(posedge clk) begin
        if (rst_n) begin
          occupancy_lemma : assert (SUM_W'(u_alloc.occupancy_q[row][w]) == column_seen[row][w]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (column_valid[0] && grant_head[0] && column_count_q[0][grant_out_vc[0]] != '0);
      cover (column_valid[1] && !grant_head[1] && column_source[1] == COL_W'(1)
             && column_total[1] == SUM_W'(CBUF_DEPTH - 1));
    end
  end
`endif

endmodule
