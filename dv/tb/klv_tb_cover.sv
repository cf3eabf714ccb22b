// Corner cases that span units of the tile
//
// These bind to units inside the tile, never to klv_tile itself, because the
// tile is a hierarchical block and the top-level build sees only its ports.

module klv_tb_cover_output
  import klv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fault_drain,
    input logic                              starved,
    input logic [  NUM_VCS-1:0]              link_vc_held,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] head_waiting
);

  logic               in_reset;
  logic [NUM_VCS-1:0] head_waiting_on_vc;
  int                 rows_waiting;

  assign in_reset = !rst_n;

  always_comb begin
    head_waiting_on_vc = '0;
    rows_waiting = 0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      head_waiting_on_vc |= head_waiting[k];
      if (head_waiting[k] != '0) begin
        rows_waiting++;
      end
    end
  end

  // A drain that starts while the output is starved of credit is a dead-link declaration
  starved_link_dies_mid_packet_with_heads_waiting :
  cover property (@(posedge clk) disable iff (in_reset) $rose(
      fault_drain
  ) && starved && ((link_vc_held & head_waiting_on_vc) != '0));

  starved_link_dies_with_three_rows_waiting :
  cover property (@(posedge clk) disable iff (in_reset) $rose(
      fault_drain
  ) && starved && (link_vc_held != '0) && (rows_waiting >= 3));

endmodule

module klv_tb_cover_input
  import klv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  active_bank,
    input logic [ NUM_LISTS-1:0] list_valid
);

  logic in_reset;

  assign in_reset = !rst_n;

  bank_swap_with_flits_buffered :
  cover property (@(posedge clk) disable iff (in_reset) $changed(
      active_bank
  ) && (list_valid != '0));

endmodule

bind klv_tile_output klv_tb_cover_output u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .fault_drain (fault_drain),
    .starved     (output_fault_starved),
    .link_vc_held(u_output_alloc.held),
    .head_waiting(u_output_alloc.head_waiting)
);

bind klv_input_port klv_tb_cover_input u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .active_bank(cfg_global.active_bank),
    .list_valid (u_input_buffer.list_valid_q)
);
