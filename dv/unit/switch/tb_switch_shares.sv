// Switch slice testbench, shares of one column VC
module tb_switch_shares;

  tb_tile_switch #(
      .SHARES_ONLY(1'b1)
  ) u_tb ();

endmodule
