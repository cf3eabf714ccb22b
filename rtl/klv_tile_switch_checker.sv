// Column VC ownership and column credit checks for the switch slice, against
// the credits and blocked bits as they land in the allocator
module klv_tile_switch_checker
  import klv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [TILE_COLS-1:0]                              read_valid,
    input vc_t  [TILE_COLS-1:0]                              read_vc,
    input logic [TILE_ROWS-1:0]                              column_valid,
    input logic [TILE_ROWS-1:0][  COL_W-1:0]                 column_source,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0]                 front_head,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0]                 front_tail,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] front_row,
    input vc_t  [TILE_COLS-1:0][NUM_VCS-1:0]                 front_out_vc,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_credit,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_blocked,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] design_occupancy,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0]                 escalated,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0]                 row_lift,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0]                 column_lift
);

  localparam int SHARED_SLOTS = CBUF_DEPTH - NUM_VCS;

  // Shadow state, rebuilt from the grants alone
  logic [TILE_ROWS-1:0][NUM_VCS-1:0]                 open_q;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0][     COL_W-1:0] open_col_q;
  vc_t  [TILE_ROWS-1:0][NUM_VCS-1:0]                 open_vc_q;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] count_q;

  logic                                              in_reset;

  assign in_reset = !rst_n;

  // One grant per row input
  for (genvar col = 0; col < TILE_COLS; col++) begin : g_row_input
    logic [TILE_ROWS-1:0] granted;

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      assign granted[row] = column_valid[row] && (column_source[row] == COL_W'(col));
    end

    one_grant_per_input :
    assert property (@(posedge clk) disable iff (in_reset) $onehot0(granted))
    else $error("switch: row input %0d granted to columns %b", col, granted);

    read_matches_grant :
    assert property (@(posedge clk) disable iff (in_reset) read_valid[col] == (|granted))
    else $error("switch: row input %0d read %b against grants %b", col, read_valid[col], granted);
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column
    logic [COL_W-1:0] source;
    vc_t              in_vc;
    logic             head;
    logic             tail;
    vc_t              out_vc;
    int               shared_used;
    int               held_total;

    assign source = column_source[row];
    assign in_vc  = read_vc[source];
    assign head   = front_head[source][in_vc];
    assign tail   = front_tail[source][in_vc];
    assign out_vc = front_out_vc[source][in_vc];

    always_comb begin
      shared_used = 0;
      held_total  = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        held_total += int'(count_q[row][vc]);
        if (count_q[row][vc] > 1) begin
          shared_used += int'(count_q[row][vc]) - 1;
        end
      end
    end

    grant_to_own_column :
    assert property (@(posedge clk) disable iff (in_reset)
        column_valid[row] |-> (front_row[source][in_vc] == ROW_W'(row)))
    else $error("switch: column %0d takes a flit for column %0d", row, front_row[source][in_vc]);

    // A head opens its column VC only while no packet holds it, and every
    // later flit on that VC comes from the same row input and arrival VC.
    head_on_free_vc :
    assert property (@(posedge clk) disable iff (in_reset)
        (column_valid[row] && head) |-> !open_q[row][out_vc])
    else $error("switch: head on column VC (%0d, %0d) while it is owned", row, out_vc);

    body_from_owner :
    assert property (@(posedge clk) disable iff (in_reset)
        (column_valid[row] && !head) |->
        (open_q[row][out_vc] && open_col_q[row][out_vc] == source
         && open_vc_q[row][out_vc] == in_vc))
    else
      $error(
          "switch: flit on column VC (%0d, %0d) from %0d/%0d, not its owner",
          row,
          out_vc,
          source,
          in_vc
      );

    // Column buffer sharing rule
    send_with_credit :
    assert property (@(posedge clk) disable iff (in_reset)
        column_valid[row] |-> (count_q[row][out_vc] == '0
         || (shared_used < SHARED_SLOTS && !colbuf_blocked[row][out_vc])))
    else $error("switch: flit to column (%0d, %0d) without a credit", row, out_vc);

    column_buffer_in_range :
    assert property (@(posedge clk) disable iff (in_reset) held_total <= CBUF_DEPTH)
    else $error("switch: column buffer %0d holds %0d flits", row, held_total);

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic sent;

      assign sent = column_valid[row] && (out_vc == VC_W'(vc));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[row][vc]     <= 1'b0;
          open_col_q[row][vc] <= '0;
          open_vc_q[row][vc]  <= '0;
        end else if (sent) begin
          open_q[row][vc]     <= !tail;
          open_col_q[row][vc] <= source;
          open_vc_q[row][vc]  <= in_vc;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[row][vc] <= '0;
        end else if (sent != colbuf_credit[row][vc]) begin
          count_q[row][vc] <= sent ? count_q[row][vc] + 1'b1 : count_q[row][vc] - 1'b1;
        end
      end

      credit_for_held_flit :
      assert property (@(posedge clk) disable iff (in_reset)
          colbuf_credit[row][vc] |-> (count_q[row][vc] != '0))
      else $error("switch: credit for empty column VC (%0d, %0d)", row, vc);

      counter_in_range :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(design_occupancy[row][vc]) <= CBUF_DEPTH)
      else $error("switch: credit counter (%0d, %0d) is %0d", row, vc, design_occupancy[row][vc]);

      counter_matches :
      assert property (@(posedge clk) disable iff (in_reset)
          design_occupancy[row][vc] == count_q[row][vc])
      else
        $error(
            "switch: credit counter (%0d, %0d) is %0d, expected %0d",
            row,
            vc,
            design_occupancy[row][vc],
            count_q[row][vc]
        );

      head_follows_tail :
      cover property (@(posedge clk) disable iff (in_reset)
          (sent && tail && !head) ##1 (column_valid[row] && head && out_vc == VC_W'(vc)));
    end
  end

  // Corner cases reached
  column_head_escalated :
  cover property (@(posedge clk) disable iff (in_reset) $rose(|escalated));

  column_vc_blocked :
  cover property (@(posedge clk) disable iff (in_reset) colbuf_blocked != '0);

  row_bus_lift_reaches_subswitch :
  cover property (@(posedge clk) disable iff (in_reset) row_lift != '0);

  column_lift_sent_to_output :
  cover property (@(posedge clk) disable iff (in_reset) column_lift != '0);

endmodule

bind klv_tile_switch klv_tile_switch_checker u_tile_switch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .read_valid      (read_valid_s8),
    .read_vc         (read_vc_s8),
    .column_valid    (column_valid_s8),
    .column_source   (column_source_s8),
    .front_head      (front_head),
    .front_tail      (front_tail),
    .front_row       (front_row),
    .front_out_vc    (front_out_vc),
    .colbuf_credit   (u_alloc.colbuf_credit_q),
    .colbuf_blocked  (u_alloc.colbuf_blocked_q),
    .design_occupancy(u_alloc.occupancy_q),
    .escalated       (u_alloc.escalated),
    .row_lift        (rowbus_lift_q),
    .column_lift     (colch_lifted_q)
);
