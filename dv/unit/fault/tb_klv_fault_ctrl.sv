// Unit test of the fault and drain controller
module tb_klv_fault_ctrl;
  import klv_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  logic         [  WATCHDOG_W-1:0] watchdog_interval;
  logic         [RESET_TIME_W-1:0] reset_min_time;
  port_ctrl_t                      port_ctrl;
  logic                            starved;
  logic                            activity;
  logic                            busy;
  logic                            quiet;
  logic                            ready;
  logic                            down;
  logic                            drain;
  logic                            input_end;
  logic                            flush;
  port_status_t                    status;

  klv_fault_ctrl u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .watchdog_interval    (watchdog_interval),
      .reset_min_time       (reset_min_time),
      .port_ctrl            (port_ctrl),
      .output_fault_starved (starved),
      .output_fault_activity(activity),
      .router_fault_busy    (busy),
      .input_fault_quiet    (quiet),
      .fault_ready          (ready),
      .fault_down           (down),
      .fault_drain          (drain),
      .fault_input_end      (input_end),
      .fault_input_flush    (flush),
      .port_status          (status)
  );

  // The drain needs this long after drain mode starts before the busy bit
  // counts, and the input flush comes this long after ready falls
  localparam int DRAIN_SETTLE = 32;
  localparam int FLUSH_DELAY = 16;

  // Checks start one edge after the global reset ends
  logic out_of_reset = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_of_reset <= rst_n;
  end

  task automatic fail(input string message);
    errors++;
    $display("cycle %0d: %s", cycle, message);
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // Watchdog reference: starved cycles since the last credit or sent flit.
  // A LINK_DEAD write in the cycle the count reaches the interval wins and the
  // count restarts; a write to a live port in any other cycle changes nothing.
  int  model_count;
  bit  model_dead;
  bit  model_in_reset;
  bit  model_check;
  int  model_fires;
  bit  model_fired;
  int  model_restarts;

  always @(posedge clk) begin
    model_fired <= 1'b0;
    if (!rst_n) begin
      model_count <= 0;
      model_dead  <= 1'b0;
    end else begin
      if (port_ctrl.dead_clear) model_dead <= 1'b0;
      if (model_dead || model_in_reset || watchdog_interval == 0 || activity) begin
        model_count <= 0;
      end else if (starved) begin
        if (model_count + 1 == int'(watchdog_interval)) begin
          model_count <= 0;
          if (port_ctrl.dead_clear) begin
            model_restarts <= model_restarts + 1;
          end else begin
            model_dead  <= 1'b1;
            model_fired <= 1'b1;
            model_fires <= model_fires + 1;
          end
        end else begin
          model_count <= model_count + 1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && out_of_reset && model_check) begin
      if (status.link_dead !== model_dead) begin
        fail($sformatf("link dead %b, expected %b", status.link_dead, model_dead));
      end
      if (input_end !== model_fired) begin
        fail($sformatf("input end pulse %b, expected %b", input_end, model_fired));
      end
    end
  end

  // Properties of every port reset, checked on every cycle
  int  ready_low_cycles;
  int  flushes_in_reset;

  always @(negedge clk) begin
    if (rst_n && out_of_reset) begin
      if (ready) begin
        if (ready_low_cycles > 0 && ready_low_cycles < int'(reset_min_time)) begin
          fail($sformatf("ready low for %0d cycles, minimum %0d", ready_low_cycles,
                         reset_min_time));
        end
        if (ready_low_cycles > 0 && flushes_in_reset != 1) begin
          fail($sformatf("%0d input flushes in one port reset", flushes_in_reset));
        end
        ready_low_cycles = 0;
        flushes_in_reset = 0;
      end else begin
        ready_low_cycles++;
        if (flush) begin
          flushes_in_reset++;
          if (ready_low_cycles < FLUSH_DELAY) begin
            fail($sformatf("flush after %0d low cycles", ready_low_cycles));
          end
        end
        if (!drain || !down) fail("port in reset is not draining and down");
      end
      if (flush && ready) fail("flush while ready is high");
      if (status.drain_done && !drain) fail("drain done outside drain mode");
      if (status.reset_done && ready) fail("reset done while ready is high");
      if (drain !== (status.link_dead || !ready)) begin
        fail($sformatf("drain %b with dead %b and ready %b", drain, status.link_dead, ready));
      end
    end
  end

  // Stimulus helpers
  task automatic idle_inputs();
    starved = 1'b0;
    activity = 1'b0;
    busy = 1'b0;
    quiet = 1'b1;
    port_ctrl = '0;
  endtask

  task automatic clear_dead();
    port_ctrl.dead_clear = 1'b1;
    step();
    port_ctrl.dead_clear = 1'b0;
  endtask

  task automatic expect_value(input logic seen, input logic expected, input string what);
    if (seen !== expected) fail($sformatf("%s is %b, expected %b", what, seen, expected));
  endtask

  // Ready after the global reset
  task automatic check_global_reset();
    idle_inputs();
    rst_n = 1'b0;
    ready_low_cycles = 0;
    flushes_in_reset = 0;
    step(3);
    expect_value(ready, 1'b0, "ready in reset");
    rst_n = 1'b1;
    step();
    expect_value(ready, 1'b1, "ready one cycle after reset");
    expect_value(status.link_dead, 1'b0, "dead after reset");
    expect_value(drain, 1'b0, "drain after reset");
  endtask

  // Random starvation, activity and LINK_DEAD writes against the reference
  task automatic check_watchdog_random(input int interval, input int cycles, input int starve_pct,
                                       input int activity_pct);
    watchdog_interval = WATCHDOG_W'(interval);
    model_check = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      starved  = ($urandom_range(0, 99) < starve_pct);
      activity = ($urandom_range(0, 99) < activity_pct);
      port_ctrl.dead_clear = (model_dead && ($urandom_range(0, 99) < 5))
                             || ($urandom_range(0, 99) < 2);
      step();
    end
    idle_inputs();
    step();
    if (model_dead) clear_dead();
    step();
  endtask

  // Exact interval with nothing but starvation
  task automatic check_watchdog_exact(input int interval);
    int cycles;
    watchdog_interval = WATCHDOG_W'(interval);
    starved = 1'b1;
    cycles = 0;
    while (!status.link_dead && cycles < interval + 10) begin
      step();
      cycles++;
    end
    if (cycles != interval) fail($sformatf("dead after %0d starved cycles, not %0d", cycles,
                                           interval));
    expect_value(drain, 1'b1, "drain on a dead link");
    expect_value(down, 1'b1, "down on a dead link");
    starved = 1'b0;
    step(200);
    expect_value(status.link_dead, 1'b1, "dead bit held");
    clear_dead();
    expect_value(status.link_dead, 1'b0, "dead bit after clear");
    step();
  endtask

  // A write that meets the firing wins and the count restarts from it
  task automatic check_clear_wins();
    int cycles;
    watchdog_interval = WATCHDOG_W'(4);
    starved = 1'b1;
    step(3);
    port_ctrl.dead_clear = 1'b1;
    step();
    port_ctrl.dead_clear = 1'b0;
    expect_value(status.link_dead, 1'b0, "dead after a write that met the firing");
    expect_value(input_end, 1'b0, "input end after a write that met the firing");
    cycles = 0;
    while (!status.link_dead && cycles < 20) begin
      step();
      cycles++;
    end
    if (cycles != 4) fail($sformatf("dead %0d cycles after the write that won, not 4", cycles));
    starved = 1'b0;
    step(2);
    clear_dead();
    step(2);
  endtask

  // A write to a live port, at every cycle of a starving count, changes
  // nothing unless it meets the firing. The death must come WATCHDOG to
  // WATCHDOG + 4 cycles after the count began, here exactly WATCHDOG.
  task automatic check_live_write(input int interval, input int write_at);
    int cycles;
    int expected;
    watchdog_interval = WATCHDOG_W'(interval);
    starved = 1'b1;
    cycles = 0;
    expected = (write_at == interval) ? 2 * interval : interval;
    while (!status.link_dead && cycles < 2 * interval + 10) begin
      port_ctrl.dead_clear = (cycles + 1 == write_at);
      step();
      cycles++;
    end
    port_ctrl.dead_clear = 1'b0;
    if (cycles != expected) begin
      fail($sformatf("WATCHDOG %0d, write in cycle %0d of the count: dead after %0d, not %0d",
                     interval, write_at, cycles, expected));
    end
    starved = 1'b0;
    step(2);
    clear_dead();
    step(2);
  endtask

  // Drain completion after a death
  task automatic check_drain_done(input int busy_cycles);
    int waited;
    watchdog_interval = WATCHDOG_W'(3);
    starved = 1'b1;
    busy = 1'b1;
    step(3);
    starved = 1'b0;
    expect_value(status.link_dead, 1'b1, "dead for the drain test");
    step(busy_cycles);
    expect_value(status.drain_done, 1'b0, "drain done while busy");
    busy = 1'b0;
    waited = 0;
    while (!status.drain_done && waited < DRAIN_SETTLE + 8) begin
      step();
      waited++;
    end
    if (!status.drain_done) fail("drain never completed");
    if (busy_cycles + waited < DRAIN_SETTLE) begin
      fail($sformatf("drain done %0d cycles after the death", busy_cycles + waited));
    end
    busy = 1'b1;
    step(4);
    expect_value(status.drain_done, 1'b1, "drain done is held");
    busy = 1'b0;
    clear_dead();
    step();
    expect_value(status.drain_done, 1'b0, "drain done after the clear");
    expect_value(drain, 1'b0, "drain after the clear");
  endtask

  // Port reset with a given minimum time, busy period and release point
  task automatic check_port_reset(input int min_time, input int busy_cycles,
                                  input int noisy_quiet_cycles, input bit early_release);
    int waited;
    int low;
    reset_min_time = RESET_TIME_W'(min_time);
    watchdog_interval = WATCHDOG_W'(2);
    model_in_reset = 1'b1;
    port_ctrl.reset_hold = 1'b1;
    busy = 1'b1;
    quiet = 1'b0;
    step();
    expect_value(ready, 1'b0, "ready one cycle after the reset request");

    // The watchdog is stopped during the reset
    starved = 1'b1;
    step(busy_cycles);
    starved = 1'b0;
    expect_value(status.link_dead, 1'b0, "dead during a port reset");
    expect_value(status.reset_done, 1'b0, "reset done while busy");
    busy = 1'b0;
    step(noisy_quiet_cycles);
    expect_value(status.reset_done, 1'b0, "reset done while the input is not quiet");
    quiet = 1'b1;
    if (early_release) port_ctrl.reset_hold = 1'b0;

    waited = 0;
    low = busy_cycles + noisy_quiet_cycles + 1;
    while (!status.reset_done && !ready && waited < min_time + DRAIN_SETTLE + 40) begin
      step();
      waited++;
    end
    if (!early_release) begin
      if (!status.reset_done) fail("port reset never completed");
      step(5);
      expect_value(ready, 1'b0, "ready before release");
      expect_value(status.reset_done, 1'b1, "reset done before release");
      port_ctrl.reset_hold = 1'b0;
      step();
      if (!ready) step();
    end else if (!ready) begin
      step();
    end
    expect_value(ready, 1'b1, "ready after the release");
    expect_value(status.reset_done, 1'b0, "reset done after ready rose");
    if (low + waited < min_time) fail("ready rose before the minimum time");
    model_in_reset = 1'b0;
    step(2);
    expect_value(drain, 1'b0, "drain after the port reset");
  endtask

  // A dead port that is reset stays dead
  task automatic check_reset_of_dead_port();
    watchdog_interval = WATCHDOG_W'(3);
    starved = 1'b1;
    step(3);
    starved = 1'b0;
    expect_value(status.link_dead, 1'b1, "dead before the reset");
    reset_min_time = RESET_TIME_W'(40);
    model_in_reset = 1'b1;
    port_ctrl.reset_hold = 1'b1;
    step(80);
    expect_value(status.reset_done, 1'b1, "reset of a dead port done");
    port_ctrl.reset_hold = 1'b0;
    step(2);
    model_in_reset = 1'b0;
    expect_value(ready, 1'b1, "ready after the reset of a dead port");
    expect_value(status.link_dead, 1'b1, "dead after the reset");
    expect_value(drain, 1'b1, "still draining after the reset");
    clear_dead();
    step();
    expect_value(drain, 1'b0, "drain after the clear");
  endtask

  initial begin
    model_check = 1'b0;
    model_in_reset = 1'b0;
    model_fires = 0;
    model_restarts = 0;
    watchdog_interval = '0;
    reset_min_time = RESET_TIME_W'(RESET_MIN_TIME_RESET);
    ready_low_cycles = 0;
    flushes_in_reset = 0;
    idle_inputs();

    check_global_reset();
    model_check = 1'b1;

    // Off by default
    starved = 1'b1;
    step(3000);
    expect_value(status.link_dead, 1'b0, "dead with the watchdog off");
    idle_inputs();

    check_watchdog_exact(1);
    check_watchdog_exact(17);
    check_watchdog_exact(1000);
    check_clear_wins();
    for (int write_at = 1; write_at <= 9; write_at++) check_live_write(7, write_at);
    check_live_write(66, 33);
    check_live_write(40, 20);
    check_live_write(70, 35);
    check_watchdog_random(6, 4000, 70, 10);
    check_watchdog_random(25, 6000, 95, 3);
    check_watchdog_random(2, 2000, 50, 30);
    if (model_fires < 10) fail($sformatf("only %0d deaths in the random runs", model_fires));
    if (model_restarts < 1) fail("no LINK_DEAD write met a firing in the random runs");

    check_drain_done(5);
    check_drain_done(100);

    check_port_reset(512, 40, 10, 1'b0);
    check_port_reset(20, 10, 3, 1'b0);
    check_port_reset(20, 200, 0, 1'b1);
    check_port_reset(300, 5, 5, 1'b1);
    check_port_reset(0, 0, 0, 1'b0);
    check_reset_of_dead_port();

    // Global reset in the middle of a port reset
    port_ctrl.reset_hold = 1'b1;
    model_in_reset = 1'b1;
    step(10);
    model_check = 1'b0;
    port_ctrl.reset_hold = 1'b0;
    model_in_reset = 1'b0;
    check_global_reset();
    step(3);

    if (errors == 0) begin
      $display("PASS tb_klv_fault_ctrl (%0d deaths, %0d writes that met a firing, random runs)",
               model_fires, model_restarts);
    end else begin
      $display("FAIL tb_klv_fault_ctrl: %0d errors", errors);
    end
    $finish;
  end

endmodule
