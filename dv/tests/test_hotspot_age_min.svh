// Hotspot head waits at the smallest age threshold, one class on every input; the register
// refuses anything smaller
`include "hotspot_age.svh"

task automatic test_hotspot_age_min();
  reg_write(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_MIN - 1));
  reg_expect(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_RESET));
  hs_age_test("hotspot_age_min", AGE_THRESHOLD_MIN, 1'b0);
endtask
