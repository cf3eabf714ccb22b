// Unit test of the LFSR, popcount and reset synchronizer
module tb_klv_misc;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  // LFSRs of a few widths
  localparam int NUM_LFSRS = 4;
  localparam int LFSR_WIDTH[NUM_LFSRS] = '{3, 8, 10, 16};

  logic lfsr_advance;
  logic [NUM_LFSRS-1:0] lfsr_done;

  for (genvar l = 0; l < NUM_LFSRS; l++) begin : g_lfsr
    localparam int WIDTH = LFSR_WIDTH[l];
    localparam int PERIOD = 2 ** WIDTH - 1;

    logic [WIDTH-1:0] value;
    bit seen[2**WIDTH];

    klv_lfsr #(
        .WIDTH(WIDTH),
        .SEED (WIDTH'(l + 1))
    ) u_lfsr (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(lfsr_advance),
        .value  (value)
    );

    // Every nonzero value exactly once per period, and a stall holds the value
    initial begin
      logic [WIDTH-1:0] first;
      lfsr_done[l] = 1'b0;
      wait (rst_n);
      @(negedge clk);
      first = value;
      for (int step = 0; step < PERIOD; step++) begin
        if (value == '0 || seen[value]) begin
          errors++;
          $display("lfsr %0d: value %h repeated or zero at step %0d", WIDTH, value, step);
          break;
        end
        seen[value] = 1'b1;
        @(negedge clk);
      end
      if (value !== first) begin
        errors++;
        $display("lfsr %0d: period is not %0d", WIDTH, PERIOD);
      end
      lfsr_done[l] = 1'b1;
    end
  end

  // A 32-bit LFSR against the Galois form of x^32 + x^22 + x^2 + x + 1, the
  // tap set of the usual maximal-length tables, for its first steps
  localparam int WIDE_STEPS = 5000;
  localparam logic [31:0] WIDE_SEED = 32'h1234_5678;

  logic [31:0] wide_value;
  logic        wide_done;

  klv_lfsr #(
      .WIDTH(32),
      .SEED (WIDE_SEED)
  ) u_wide_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(lfsr_advance),
      .value  (wide_value)
  );

  function automatic logic [31:0] wide_step(input logic [31:0] value);
    return (value >> 1) ^ (value[0] ? 32'h8020_0003 : 32'h0);
  endfunction

  // The register has advanced once by the first sample after reset
  initial begin
    logic [31:0] expected;
    wide_done = 1'b0;
    wait (rst_n);
    @(negedge clk);
    expected = wide_step(WIDE_SEED);
    for (int step = 1; step <= WIDE_STEPS; step++) begin
      if (wide_value !== expected) begin
        errors++;
        $display("lfsr 32: value %h at step %0d, expected %h", wide_value, step, expected);
        break;
      end
      expected = wide_step(expected);
      @(negedge clk);
    end
    wide_done = 1'b1;
  end

  // Popcounts
  localparam int NUM_COUNTS = 4;
  localparam int COUNT_N[NUM_COUNTS] = '{1, 7, 13, 64};

  logic [63:0] count_in;

  for (genvar c = 0; c < NUM_COUNTS; c++) begin : g_popcount
    localparam int N = COUNT_N[c];

    logic [$clog2(N+1)-1:0] count;

    klv_popcount #(
        .N(N)
    ) u_popcount (
        .in   (count_in[N-1:0]),
        .count(count)
    );
  end

  task automatic check_popcounts();
    #1;
    if (int'(g_popcount[0].count) != $countones(
            count_in[0:0]
        ) || int'(g_popcount[1].count) != $countones(
            count_in[6:0]
        ) || int'(g_popcount[2].count) != $countones(
            count_in[12:0]
        ) || int'(g_popcount[3].count) != $countones(
            count_in
        )) begin
      errors++;
      $display("popcount: wrong count for %h", count_in);
    end
  endtask

  // Reset synchronizer
  logic sync_rst_n_async;
  logic sync_rst_n;

  klv_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(sync_rst_n_async),
      .rst_n_sync (sync_rst_n)
  );

  task automatic check_reset_sync();
    sync_rst_n_async = 1'b1;
    repeat (4) @(posedge clk);
    #2;
    sync_rst_n_async = 1'b0;
    #1;
    if (sync_rst_n !== 1'b0) begin
      errors++;
      $display("reset_sync: assertion is not asynchronous");
    end
    @(posedge clk);
    #2;
    sync_rst_n_async = 1'b1;
    for (int edges = 1; edges <= 3; edges++) begin
      @(posedge clk);
      #1;
      if (sync_rst_n !== (edges >= 2)) begin
        errors++;
        $display("reset_sync: output %b after %0d edges", sync_rst_n, edges);
      end
    end
  endtask

  initial begin
    void'($urandom(32'd20250103));
    lfsr_advance = 1'b1;
    sync_rst_n_async = 1'b0;
    count_in = '0;

    // Low from time zero, with no edge on the raw reset and none on the clock yet
    #1;
    if (sync_rst_n !== 1'b0) begin
      errors++;
      $display("reset_sync: output high while the raw reset is low from time zero");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int value = 0; value < 128; value++) begin
      count_in = 64'(value);
      check_popcounts();
    end
    repeat (2000) begin
      count_in = {$urandom(), $urandom()};
      check_popcounts();
    end
    count_in = '1;
    check_popcounts();

    check_reset_sync();

    wait (&lfsr_done && wide_done);
    @(negedge clk);
    lfsr_advance = 1'b0;
    begin
      logic [15:0] held;
      held = g_lfsr[3].value;
      repeat (3) @(negedge clk);
      if (g_lfsr[3].value !== held) begin
        errors++;
        $display("lfsr: value moved without advance");
      end
    end

    if (errors == 0) begin
      $display("PASS tb_klv_misc");
    end else begin
      $display("FAIL tb_klv_misc: %0d errors", errors);
    end
    $finish;
  end

endmodule
