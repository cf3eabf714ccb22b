// 63-to-1 hotspot of 8-flit packets in one class; every input gets an equal share
`include "hotspot_helpers.svh"

task automatic test_hotspot_fair();
  cfg_terminal_fabric();
  hs_setup(rand_range(0, NUM_PORTS - 1));
  $display("hotspot_fair: %0d inputs to output %0d", hs_senders(), hs_output);
  hs_run("hotspot_fair");
  hs_check_inputs("hotspot_fair");
  hs_finish();
endtask
