// Unit test of the escalation check against a cycle model of the age rule
module tb_klv_escalation;
  import klv_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  localparam int CYCLES = 200_000;
  localparam int SEED = 1515;

  logic               waiting;
  logic               clear;
  logic   [AGE_W-1:0] threshold;
  stamp_t             stamp;
  stamp_t             age_clock;
  stamp_t             age_cutoff;
  logic               stamped_escalated;
  logic   [AGE_W-1:0] stamped_count;
  logic               plain_escalated;
  logic   [AGE_W-1:0] plain_count;

  klv_age_clock u_age_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .threshold (threshold),
      .age_clock (age_clock),
      .age_cutoff(age_cutoff)
  );

  klv_escalation_check #(
      .STAMPED(1'b1)
  ) u_stamped (
      .clk       (clk),
      .rst_n     (rst_n),
      .waiting   (waiting),
      .clear     (clear),
      .threshold (threshold),
      .age_cutoff(age_cutoff),
      .stamp     (stamp),
      .escalated (stamped_escalated),
      .count     (stamped_count)
  );

  klv_escalation_check #(
      .STAMPED(1'b0)
  ) u_plain (
      .clk       (clk),
      .rst_n     (rst_n),
      .waiting   (waiting),
      .clear     (clear),
      .threshold (threshold),
      .age_cutoff(age_cutoff),
      .stamp     (stamp),
      .escalated (plain_escalated),
      .count     (plain_count)
  );

  // Model state, taken at the clock edge
  longint model_count = 0;
  longint model_clock = 0;
  longint head_stamp_age = 0;
  bit     prev_waiting = 1'b0;
  bit     prev_clear = 1'b1;
  int     prev_threshold = 12;
  int     prev2_threshold = 12;
  longint stamp_escalations = 0;
  longint wait_escalations = 0;
  longint late_by_one = 0;

  // The stamp of a head is the clock value when its wait began somewhere
  // upstream, so its age is the clock minus the stamp, modulo the stamp width
  function automatic longint age_of(input stamp_t value);
    return longint'(stamp_t'(age_clock - value));
  endfunction

  // Age threshold reached by the stamp, for a head less than 2^AGE_W cycles
  // past it, as the interface specification defines the stamp compare
  function automatic bit stamp_old(input int limit);
    longint past;
    past = (age_of(stamp) - longint'(limit)) & longint'(2 ** STAMP_W - 1);
    return past < longint'(2 ** AGE_W);
  endfunction

  // Drive one cycle of random inputs. A head keeps its stamp while it waits,
  // and a clear in one cycle brings a new front in the next. The threshold
  // moves only now and then.
  task automatic drive();
    if (clear) begin
      waiting = ($urandom_range(0, 99) < 80);
      case ($urandom_range(
          0, 3
      ))
        0: stamp = age_clock - stamp_t'($urandom_range(0, 8));
        1: stamp = age_clock - stamp_t'(threshold) + stamp_t'($urandom_range(0, 4));
        2: stamp = age_clock - stamp_t'(threshold) - stamp_t'($urandom_range(0, 60));
        default: stamp = stamp_t'($urandom());
      endcase
    end
    clear = ($urandom_range(0, 99) < 6) || !waiting;
    if ($urandom_range(0, 999) == 0) begin
      threshold = AGE_W'($urandom_range(0, 48));
    end
  endtask

  initial begin
    void'($urandom(SEED));
    waiting   = 1'b0;
    clear     = 1'b1;
    threshold = AGE_W'(12);
    stamp     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The cutoff reads zero until the clock has run a cycle past reset
    repeat (4) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #1;

      // Expected outputs in this cycle
      begin
        bit expect_wait;
        bit expect_stamp;
        bit expect_any;
        bit stamp_due_now;

        expect_wait = waiting && (model_count >= longint'(prev_threshold));
        stamp_due_now = waiting && stamp_old(prev2_threshold);
        // The stamp compare is one cycle ahead, so a head has to have been
        // at this front, uncleared, in the cycle before
        expect_stamp = stamp_due_now && prev_waiting && !prev_clear;
        expect_any = expect_wait || expect_stamp;

        if (plain_count !== AGE_W'(model_count) || stamped_count !== AGE_W'(model_count)) begin
          errors++;
          $display("FAIL cycle %0d: count %0d/%0d, expected %0d", cycle, plain_count,
                   stamped_count, model_count);
        end
        if (plain_escalated !== expect_wait) begin
          errors++;
          $display(
              "FAIL cycle %0d: unstamped escalation %b, expected %b (count %0d, threshold %0d)",
              cycle, plain_escalated, expect_wait, model_count, prev_threshold);
        end
        if (stamped_escalated !== expect_any) begin
          errors++;
          $display("FAIL cycle %0d: stamped escalation %b, expected %b (stamp age %0d)", cycle,
                   stamped_escalated, expect_any, age_of(stamp));
        end
        if (stamp_due_now && !expect_stamp && !expect_wait) begin
          late_by_one++;
        end
        if (expect_stamp && !expect_wait) begin
          stamp_escalations++;
        end
        if (expect_wait) begin
          wait_escalations++;
        end
      end

      // Model update at the coming edge
      @(posedge clk);
      if (clear) begin
        model_count = 0;
      end else if (waiting && model_count < longint'(2 ** AGE_W - 1)) begin
        model_count++;
      end
      prev_waiting    = waiting;
      prev_clear      = clear;
      prev2_threshold = prev_threshold;
      prev_threshold  = int'(threshold);
    end

    // Saturation: a head that waits past the counter range stays escalated
    @(negedge clk);
    threshold = '1;
    waiting   = 1'b1;
    clear     = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    stamp = age_clock;
    repeat (2 ** AGE_W + 4) @(negedge clk);
    if (plain_count !== '1 || !plain_escalated) begin
      errors++;
      $display("FAIL saturation: count %0d, escalated %b", plain_count, plain_escalated);
    end

    $display("escalation: %0d wait escalations, %0d by stamp only, %0d stamp heads one cycle late",
             wait_escalations, stamp_escalations, late_by_one);
    if (stamp_escalations == 0 || wait_escalations == 0 || late_by_one == 0) begin
      errors++;
      $display("FAIL a case was never reached");
    end
    if (errors == 0) begin
      $display("PASS tb_klv_escalation");
    end else begin
      $display("FAIL tb_klv_escalation: %0d errors", errors);
    end
    $finish;
  end

endmodule
