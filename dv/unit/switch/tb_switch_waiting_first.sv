// Switch slice testbench, waiting-first case alone
module tb_switch_waiting_first;

  tb_tile_switch #(
      .WAITING_FIRST_ONLY(1'b1)
  ) u_tb ();

endmodule
