// Escalation of the head at one queue front, by its stamp or by its wait here
//
// Both compares are made one cycle ahead and kept in a flop, so an arbiter
// sees the result with only the waiting bit in front of it. The wait count
// runs while a head waits and restarts on a clear, which the user raises when
// the next front is another head. The stamp compare is taken against the
// cutoff of the next cycle and is dropped by a clear, so a new head never
// inherits the stamp of the one before it. A head that arrives with an old
// stamp is therefore escalated one cycle after it reaches the front.
module klv_escalation_check
  import klv_pkg::*;
#(
    parameter bit STAMPED = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               waiting,
    input  logic               clear,
    input  logic   [AGE_W-1:0] threshold,
    /* verilator lint_off UNUSEDSIGNAL */  // read only with STAMPED set
    input  stamp_t             age_cutoff,
    input  stamp_t             stamp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               escalated,
    output logic   [AGE_W-1:0] count
);

  logic [AGE_W-1:0] count_q;
  logic [AGE_W-1:0] count_held;
  logic             count_enable;
  logic             held_reached;
  logic             cleared_reached;
  logic             stamp_due;
  logic             reached_next;
  logic             reached_q;

  // Wait count
  assign count_enable = clear || (waiting && (count_q != '1));
  assign count_held   = (waiting && (count_q != '1)) ? count_q + AGE_W'(1) : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= clear ? '0 : count_held;
    end
  end

  // Compares for the next cycle
  //
  // Both sides of the clear are formed first, so a late clear (often a
  // grant) only drives the last mux.
  assign held_reached    = (count_held >= threshold);
  assign cleared_reached = (threshold == '0);

  if (STAMPED) begin : g_stamp
    stamp_t next_cutoff;

    assign next_cutoff = age_cutoff + stamp_t'(1);
    assign stamp_due   = waiting && stamp_reached(next_cutoff, stamp);
  end else begin : g_no_stamp
    assign stamp_due = 1'b0;
  end

  assign reached_next = clear ? cleared_reached : (held_reached || stamp_due);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q <= 1'b0;
    end else begin
      reached_q <= reached_next;
    end
  end

  assign escalated = waiting && reached_q;
  assign count     = count_q;

endmodule
