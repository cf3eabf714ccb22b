// Unit test of the round-robin, priority and weighted arbiters and the wait counter
module tb_klv_arbiters;

  localparam int CYCLES = 20000;
  localparam int RR_N = 5;
  localparam int PRIO_N = 6;
  localparam int NUM_PRIOS = 3;
  localparam int WRR_N = 4;
  localparam int WEIGHT_W = 3;
  localparam int WAIT_W = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  // Devices under test
  logic [RR_N-1:0] rr_req;
  logic rr_advance;
  logic [RR_N-1:0] rr_grant;
  logic rr_grant_valid;
  logic [$clog2(RR_N)-1:0] rr_grant_index;

  klv_rr_arbiter #(
      .N(RR_N)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rr_req),
      .advance    (rr_advance),
      .grant      (rr_grant),
      .grant_valid(rr_grant_valid),
      .grant_index(rr_grant_index)
  );

  logic [PRIO_N-1:0] prio_req;
  logic [PRIO_N-1:0][1:0] prio_level;
  logic prio_advance;
  logic [PRIO_N-1:0] prio_grant;
  logic prio_grant_valid;
  logic [$clog2(PRIO_N)-1:0] prio_grant_index;

  klv_prio_arbiter #(
      .N        (PRIO_N),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_prio (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (prio_req),
      .prio       (prio_level),
      .advance    (prio_advance),
      .grant      (prio_grant),
      .grant_valid(prio_grant_valid),
      .grant_index(prio_grant_index)
  );

  logic [WRR_N-1:0] wrr_req;
  logic [WRR_N-1:0][WEIGHT_W-1:0] wrr_weight;
  logic wrr_advance;
  logic [WRR_N-1:0] wrr_grant;
  logic wrr_grant_valid;
  logic [$clog2(WRR_N)-1:0] wrr_grant_index;

  klv_wrr_arbiter #(
      .N       (WRR_N),
      .WEIGHT_W(WEIGHT_W)
  ) u_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wrr_req),
      .weight     (wrr_weight),
      .advance    (wrr_advance),
      .grant      (wrr_grant),
      .grant_valid(wrr_grant_valid),
      .grant_index(wrr_grant_index)
  );

  logic single_req;
  logic single_grant;
  logic single_grant_valid;
  logic single_grant_index;

  klv_rr_arbiter #(
      .N(1)
  ) u_single (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (single_req),
      .advance    (1'b1),
      .grant      (single_grant),
      .grant_valid(single_grant_valid),
      .grant_index(single_grant_index)
  );

  logic wait_waiting;
  logic wait_clear;
  logic [WAIT_W-1:0] wait_threshold;
  logic wait_escalated;

  klv_wait_counter #(
      .W(WAIT_W)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .waiting  (wait_waiting),
      .clear    (wait_clear),
      .threshold(wait_threshold),
      .escalated(wait_escalated)
  );

  // Reference models
  int rr_pointer = RR_N - 1;
  int prio_pointer = PRIO_N - 1;
  int wrr_pointer = WRR_N - 1;
  int wrr_tokens[WRR_N];
  int wait_count = 0;

  function automatic int round_robin(input logic [31:0] eligible, input int count,
                                     input int pointer);
    for (int step = 1; step <= count; step++) begin
      int index;
      index = (pointer + step) % count;
      if (eligible[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int prio_winner();
    int top;
    logic [31:0] eligible;
    top = -1;
    for (int i = 0; i < PRIO_N; i++) begin
      if (prio_req[i] && int'(prio_level[i]) > top) begin
        top = int'(prio_level[i]);
      end
    end
    eligible = '0;
    for (int i = 0; i < PRIO_N; i++) begin
      eligible[i] = prio_req[i] && (int'(prio_level[i]) == top);
    end
    return round_robin(eligible, PRIO_N, prio_pointer);
  endfunction

  function automatic logic wrr_reload();
    for (int i = 0; i < WRR_N; i++) begin
      if (wrr_req[i] && wrr_tokens[i] > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int wrr_winner();
    logic [31:0] eligible;
    logic reload;
    reload   = wrr_reload();
    eligible = '0;
    for (int i = 0; i < WRR_N; i++) begin
      eligible[i] = wrr_req[i] && (reload || wrr_tokens[i] > 0);
    end
    return round_robin(eligible, WRR_N, wrr_pointer);
  endfunction

  task automatic check_grant(input string name, input int expected, input logic [31:0] grant,
                             input logic grant_valid, input int grant_index);
    logic [31:0] expected_grant;
    expected_grant = (expected >= 0) ? (32'd1 << expected) : '0;
    if (grant !== expected_grant || grant_valid !== (expected >= 0) ||
        (expected >= 0 && grant_index != expected)) begin
      errors++;
      if (errors < 10) begin
        $display("%0t %s: grant %b valid %b index %0d, expected index %0d", $time, name, grant,
                 grant_valid, grant_index, expected);
      end
    end
  endtask

  // Stimulus, with checks just before each rising edge
  initial begin
    void'($urandom(32'd20250101));
    foreach (wrr_tokens[i]) wrr_tokens[i] = 0;
    rr_req = '0;
    rr_advance = 1'b0;
    prio_req = '0;
    prio_level = '0;
    prio_advance = 1'b0;
    wrr_req = '0;
    wrr_weight = '0;
    wrr_advance = 1'b0;
    single_req = 1'b0;
    wait_waiting = 1'b0;
    wait_clear = 1'b0;
    wait_threshold = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int   rr_expected;
      int   prio_expected;
      int   wrr_expected;
      logic reload;

      @(negedge clk);
      rr_req = RR_N'($urandom());
      rr_advance = ($urandom_range(3) != 0);
      prio_req = PRIO_N'($urandom());
      for (int i = 0; i < PRIO_N; i++) prio_level[i] = 2'($urandom_range(NUM_PRIOS - 1));
      prio_advance = ($urandom_range(3) != 0);
      wrr_req = WRR_N'($urandom());
      if (cycle % 500 == 0) begin
        wrr_weight = (WRR_N * WEIGHT_W)'($urandom());
      end
      wrr_advance  = ($urandom_range(3) != 0);
      single_req   = 1'($urandom());
      wait_waiting = ($urandom_range(7) != 0);
      wait_clear   = ($urandom_range(15) == 0);
      if (cycle % 97 == 0) begin
        wait_threshold = WAIT_W'($urandom());
      end

      #1;
      rr_expected = round_robin(32'(rr_req), RR_N, rr_pointer);
      prio_expected = prio_winner();
      wrr_expected = wrr_winner();
      reload = wrr_reload();
      check_grant("rr", rr_expected, 32'(rr_grant), rr_grant_valid, int'(rr_grant_index));
      check_grant("prio", prio_expected, 32'(prio_grant), prio_grant_valid, int'(prio_grant_index));
      check_grant("wrr", wrr_expected, 32'(wrr_grant), wrr_grant_valid, int'(wrr_grant_index));
      check_grant("single", single_req ? 0 : -1, 32'(single_grant), single_grant_valid,
                  int'(single_grant_index));
      if (wait_escalated !== (wait_waiting && wait_count >= int'(wait_threshold))) begin
        errors++;
        $display("%0t wait: escalated %b with count %0d threshold %0d", $time, wait_escalated,
                 wait_count, wait_threshold);
      end

      // Model state at the edge
      @(posedge clk);
      if (rr_advance && rr_expected >= 0) rr_pointer = rr_expected;
      if (prio_advance && prio_expected >= 0) prio_pointer = prio_expected;
      if (wrr_advance && wrr_expected >= 0) begin
        if (reload) begin
          for (int i = 0; i < WRR_N; i++) begin
            wrr_tokens[i] = (wrr_weight[i] == '0) ? 1 : int'(wrr_weight[i]);
          end
        end
        wrr_tokens[wrr_expected]--;
        wrr_pointer = wrr_expected;
      end
      if (wait_clear) begin
        wait_count = 0;
      end else if (wait_waiting && wait_count < 2 ** WAIT_W - 1) begin
        wait_count++;
      end
    end

    if (errors == 0) begin
      $display("PASS tb_klv_arbiters");
    end else begin
      $display("FAIL tb_klv_arbiters: %0d errors", errors);
    end
    $finish;
  end

endmodule
