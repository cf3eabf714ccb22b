// Fault controller sequencing checks
module klv_fault_ctrl_checker
  import klv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [RESET_TIME_W-1:0] reset_min_time,
    input logic [RESET_TIME_W-1:0] reset_timer,
    input logic                    in_reset,
    input logic                    reset_done,
    input logic                    ready,
    input logic                    dead,
    input logic                    drain,
    input logic                    drain_done,
    input logic                    watchdog_run,
    input logic                    watchdog_fire,
    input logic                    watchdog_activity,
    input logic                    watchdog_counting,
    input logic                    watchdog_reach,
    input logic                    dead_clear,
    input logic                    input_end,
    input logic                    flush
);

  // A net of its own keeps Verilator from seeing rst_n as both a synchronous
  // and an asynchronous reset
  logic global_reset;

  assign global_reset = !rst_n;

  // Ready
  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (global_reset) in_reset && !reset_done |-> !ready)
  else $error("port ready high during a port reset");

  ready_rises_after_min_time :
  assert property (@(posedge clk) disable iff (global_reset) $rose(
      ready
  ) && $past(
      in_reset
  ) |-> $past(
      reset_timer
  ) >= $past(
      reset_min_time
  ))
  else
    $error(
        "port ready rose after %0d cycles, minimum %0d", $past(reset_timer), $past(reset_min_time)
    );

  done_only_after_min_time :
  assert property (@(posedge clk) disable iff (global_reset)
      reset_done |-> reset_timer >= reset_min_time && drain_done && !ready)
  else $error("port reset done before its minimum time or drain");

  // Dead bit
  dead_set_by_watchdog :
  assert property (@(posedge clk) disable iff (global_reset) $rose(dead) |-> $past(watchdog_fire))
  else $error("link declared dead without the watchdog");

  write_meets_firing :
  assert property (@(posedge clk) disable iff (global_reset)
      watchdog_reach && dead_clear |=> !dead && !watchdog_counting)
  else $error("a LINK_DEAD write met the firing and the port died or the count went on");

  live_write_keeps_count :
  assert property (@(posedge clk) disable iff (global_reset)
      dead_clear && watchdog_run && watchdog_counting && !watchdog_reach
      && !watchdog_activity |=> watchdog_counting)
  else $error("a LINK_DEAD write to a live port restarted the watchdog");

  dead_cleared_by_software :
  assert property (@(posedge clk) disable iff (global_reset) $fell(dead) |-> $past(dead_clear))
  else $error("dead bit cleared without a write");

  input_ends_after_death :
  assert property (@(posedge clk) disable iff (global_reset) input_end == $past(watchdog_fire))
  else $error("input end pulse does not follow the declaration");

  // Drain and flush
  drain_while_down :
  assert property (@(posedge clk) disable iff (global_reset) drain == (dead || in_reset))
  else $error("drain mode %b with dead %b and reset %b", drain, dead, in_reset);

  done_needs_drain :
  assert property (@(posedge clk) disable iff (global_reset) drain_done |-> drain)
  else $error("drain done outside drain mode");

  flush_in_reset_only :
  assert property (@(posedge clk) disable iff (global_reset) flush |-> in_reset && !ready)
  else $error("input flush outside a port reset");

  flush_is_a_pulse :
  assert property (@(posedge clk) disable iff (global_reset) flush |=> !flush)
  else $error("input flush held for more than one cycle");


  // Corner cases reached
  link_declared_dead :
  cover property (@(posedge clk) disable iff (global_reset) $rose(dead));

  drain_completes :
  cover property (@(posedge clk) disable iff (global_reset) $rose(drain_done));

  port_reset_completes :
  cover property (@(posedge clk) disable iff (global_reset) $rose(reset_done));

  input_flushed :
  cover property (@(posedge clk) disable iff (global_reset) flush);

  link_revived :
  cover property (@(posedge clk) disable iff (global_reset) $fell(dead));

  write_wins_over_firing :
  cover property (@(posedge clk) disable iff (global_reset) watchdog_reach && dead_clear);

endmodule

bind klv_fault_ctrl klv_fault_ctrl_checker u_fault_ctrl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_min_time   (reset_min_time),
    .reset_timer      (reset_timer_q),
    .in_reset         (in_reset),
    .reset_done       (port_status.reset_done),
    .ready            (ready_q),
    .dead             (dead_q),
    .drain            (drain),
    .drain_done       (port_status.drain_done),
    .watchdog_run     (watchdog_run),
    .watchdog_fire    (watchdog_fire),
    .watchdog_activity(output_fault_activity),
    .watchdog_counting(watchdog_q != '0),
    .watchdog_reach   (watchdog_reach),
    .dead_clear       (port_ctrl.dead_clear),
    .input_end        (input_end_q),
    .flush            (flush_q)
);
