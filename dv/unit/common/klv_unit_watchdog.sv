// Cycle watchdog bound into every unit testbench
module klv_unit_watchdog (
    input logic clk
);

  longint cycles = 0;
  longint limit = 5_000_000;

  initial begin
    void'($value$plusargs("UNIT_MAX_CYCLES=%d", limit));
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= limit) begin
      $display("FAIL unit cycle watchdog: no finish after %0d cycles", limit);
      $fatal(1, "unit cycle watchdog");
    end
  end

  final begin
    $display("UNIT_CYCLES %0d", cycles);
  end

endmodule
