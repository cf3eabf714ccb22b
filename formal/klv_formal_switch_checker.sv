// Tracked-flit, ownership and credit checks of the switch slice harness, for simulation
module klv_formal_switch_checker
  import klv_pkg::*;
#(
    parameter int OWNER_W = 3,
    parameter int AHEAD_W = 5
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              track_arrives,
    input logic                                              track_intact,
    input logic                                              track_waiting,
    input logic [  AHEAD_W-1:0]                              track_ahead,
    input logic [  AHEAD_W-1:0]                              track_inside,
    input logic [TILE_COLS-1:0][ TILE_ROWS-1:0]              depart_row,
    input logic [TILE_COLS-1:0][   NUM_VCS-1:0]              depart,
    input logic [TILE_COLS-1:0][   NUM_VCS-1:0]              credit_prev,
    input logic [TILE_COLS-1:0][   NUM_VCS-1:0]              credit_matches,
    input logic [TILE_COLS-1:0][   NUM_VCS-1:0]              row_balanced,
    input logic [TILE_ROWS-1:0]                              colch_valid,
    input logic [TILE_ROWS-1:0][     ROW_W-1:0]              colch_row,
    input logic [TILE_ROWS-1:0]                              colch_head,
    input logic [TILE_ROWS-1:0][   OWNER_W-1:0]              colch_owner,
    input logic [TILE_ROWS-1:0][   NUM_VCS-1:0]              column_arrive,
    input logic [TILE_ROWS-1:0][   NUM_VCS-1:0]              column_open,
    input logic [TILE_ROWS-1:0][   NUM_VCS-1:0][OWNER_W-1:0] column_owner,
    input logic [TILE_ROWS-1:0][CBUF_CNT_W+1:0]              column_total,
    input logic [TILE_ROWS-1:0][CBUF_CNT_W+1:0]              column_shared,
    input logic [TILE_ROWS-1:0]                              column_rule_kept,
    input logic [TILE_ROWS-1:0][   NUM_VCS-1:0]              column_balanced
);

  localparam int CB_SHARED = CBUF_DEPTH - NUM_VCS;

  tracked_intact :
  assert property (@(posedge clk) disable iff (!rst_n) track_arrives |-> track_intact)
  else $error("switch: tracked flit lost, duplicated, reordered or corrupted");

  tracked_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) track_waiting |-> track_ahead < track_inside)
  else
    $error("switch: tracked flit has %0d ahead of it with %0d inside", track_ahead, track_inside);

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_input
    one_departure_per_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(depart_row[col]))
    else $error("switch: row input %0d leaves on columns %b at once", col, depart_row[col]);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      row_credit_with_departure :
      assert property (@(posedge clk) disable iff (!rst_n) depart[col][v] == credit_prev[col][v])
      else $error("switch: row input %0d VC %0d credit and departure apart", col, v);

      row_credit_count :
      assert property (@(posedge clk) disable iff (!rst_n) credit_matches[col][v])
      else $error("switch: row input %0d VC %0d sender count differs from the flits held", col, v);

      row_credits_conserved :
      assert property (@(posedge clk) disable iff (!rst_n) row_balanced[col][v])
      else
        $error("switch: row input %0d VC %0d sender count differs from the slice's state", col, v);
    end
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column
    column_row_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
        colch_valid[row] |-> colch_row[row] == ROW_W'(row))
    else $error("switch: column %0d carries a flit for row %0d", row, colch_row[row]);

    column_buffer_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        column_total[row] <= (CBUF_CNT_W + 2)'(CBUF_DEPTH))
    else $error("switch: column buffer %0d holds %0d flits", row, column_total[row]);

    column_shared_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        column_shared[row] <= (CBUF_CNT_W + 2)'(CB_SHARED))
    else $error("switch: column buffer %0d uses %0d shared slots", row, column_shared[row]);

    column_sharing_rule :
    assert property (@(posedge clk) disable iff (!rst_n) column_rule_kept[row])
    else $error("switch: column %0d took a shared slot it had no right to", row);

    column_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n) &column_balanced[row])
    else $error("switch: column %0d allocator counts differ from the flits in the loop", row);

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      column_head_on_free_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
          column_arrive[row][w] |-> colch_head[row] == !column_open[row][w])
      else $error("switch: column VC (%0d, %0d) head inside a packet or body outside", row, w);

      column_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          (column_arrive[row][w] && column_open[row][w]) |-> colch_owner[row] == column_owner[row][w])
      else $error("switch: column VC (%0d, %0d) carries a flit of another owner", row, w);
    end
  end

endmodule

bind klv_formal_switch klv_formal_switch_checker #(
    .OWNER_W(OWNER_W),
    .AHEAD_W(AHEAD_W)
) u_formal_switch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .track_arrives   (track_arrives),
    .track_intact    (track_intact),
    .track_waiting   (track_state_q == TRACK_WAITING),
    .track_ahead     (track_ahead_q),
    .track_inside    (inside_q[track_col_q][track_vc_q]),
    .depart_row      (depart_row),
    .depart          (depart),
    .credit_prev     (credit_prev_q),
    .credit_matches  (credit_matches),
    .row_balanced    (row_balanced),
    .colch_valid     (colch_valid),
    .colch_row       (colch_row),
    .colch_head      (colch_head),
    .colch_owner     (colch_owner),
    .column_arrive   (column_arrive),
    .column_open     (column_open_q),
    .column_owner    (column_owner_q),
    .column_total    (column_total),
    .column_shared   (column_shared),
    .column_rule_kept(column_rule_kept),
    .column_balanced (column_balanced)
);
