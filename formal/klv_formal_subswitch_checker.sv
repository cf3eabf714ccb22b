// Column VC ownership and column credit checks of the subswitch harness, for simulation
module klv_formal_subswitch_checker
  import klv_pkg::*;
#(
    parameter int SUM_W = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [TILE_COLS-1:0][TILE_ROWS-1:0] granted,
    input logic [TILE_COLS-1:0]                read_valid,
    input logic [TILE_COLS-1:0]                read_of_front,
    input logic [TILE_ROWS-1:0]                grant_row_ok,
    input logic [TILE_ROWS-1:0]                head_ok,
    input logic [TILE_ROWS-1:0]                owner_ok,
    input logic [TILE_ROWS-1:0]                credit_ok,
    input logic [TILE_ROWS-1:0][    SUM_W-1:0] column_total
);

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_input
    one_grant_per_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted[col]))
    else $error("subswitch: row input %0d granted to columns %b", col, granted[col]);

    read_matches_grant :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[col] == (|granted[col]))
    else $error("subswitch: row input %0d read without a grant or granted without a read", col);

    read_of_valid_front :
    assert property (@(posedge clk) disable iff (!rst_n) read_of_front[col])
    else $error("subswitch: row input %0d read an empty queue", col);
  end

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column
    grant_to_own_row :
    assert property (@(posedge clk) disable iff (!rst_n) grant_row_ok[row])
    else $error("subswitch: column %0d granted a flit for another row", row);

    head_on_free_vc :
    assert property (@(posedge clk) disable iff (!rst_n) head_ok[row])
    else $error("subswitch: column %0d head on an owned VC or body on a free one", row);

    body_from_owner :
    assert property (@(posedge clk) disable iff (!rst_n) owner_ok[row])
    else $error("subswitch: column %0d body flit from a queue that does not own its VC", row);

    send_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) credit_ok[row])
    else $error("subswitch: column %0d sent without a reserved or shared slot", row);

    column_buffer_fits :
    assert property (@(posedge clk) disable iff (!rst_n) column_total[row] <= SUM_W'(CBUF_DEPTH))
    else $error("subswitch: column buffer %0d holds %0d flits", row, column_total[row]);
  end

endmodule

bind klv_formal_subswitch klv_formal_subswitch_checker #(
    .SUM_W(SUM_W)
) u_formal_subswitch_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .granted      (granted),
    .read_valid   (read_valid),
    .read_of_front(read_of_front),
    .grant_row_ok (grant_row_ok),
    .head_ok      (head_ok),
    .owner_ok     (owner_ok),
    .credit_ok    (credit_ok),
    .column_total (column_total)
);
