// Link partner of one router port: injects queued packets on held credits, grants credits
// to the router output by the programmed return mode and hands every output flit to the
// scoreboard. Everything is sampled and driven on the rising edge. Packets wait in one
// queue per VC and service class, and the next packet of a VC is taken by the router's
// class weights. The work is done by klv_tb_link_pkg::link_core::step.
module klv_tb_link_bfm
  import klv_pkg::*;
  import klv_tb_link_pkg::*;
(
  input logic clk,
  input int port_number,
  input logic rst_n,
  input logic [31:0] tb_cycle,

  output logic rx_valid,
  output logic rx_head,
  output logic rx_tail,
  output logic rx_poison,
  output vc_t rx_vc,
  output logic [FLIT_W-1:0] rx_data,
  input logic [NUM_VCS-1:0] rx_credit,
  input logic ready,
  output logic partner_ready,

  input logic tx_valid,
  input logic tx_head,
  input logic tx_tail,
  input logic tx_poison,
  input vc_t tx_vc,
  input logic [FLIT_W-1:0] tx_data,
  output logic [NUM_VCS-1:0] tx_credit
);

  // One model for all 64 instances keeps the build small
  /* verilator no_inline_module */

  always @(posedge clk) begin
    link_drive_t drive;
    drive = link_core::step(port_number, rst_n, ready, partner_ready, rx_credit, tx_valid,
                            tx_head, tx_tail, tx_poison, tx_vc, tx_data, tb_cycle);
    rx_valid <= drive.rx_valid;
    partner_ready <= drive.partner_ready;
    tx_credit <= drive.tx_credit;
    if (drive.flit_drive) begin
      rx_head <= drive.rx_head;
      rx_tail <= drive.rx_tail;
      rx_poison <= drive.rx_poison;
      rx_vc <= drive.rx_vc;
      rx_data <= drive.rx_data;
    end
  end

endmodule
