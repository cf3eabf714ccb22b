// Top-level testbench of klv_router

module klv_tb_top;
  timeunit 1ns;
  timeprecision 10ps;
  import klv_pkg::*;
  import klv_tb_model_pkg::*;
  import klv_tb_sb_pkg::*;
  import klv_tb_errmodel_pkg::*;

  logic clk;
  logic rst_n;
  logic [31:0] tb_cycle;

  // Link signals
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0] rx_head;
  logic [NUM_PORTS-1:0] rx_tail;
  logic [NUM_PORTS-1:0] rx_poison;
  logic [NUM_PORTS-1:0][VC_W-1:0] rx_vc;
  logic [NUM_PORTS-1:0][FLIT_W-1:0] rx_data;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rx_credit;
  logic [NUM_PORTS-1:0] ready;
  logic [NUM_PORTS-1:0] partner_ready;
  logic [NUM_PORTS-1:0] tx_valid;
  logic [NUM_PORTS-1:0] tx_head;
  logic [NUM_PORTS-1:0] tx_tail;
  logic [NUM_PORTS-1:0] tx_poison;
  logic [NUM_PORTS-1:0][VC_W-1:0] tx_vc;
  logic [NUM_PORTS-1:0][FLIT_W-1:0] tx_data;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tx_credit;

  // Management
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // 450 MHz clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  // Power-on reset. rst_n starts high and falls before the first clock edge, so that the
  // asynchronous reset sees an edge whatever the random initial state. The test
  // reset_from_time_zero holds it low from time zero instead, with no edge at all.
  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name) && name == "reset_from_time_zero") begin
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
      #0.5 rst_n = 1'b0;
    end
  end

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Scoreboard time, stable across the rising edge
  always @(negedge clk) cycle = tb_cycle;

  klv_router u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .rx_valid(rx_valid),
    .rx_head(rx_head),
    .rx_tail(rx_tail),
    .rx_poison(rx_poison),
    .rx_vc(rx_vc),
    .rx_data(rx_data),
    .rx_credit(rx_credit),
    .ready(ready),
    .partner_ready(partner_ready),
    .tx_valid(tx_valid),
    .tx_head(tx_head),
    .tx_tail(tx_tail),
    .tx_poison(tx_poison),
    .tx_vc(tx_vc),
    .tx_data(tx_data),
    .tx_credit(tx_credit),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_prdata(apb_prdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq)
  );

  // Link partners
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    klv_tb_link_bfm u_bfm (
      .clk(clk),
      .port_number(p),
      .rst_n(rst_n),
      .tb_cycle(tb_cycle),
      .rx_valid(rx_valid[p]),
      .rx_head(rx_head[p]),
      .rx_tail(rx_tail[p]),
      .rx_poison(rx_poison[p]),
      .rx_vc(rx_vc[p]),
      .rx_data(rx_data[p]),
      .rx_credit(rx_credit[p]),
      .ready(ready[p]),
      .partner_ready(partner_ready[p]),
      .tx_valid(tx_valid[p]),
      .tx_head(tx_head[p]),
      .tx_tail(tx_tail[p]),
      .tx_poison(tx_poison[p]),
      .tx_vc(tx_vc[p]),
      .tx_data(tx_data[p]),
      .tx_credit(tx_credit[p])
    );
  end

  klv_tb_apb_bfm u_apb (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb_psel),
    .penable(apb_penable),
    .pwrite(apb_pwrite),
    .paddr(apb_paddr),
    .pwdata(apb_pwdata),
    .pstrb(apb_pstrb),
    .pprot(apb_pprot),
    .prdata(apb_prdata),
    .pready(apb_pready),
    .pslverr(apb_pslverr)
  );

  klv_tb_watchdog u_watchdog (
    .clk(clk),
    .rx_valid(rx_valid),
    .tx_valid(tx_valid)
  );

  bit tb_test_start = 1'b0;
  bit tb_test_found = 1'b0;
  bit tb_test_finished = 1'b0;

  `include "klv_tb_api.svh"
  `include "klv_tests.svh"

  // Run one test
  initial begin
    string name;
    string seed;
    int limit;
    int adaptive;
    tb_cycle = '0;
    if (!$value$plusargs("TEST=%s", name)) name = "all_pairs";
    if (!$value$plusargs("SEED=%s", seed)) seed = "default";
    if ($value$plusargs("MAX_ERRORS=%d", limit)) max_errors = limit;
    if ($test$plusargs("ORDER_PER_CLASS")) order_per_class = 1'b1;
    if ($test$plusargs("ORDER_PER_VC")) order_per_class = 1'b0;
    test_name = name;
    seed_name = seed;
    rand_seed(seed_hash(seed));
    $display("TEST %s SEED %s (0x%08h) START", name, seed, seed_hash(seed));
    sb_init();
    model_reset();
    model_forget_group_table();
    tb_reset(8);
    // +ADAPTIVE or +ADAPTIVE=1 turns adaptive routing on before the test starts
    adaptive = 1;
    if ($test$plusargs("ADAPTIVE")) void'($value$plusargs("ADAPTIVE=%d", adaptive));
    else adaptive = 0;
    if (adaptive != 0) begin
      $display("adaptive routing on");
      cfg_adaptive_start();
    end

    tb_test_start = 1'b1;
    @(posedge clk);
    if (!tb_test_found) tb_fail($sformatf("unknown test %s", name));
    wait (tb_test_finished);

    if (!tb_skip_end_checks) tb_end_checks();
    if (error_count == 0) begin
      $display("STATS %0d cycles, %0d packets", tb_cycle, next_id - 1);
      $display("TEST %s SEED %s PASS", name, seed);
      $finish;
    end else begin
      $display("TEST %s SEED %s FAIL %0d errors", name, seed, error_count);
      coverage_write();
      $fatal(1, "test failed");
    end
  end

endmodule
