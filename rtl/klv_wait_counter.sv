// Saturating wait counter with an escalation threshold
module klv_wait_counter #(
    parameter int W = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         waiting,
    input  logic         clear,
    input  logic [W-1:0] threshold,
    output logic         escalated,
    output logic [W-1:0] count
);

  logic [W-1:0] count_q;
  logic         count_enable;
  logic [W-1:0] count_next;

  assign count_enable = clear || (waiting && (count_q != '1));
  assign count_next   = clear ? '0 : count_q + W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= count_next;
    end
  end

  assign escalated = waiting && (count_q >= threshold);
  assign count     = count_q;

endmodule
