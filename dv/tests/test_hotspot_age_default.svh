// Hotspot head waits at the reset age threshold
`include "hotspot_age.svh"

task automatic test_hotspot_age_default();
  hs_age_test("hotspot_age_default", AGE_THRESHOLD_RESET);
endtask
