// Start-up reset of the formal harnesses
//
// The solver starts from any state, so reset is assumed low in the first
// cycle and high from then on. Reset is therefore proved only at the start.
module klv_formal_reset (
    input logic clk,
    input logic rst_n
);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end
`endif

endmodule
