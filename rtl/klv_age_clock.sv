// Stamp clock of a tile and the cutoff of the age threshold
//
// Every tile counts the same cycles from the one router reset, so a stamp
// taken in one tile reads correctly in any other. The cutoff is the stamp of
// a head that reaches the age threshold in this cycle, formed one cycle ahead
// so that the allocators see it straight from a flop.
module klv_age_clock
  import klv_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic   [AGE_W-1:0] threshold,
    output stamp_t             age_clock,
    output stamp_t             age_cutoff
);

  stamp_t clock_q;
  stamp_t clock_next;
  stamp_t cutoff_q;

  assign clock_next = clock_q + stamp_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q  <= '0;
      cutoff_q <= '0;
    end else begin
      clock_q  <= clock_next;
      cutoff_q <= clock_next - stamp_t'(threshold);
    end
  end

  assign age_clock  = clock_q;
  assign age_cutoff = cutoff_q;

endmodule
