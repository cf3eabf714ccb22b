// Corner cases that span units of one tile
module klv_tb_cover_tile
  import klv_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               active_bank,
    input logic                               watchdog_fire,
    input logic [NUM_QUEUES-1:0]              list_valid,
    input logic [   NUM_VCS-1:0]              link_vc_held,
    input logic [ TILE_ROWS-1:0][NUM_VCS-1:0] head_waiting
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

  link_dead_mid_packet_with_heads_waiting :
  cover property (@(posedge clk) disable iff (in_reset)
      watchdog_fire && ((link_vc_held & head_waiting_on_vc) != '0));

  link_dead_with_three_rows_waiting :
  cover property (@(posedge clk) disable iff (in_reset)
      watchdog_fire && (link_vc_held != '0) && (rows_waiting >= 3));

  bank_swap_with_flits_buffered :
  cover property (@(posedge clk) disable iff (in_reset) $changed(
      active_bank
  ) && (list_valid != '0));

endmodule

bind klv_tile klv_tb_cover_tile u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .active_bank  (cfg_global.active_bank),
    .watchdog_fire(u_fault_ctrl.watchdog_fire),
    .list_valid   (u_input_port.u_input_buffer.list_valid_q),
    .link_vc_held (u_tile_output.u_output_alloc.held),
    .head_waiting (u_tile_output.u_output_alloc.head_waiting)
);
