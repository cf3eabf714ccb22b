// Fault and drain controller of one port
//
// We count the output's starved cycles and declare the link dead at the
// programmed interval, which puts the output in drain mode and takes the port
// out of routing until software clears the dead bit. A port reset drops ready,
// flushes the input once its truncations have gone out, and waits for the
// minimum ready-low time, the drain and a quiet input before it reports done.
// Drain completion comes from the router-wide busy reduction, which we trust
// only after the down bit and the busy vectors have had time to settle.
module klv_fault_ctrl
  import klv_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [  WATCHDOG_W-1:0] watchdog_interval,
    input  logic         [RESET_TIME_W-1:0] reset_min_time,
    input  port_ctrl_t                      port_ctrl,
    input  logic                            output_fault_starved,
    input  logic                            output_fault_activity,
    input  logic                            router_fault_busy,
    input  logic                            input_fault_quiet,
    output logic                            fault_ready,
    output logic                            fault_down,
    output logic                            fault_drain,
    output logic                            fault_input_end,
    output logic                            fault_input_flush,
    output port_status_t                    port_status
);

  localparam int FLUSH_DELAY = 16;
  localparam int DRAIN_SETTLE = 32;
  localparam int SETTLE_W = $clog2(DRAIN_SETTLE + 1);

  typedef enum logic [1:0] {
    RESET_IDLE,
    RESET_QUIESCE,
    RESET_WAIT,
    RESET_DONE
  } reset_state_e;

  reset_state_e                    reset_state_q;
  logic         [RESET_TIME_W-1:0] reset_timer_q;
  logic                            ready_q;
  logic                            dead_q;
  logic         [  WATCHDOG_W-1:0] watchdog_q;
  logic         [    SETTLE_W-1:0] settle_q;
  logic                            drain_done_q;
  logic                            input_end_q;
  logic                            flush_q;

  logic                            in_reset;
  logic                            drain;
  logic                            watchdog_run;
  logic         [  WATCHDOG_W-1:0] watchdog_next;
  logic                            watchdog_fire;
  logic                            watchdog_reach;
  logic                            settled;
  logic                            drained;
  logic                            min_time_met;
  logic                            flush_now;

  assign in_reset = (reset_state_q != RESET_IDLE);
  assign drain = dead_q || in_reset;

  // Watchdog
  assign watchdog_run = !dead_q && !in_reset && (watchdog_interval != '0);
  assign watchdog_next = watchdog_q + WATCHDOG_W'(1);
  assign watchdog_reach = watchdog_run && output_fault_starved && !output_fault_activity
                          && (watchdog_next == watchdog_interval);

  // A LINK_DEAD write that meets the firing wins and the count restarts. A
  // write to a live port in any other cycle leaves the count alone.
  assign watchdog_fire = watchdog_reach && !port_ctrl.dead_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else if (!watchdog_run || output_fault_activity || watchdog_reach) begin
      watchdog_q <= '0;
    end else if (output_fault_starved) begin
      watchdog_q <= watchdog_next;
    end
  end

  // Dead bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_q <= 1'b0;
    end else if (port_ctrl.dead_clear) begin
      dead_q <= 1'b0;
    end else if (watchdog_fire) begin
      dead_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_end_q <= 1'b0;
    end else begin
      input_end_q <= watchdog_fire;
    end
  end

  // Port reset sequence
  assign min_time_met = (reset_timer_q >= reset_min_time);
  assign flush_now = (reset_state_q == RESET_QUIESCE)
                     && (reset_timer_q == RESET_TIME_W'(FLUSH_DELAY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state_q <= RESET_IDLE;
    end else begin
      unique case (reset_state_q)
        RESET_IDLE:    if (port_ctrl.reset_hold) reset_state_q <= RESET_QUIESCE;
        RESET_QUIESCE: if (flush_now) reset_state_q <= RESET_WAIT;
        RESET_WAIT: begin
          if (min_time_met && drained && input_fault_quiet) begin
            reset_state_q <= RESET_DONE;
          end
        end
        RESET_DONE:    if (!port_ctrl.reset_hold) reset_state_q <= RESET_IDLE;
        default:       reset_state_q <= RESET_IDLE;
      endcase
    end
  end

  // Cycles since ready fell, held at the top
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_timer_q <= '0;
    end else if (!in_reset) begin
      reset_timer_q <= '0;
    end else if (reset_timer_q != '1) begin
      reset_timer_q <= reset_timer_q + RESET_TIME_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_now;
    end
  end

  // Ready falls with the reset request and rises once the port is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!in_reset) begin
      ready_q <= !port_ctrl.reset_hold;
    end else begin
      ready_q <= (reset_state_q == RESET_DONE) && !port_ctrl.reset_hold;
    end
  end

  // Drain completion. The busy bit lags the down bit and the route pipeline,
  // so it is only believed after the settle time.
  assign settled = (settle_q == SETTLE_W'(DRAIN_SETTLE));
  assign drained = settled && !router_fault_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!drain) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + SETTLE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_done_q <= 1'b0;
    end else if (!drain) begin
      drain_done_q <= 1'b0;
    end else if (drained) begin
      drain_done_q <= 1'b1;
    end
  end

  // Outputs
  assign fault_ready = ready_q;
  assign fault_down = drain;
  assign fault_drain = drain;
  assign fault_input_end = input_end_q;
  assign fault_input_flush = flush_q;

  assign port_status = '{
          link_dead: dead_q,
          drain_done: drain_done_q && drain,
          reset_done: (reset_state_q == RESET_DONE)
      };

endmodule
