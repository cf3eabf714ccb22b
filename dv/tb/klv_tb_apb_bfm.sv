// APB4 requester
module klv_tb_apb_bfm
  import klv_tb_sb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  output logic psel,
  output logic penable,
  output logic pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0] pstrb,
  output logic [2:0] pprot,
  input logic [31:0] prdata,
  input logic pready,
  input logic pslverr
);

  int timeout_cycles = 1000;
  int last_wait_cycles = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer: setup phase, then access phase until PREADY. Outputs change on the falling
  // edge only, so they never race the sampling edge. The caller starts on a falling edge
  // (at_negedge) to follow the previous transfer with no idle cycle, and calls idle()
  // half a cycle after the last one.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] read_data,
                          output logic error, input bit at_negedge = 1'b0);
    int waited;
    if (!at_negedge) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    pprot = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
      if (waited > timeout_cycles) begin
        sb_error($sformatf("APB transfer to 0x%04h got no PREADY in %0d cycles", addr, waited));
        break;
      end
    end
    last_wait_cycles = waited;
    read_data = prdata;
    error = pslverr;
  endtask

  task automatic idle();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic error,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, error);
    @(negedge clk);
    idle();
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic error);
    transfer(1'b0, addr, 32'h0, 4'h0, data, error);
    @(negedge clk);
    idle();
  endtask

endmodule
