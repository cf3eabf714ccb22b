// Hotspot head waits at the reset age threshold, every input offering the four classes;
// the reset threshold is above the fair-share wait of class 3 at the reset weights
`include "hotspot_age.svh"

task automatic test_hotspot_age_default();
  hs_age_test("hotspot_age_default", AGE_THRESHOLD_RESET, 1'b1);
endtask
