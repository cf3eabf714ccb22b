// Register block and counter bank testbench: APB requester, event sources and a count model
module tb_klv_regs;
  import klv_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int N = NUM_BANK_COUNTERS;
  localparam int ACCESS_CYCLES = 8;
  localparam int SAMPLE_OFFSET = 3;
  localparam int NARROW_COUNTERS = 5;
  localparam int NARROW_WIDTH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // APB
  logic                                               apb_psel = 1'b0;
  logic                                               apb_penable = 1'b0;
  logic                                               apb_pwrite = 1'b0;
  logic             [APB_ADDR_W-1:0]                  apb_paddr = '0;
  logic             [APB_DATA_W-1:0]                  apb_pwdata = '0;
  logic             [           3:0]                  apb_pstrb = '0;
  logic             [APB_DATA_W-1:0]                  apb_prdata;
  logic                                               apb_pready;
  logic                                               apb_pslverr;
  logic                                               irq;

  // Block outputs and tile stand-ins
  cfg_global_t                                        cfg_global;
  cfg_port_t        [         P-1:0]                  cfg_port;
  table_write_t                                       table_write;
  port_ctrl_t       [         P-1:0]                  port_ctrl;
  port_status_t     [         P-1:0]                  port_status = '0;
  counter_request_t                                   counter_request;
  logic             [         P-1:0][           31:0] counter_value;
  logic                                               cfg_update;
  logic             [ TILE_ROWS-1:0][           31:0] counter_row_value;
  cfg_global_t      [ TILE_ROWS-1:0]                  row_cfg_global;
  logic             [ TILE_ROWS-1:0]                  row_cfg_update;
  table_write_t     [ TILE_ROWS-1:0]                  row_table_write;
  cfg_global_t      [         P-1:0]                  tile_cfg_global;
  table_write_t     [         P-1:0]                  tile_table_write;
  counter_request_t [ TILE_ROWS-1:0]                  row_counter_request;
  logic             [         P-1:0][NUM_REASONS-1:0] reason_event = '0;
  logic             [         P-1:0][          N-1:0] count_event = '0;
  logic             [         P-1:0]                  bulk_valid = '0;
  logic [P-1:0][NUM_BANK_BULK-1:0][BANK_BULK_W-1:0] bulk_amount = '0;

  klv_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (3'b000),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .cfg_global       (cfg_global),
      .cfg_update       (cfg_update),
      .cfg_port         (cfg_port),
      .table_write      (table_write),
      .port_ctrl        (port_ctrl),
      .port_status      (port_status),
      .counter_request  (counter_request),
      .counter_row_value(counter_row_value),
      .reason_event     (reason_event)
  );

  // The distribution registers of the router, between the block and the banks
  klv_regs_fanout u_regs_fanout (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_global         (cfg_global),
      .cfg_update         (cfg_update),
      .table_write        (table_write),
      .counter_request    (counter_request),
      .counter_row_value  (counter_row_value),
      .row_cfg_global     (row_cfg_global),
      .row_cfg_update     (row_cfg_update),
      .row_table_write    (row_table_write),
      .row_counter_request(row_counter_request),
      .counter_value      (counter_value)
  );

  // The receiving register of each tile
  for (genvar p = 0; p < P; p++) begin : g_tile_config
    klv_tile_config u_config (
        .clk            (clk),
        .rst_n          (rst_n),
        .row_cfg_global (row_cfg_global[p/TILE_COLS]),
        .row_cfg_update (row_cfg_update[p/TILE_COLS]),
        .row_table_write(row_table_write[p/TILE_COLS]),
        .cfg_global     (tile_cfg_global[p]),
        .table_write    (tile_table_write[p])
    );
  end

  for (genvar p = 0; p < P; p++) begin : g_bank
    klv_counter_bank u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_id        (port_t'(p)),
        .counter_request (row_counter_request[p/TILE_COLS]),
        .count_event     (count_event[p]),
        .count_bulk_valid(bulk_valid[p]),
        .count_bulk      (bulk_amount[p]),
        .counter_value   (counter_value[p])
    );
  end

  // A narrow bank on its own, to see a counter wrap
  counter_request_t                       narrow_request = '0;
  logic             [NARROW_COUNTERS-1:0] narrow_event = '0;
  logic             [   NARROW_WIDTH-1:0] narrow_value;

  klv_counter_bank #(
      .NUM_COUNTERS(NARROW_COUNTERS),
      .WIDTH       (NARROW_WIDTH)
  ) u_narrow_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_id        ('0),
      .counter_request(narrow_request),
      .count_event     (narrow_event),
      .count_bulk_valid(1'b0),
      .count_bulk      ('0),
      .counter_value   (narrow_value)
  );

  // Results
  int errors = 0;
  int checks = 0;

  function automatic void error(input string message);
    errors++;
    if (errors <= 20) $display("ERROR at edge %0d: %s", edge_count, message);
  endfunction

  function automatic void expect_equal(input string what, input longint seen,
                                       input longint expected);
    checks++;
    if (seen != expected) error($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // Count model. An access with its first access-phase cycle ending at edge A
  // samples at edge A + 3: a read returns every event up to edge A + 2, and a
  // clear keeps the events from edge A + 3 on.
  typedef struct {
    longint edge_index;
    int port;
    int index;
    bit clear;
    int id;
  } scheduled_t;

  longint edge_count = 0;
  longint model_count[P][N];
  longint expected_read[int];
  scheduled_t schedule[$];

  always @(posedge clk) begin
    edge_count++;
    for (int i = 0; i < schedule.size(); i++) begin
      if (schedule[i].edge_index == edge_count) begin
        expected_read[schedule[i].id] = model_count[schedule[i].port][schedule[i].index];
        if (schedule[i].clear) model_count[schedule[i].port][schedule[i].index] = 0;
      end
    end
    while (schedule.size() > 0 && schedule[0].edge_index <= edge_count) void'(schedule.pop_front());
    for (int p = 0; p < P; p++) begin
      for (int c = 0; c < N; c++) begin
        if (!rst_n) model_count[p][c] = 0;
        else if (count_event[p][c]) model_count[p][c]++;
      end
      if (rst_n && bulk_valid[p]) begin
        for (int lane = 0; lane < NUM_BANK_BULK; lane++) begin
          model_count[p][bank_bulk_counter(lane)] += longint'(bulk_amount[p][lane]);
        end
      end
    end
  end

  // Port control pulses seen
  int dead_clear_pulses[P];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && port_ctrl[p].dead_clear) dead_clear_pulses[p]++;
    end
  end

  // APB requester
  int next_id = 0;
  int last_wait_cycles;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] read_data, output logic slverr,
                     output longint access_edge);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    access_edge = edge_count + 1;
    last_wait_cycles = 0;
    forever begin
      @(negedge clk);
      last_wait_cycles++;
      if (apb_pready && rst_n) break;
    end
    read_data = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic slverr;
    longint access_edge;
    apb(1'b1, addr, data, strb, unused, slverr, access_edge);
    expect_equal($sformatf("pslverr of write 0x%04h", addr), slverr, expect_error);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic   slverr;
    longint access_edge;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr, access_edge);
    expect_equal($sformatf("pslverr of read 0x%04h", addr), slverr, expect_error);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    expect_equal($sformatf("read 0x%04h", addr), data, expected);
  endtask

  // Counter addresses from the register map, and the bank index they reach
  function automatic logic [15:0] in_counter(input int port, input int select);
    return 16'(32'h8000 + 32'h80 * port + 4 * select);
  endfunction

  function automatic logic [15:0] out_counter(input int port, input int select);
    return 16'(32'hA000 + 32'h80 * port + 4 * select);
  endfunction

  function automatic logic [15:0] vc_counter(input int port, input int kind, input int vc);
    return 16'(32'hC000 + 32'h100 * port + 32'h20 * kind + 4 * vc);
  endfunction

  function automatic int bank_index(input logic [15:0] addr);
    if (addr >= 16'hC000) return BANK_VC_BASE + int'(addr[7:5]) * NUM_VCS + int'(addr[4:2]);
    if (addr >= 16'hA000) return BANK_OUT_BASE + int'(addr[6:2]);
    return int'(addr[6:2]);
  endfunction

  function automatic int counter_port(input logic [15:0] addr);
    return (addr >= 16'hC000) ? int'(addr[13:8]) : int'(addr[12:7]);
  endfunction

  bit read_clears = 1'b0;

  // A counter access checked against the model
  task automatic counter_access(input logic [15:0] addr, input bit write);
    logic [31:0] data;
    logic slverr;
    longint access_edge;
    scheduled_t entry;
    int id;
    id = next_id++;
    fork
      apb(write, addr, 32'hFFFF_FFFF, 4'hF, data, slverr, access_edge);
      begin
        wait (apb_penable);
        entry.edge_index = edge_count + 1 + SAMPLE_OFFSET;
        entry.port = counter_port(addr);
        entry.index = bank_index(addr);
        entry.clear = write || read_clears;
        entry.id = id;
        schedule.push_back(entry);
      end
    join
    expect_equal($sformatf("pslverr of counter 0x%04h", addr), slverr, 1'b0);
    if (!write) begin
      expect_equal($sformatf("counter 0x%04h", addr), data, expected_read[id] & 32'hFFFF_FFFF);
    end
    expected_read.delete(id);
  endtask

  // Event sources, changed at the falling edge
  int density = 0;
  bit events_on = 1'b0;

  function automatic logic [31:0] random_word(input int percent);
    logic [31:0] word;
    if (percent >= 100) return '1;
    if (percent <= 0) return '0;
    word = $urandom();
    if (percent < 40) word &= $urandom();
    if (percent < 15) word &= $urandom();
    if (percent > 60) word |= $urandom();
    if (percent > 85) word |= $urandom();
    return word;
  endfunction

  // Bulk adds of a flush come at least 35 cycles apart on one port
  localparam int BULK_SPACING = 35;
  int bulk_wait[P];

  always @(negedge clk) begin
    if (events_on) begin
      for (int p = 0; p < P; p++) begin
        for (int c = 0; c < N; c += 32) begin
          logic [31:0] word;
          word = random_word(density);
          for (int b = 0; b < 32 && c + b < N; b++) count_event[p][c+b] = word[b];
        end
        bulk_valid[p] = 1'b0;
        if (bulk_wait[p] > 0) begin
          bulk_wait[p]--;
        end else if ($urandom_range(0, 99) < density / 4) begin
          bulk_valid[p] = 1'b1;
          bulk_wait[p]  = BULK_SPACING - 1;
          for (int lane = 0; lane < NUM_BANK_BULK; lane++) begin
            bulk_amount[p][lane] = BANK_BULK_W'($urandom_range(0, IBUF_DEPTH));
          end
        end
      end
    end
  end

  // Register values at reset, from the register map
  task automatic check_reset_values();
    reg_expect(REG_ID, 32'h4B4C_5652);
    reg_expect(REG_CTRL, 32'h0);
    reg_expect(REG_CONG_CTRL, 32'h0000_0002);
    reg_expect(REG_INT_STATUS, 32'h0);
    reg_expect(REG_INT_ENABLE, 32'h0);
    reg_expect(REG_UGAL_BIAS, 32'h0);
    reg_expect(REG_CLASS_WEIGHT, 32'h0102_0408);
    reg_expect(REG_AGE_THRESHOLD, AGE_THRESHOLD_RESET);
    reg_expect(REG_WATCHDOG, 32'h0);
    reg_expect(REG_RESET_MIN_TIME, 32'd512);
    reg_expect(REG_PORT_RESET_LO, 32'h0);
    reg_expect(REG_PORT_RESET_HI, 32'h0);
    reg_expect(REG_LINK_DEAD_LO, 32'h0);
    reg_expect(REG_DRAIN_DONE_HI, 32'h0);
    reg_expect(REG_RESET_DONE_LO, 32'h0);
    expect_equal("cfg class weights", cfg_global.class_weight, 32'h0102_0408);
    expect_equal("cfg age threshold", cfg_global.age_threshold, AGE_THRESHOLD_RESET);
    expect_equal("cfg reset min time", cfg_global.reset_min_time, 512);
    expect_equal("cfg filter shift", cfg_global.cong_filter_shift, 2);
  endtask

  // New registers: write, read back, refusals and the configuration outputs
  task automatic check_registers();
    reg_write(REG_CONG_CTRL, 32'hFFFF_F5A3);
    reg_expect(REG_CONG_CTRL, 32'h0000_0503);
    expect_equal("cfg scale", cfg_global.cong_scale, 5);
    expect_equal("cfg filter shift", cfg_global.cong_filter_shift, 3);
    reg_write(REG_UGAL_BIAS, 32'h1234_5678);
    reg_expect(REG_UGAL_BIAS, 32'h78);
    expect_equal("cfg bias", cfg_global.ugal_bias, 8'h78);

    reg_expect(REG_GROUP_COUNT, GROUP_TABLE_DEPTH);
    reg_write(REG_GROUP_COUNT, 32'd1, 1'b1);
    reg_write(REG_GROUP_COUNT, GROUP_TABLE_DEPTH + 1, 1'b1);
    reg_write(REG_GROUP_COUNT, 32'h0001_0000 | GROUP_TABLE_DEPTH, 1'b0);
    reg_expect(REG_GROUP_COUNT, GROUP_TABLE_DEPTH);
    reg_write(REG_GROUP_COUNT, 32'd2);
    reg_expect(REG_GROUP_COUNT, 32'd2);
    expect_equal("cfg group count", cfg_global.group_count, 2);

    reg_write(REG_CLASS_WEIGHT, 32'h0403_0201);
    reg_expect(REG_CLASS_WEIGHT, 32'h0403_0201);
    expect_equal("cfg class 0 weight", cfg_global.class_weight[0], 1);
    expect_equal("cfg class 3 weight", cfg_global.class_weight[3], 4);
    reg_write(REG_CLASS_WEIGHT, 32'h0003_0201);
    reg_expect(REG_CLASS_WEIGHT, 32'h0003_0201);
    expect_equal("cfg class 3 weight of 0", cfg_global.class_weight[3], 0);

    reg_write(REG_AGE_THRESHOLD, AGE_THRESHOLD_MIN - 1, 1'b1);
    reg_expect(REG_AGE_THRESHOLD, AGE_THRESHOLD_RESET);
    reg_write(REG_AGE_THRESHOLD, AGE_THRESHOLD_MIN);
    reg_expect(REG_AGE_THRESHOLD, AGE_THRESHOLD_MIN);
    reg_write(REG_AGE_THRESHOLD, 32'h0001_FFFF);
    reg_expect(REG_AGE_THRESHOLD, 32'hFFFF);
    expect_equal("cfg age threshold", cfg_global.age_threshold, 16'hFFFF);
    reg_write(REG_AGE_THRESHOLD, 32'h0001_0000 | AGE_THRESHOLD_MIN - 1, 1'b1);
    reg_expect(REG_AGE_THRESHOLD, 32'hFFFF);

    reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
    reg_expect(REG_WATCHDOG, 32'h000F_FFFF);
    expect_equal("cfg watchdog", cfg_global.watchdog_interval, 20'hFFFFF);
    reg_write(REG_RESET_MIN_TIME, 32'h0003_0040);
    reg_expect(REG_RESET_MIN_TIME, 32'h40);
    expect_equal("cfg reset min time", cfg_global.reset_min_time, 16'h40);

    // Read-only status and strobes
    reg_write(REG_DRAIN_DONE_LO, 32'h1, 1'b1);
    reg_write(REG_RESET_DONE_HI, 32'h1, 1'b1);
    reg_write(REG_UGAL_BIAS, 32'h0, 1'b1, 4'h1);
    reg_expect(REG_UGAL_BIAS, 32'h78);

    // Port reset holds
    reg_write(REG_PORT_RESET_LO, 32'h8000_0005);
    reg_write(REG_PORT_RESET_HI, 32'h0000_0002);
    reg_expect(REG_PORT_RESET_LO, 32'h8000_0005);
    reg_expect(REG_PORT_RESET_HI, 32'h0000_0002);
    for (int p = 0; p < P; p++) begin
      expect_equal($sformatf("reset hold of port %0d", p), port_ctrl[p].reset_hold,
                   p == 0 || p == 2 || p == 31 || p == 33);
    end
    reg_write(REG_PORT_RESET_LO, 32'h0);
    reg_write(REG_PORT_RESET_HI, 32'h0);

    // Re-enable pulses, one cycle per written bit
    for (int p = 0; p < P; p++) dead_clear_pulses[p] = 0;
    reg_write(REG_LINK_DEAD_LO, 32'h0000_0110);
    reg_write(REG_LINK_DEAD_HI, 32'h8000_0000);
    reg_write(REG_LINK_DEAD_LO, 32'h0);
    repeat (4) @(negedge clk);
    for (int p = 0; p < P; p++) begin
      expect_equal($sformatf("dead clear pulses of port %0d", p), dead_clear_pulses[p],
                   (p == 4 || p == 8 || p == 63) ? 1 : 0);
    end

    // Status registers follow the ports
    @(negedge clk);
    port_status[5].link_dead   = 1'b1;
    port_status[40].drain_done = 1'b1;
    port_status[63].reset_done = 1'b1;
    repeat (3) @(negedge clk);
    reg_expect(REG_LINK_DEAD_LO, 32'h20);
    reg_expect(REG_DRAIN_DONE_HI, 32'h100);
    reg_expect(REG_RESET_DONE_HI, 32'h8000_0000);
    reg_expect(REG_INT_STATUS, 32'h0007_0000);
  endtask

  // Interrupt causes, write-one-to-clear and the race with a new cause
  task automatic check_interrupts();
    logic [31:0] data;
    logic slverr;
    longint access_edge;

    expect_equal("irq with nothing enabled", irq, 0);
    reg_write(REG_INT_ENABLE, 32'hFFFF_FFFF);
    reg_expect(REG_INT_ENABLE, 32'h0007_FFFF);
    @(negedge clk);
    expect_equal("irq enabled", irq, 1);

    // A clear while the status bit stays high leaves the cause clear
    reg_write(REG_INT_STATUS, 32'h0001_0000);
    reg_expect(REG_INT_STATUS, 32'h0006_0000);
    reg_write(REG_INT_STATUS, 32'h0006_0000);
    reg_expect(REG_INT_STATUS, 32'h0);
    @(negedge clk);
    expect_equal("irq after clear", irq, 0);

    // Reasons of any port
    @(negedge clk);
    reason_event[17][REASON_BAD_VC] = 1'b1;
    reason_event[2][REASON_UNROUTABLE] = 1'b1;
    @(negedge clk);
    reason_event = '0;
    repeat (2) @(negedge clk);
    reg_expect(REG_INT_STATUS, (32'h1 << REASON_BAD_VC) | (32'h1 << REASON_UNROUTABLE));
    reg_write(REG_INT_STATUS, 32'h0007_FFFF);

    // A fall and a new rise of a status bit raise the cause again, and a rise
    // that lands in the cycle of the clear wins. The clear commits at the end
    // of access cycle 7, the status is registered, edge-detected and
    // registered again before it sets the bit.
    port_status[5].link_dead = 1'b0;
    repeat (3) @(negedge clk);
    reg_expect(REG_INT_STATUS, 32'h0);
    fork
      apb(1'b1, REG_INT_STATUS, 32'h0001_0000, 4'hF, data, slverr, access_edge);
      begin
        longint first;
        wait (apb_penable);
        first = edge_count + 1;
        wait (edge_count == first + 3);
        @(negedge clk);
        port_status[5].link_dead = 1'b1;
      end
    join
    reg_expect(REG_INT_STATUS, 32'h0001_0000);

    // The same with a reason, which is registered once
    reg_write(REG_INT_STATUS, 32'h0001_0000);
    fork
      apb(1'b1, REG_INT_STATUS, 32'h0000_0001, 4'hF, data, slverr, access_edge);
      begin
        longint first;
        wait (apb_penable);
        first = edge_count + 1;
        wait (edge_count == first + 4);
        @(negedge clk);
        reason_event[0][0] = 1'b1;
        @(negedge clk);
        reason_event[0][0] = 1'b0;
      end
    join
    reg_expect(REG_INT_STATUS, 32'h0000_0001);

    // One cycle earlier the clear comes last
    reg_write(REG_INT_STATUS, 32'h0000_0001);
    fork
      apb(1'b1, REG_INT_STATUS, 32'h0000_0001, 4'hF, data, slverr, access_edge);
      begin
        longint first;
        wait (apb_penable);
        first = edge_count + 1;
        wait (edge_count == first + 3);
        @(negedge clk);
        reason_event[0][0] = 1'b1;
        @(negedge clk);
        reason_event[0][0] = 1'b0;
      end
    join
    reg_expect(REG_INT_STATUS, 32'h0);
    expect_equal("irq after clear", irq, 0);
    reg_write(REG_INT_ENABLE, 32'h0);
    port_status = '0;
  endtask

  // Every tile sees a swap, a table write and a routing register write in
  // the cycle of apb_pready of the write, and not before
  task automatic check_distribution();
    logic [31:0] unused;
    logic slverr;
    longint access_edge;
    logic old_bank;
    logic [1:0] old_role;
    bit done;

    old_bank = cfg_global.active_bank;
    done = 1'b0;
    fork
      apb(1'b1, REG_CTRL, 32'h100, 4'hF, unused, slverr, access_edge);
      while (!done) begin
        @(negedge clk);
        for (int p = 0; p < P; p++) begin
          if (tile_cfg_global[p].active_bank != (apb_pready ? !old_bank : old_bank)) begin
            error($sformatf("tile %0d bank %0d with apb_pready %0d", p,
                            tile_cfg_global[p].active_bank, apb_pready));
          end
        end
        checks++;
        done = apb_pready;
      end
    join
    reg_expect(REG_STATUS, 32'(!old_bank));

    done = 1'b0;
    fork
      apb(1'b1, REG_GROUP_TABLE_BASE + 16'(4 * 5), 32'h0000_8123, 4'hF, unused, slverr,
          access_edge);
      while (!done) begin
        @(negedge clk);
        for (int p = 0; p < P; p++) begin
          if (tile_table_write[p].valid != apb_pready) begin
            error($sformatf("tile %0d table write %0d with apb_pready %0d", p,
                            tile_table_write[p].valid, apb_pready));
          end
          if (apb_pready && (tile_table_write[p].ingroup || tile_table_write[p].index != 5 ||
                             tile_table_write[p].data != 16'h8123)) begin
            error($sformatf("tile %0d table write to %0d of 0x%0h", p,
                            tile_table_write[p].index, tile_table_write[p].data));
          end
        end
        checks++;
        done = apb_pready;
      end
    join

    old_role = cfg_global.port_role[P-1];
    done = 1'b0;
    fork
      apb(1'b1, REG_PORT_ROLE_BASE + 16'(4 * ((P - 1) / 16)), {2'(old_role + 1), 30'h0} >>
          (2 * (15 - (P - 1) % 16)), 4'hF, unused, slverr, access_edge);
      while (!done) begin
        @(negedge clk);
        for (int p = 0; p < P; p++) begin
          if (tile_cfg_global[p].port_role[P-1] != (apb_pready ? 2'(old_role + 1) : old_role))
          begin
            error($sformatf("tile %0d role %0d with apb_pready %0d", p,
                            tile_cfg_global[p].port_role[P-1], apb_pready));
          end
        end
        checks++;
        done = apb_pready;
      end
    join
    reg_write(REG_PORT_ROLE_BASE + 16'(4 * ((P - 1) / 16)), 32'h0);
  endtask

  // Counter addresses that the build does not have
  task automatic check_counter_decode();
    logic [31:0] data;
    reg_read(in_counter(0, NUM_IN_COUNTERS), data, 1'b1);
    reg_read(out_counter(3, NUM_OUT_COUNTERS), data, 1'b1);
    reg_read(vc_counter(7, NUM_VC_COUNTER_KINDS, 0), data, 1'b1);
    reg_write(in_counter(1, 0), 32'h0, 1'b1, 4'h7);
  endtask

  // Exact sample cycle: an event in access cycle 3 is read, one in cycle 4 is
  // left for the next read, and a clear keeps the cycle 4 event
  task automatic check_sample_cycle(input logic [15:0] addr, input bit clear_access);
    logic [31:0] data;
    logic slverr;
    longint access_edge;
    int port;
    int index;
    port  = counter_port(addr);
    index = bank_index(addr);
    counter_access(addr, 1'b1);
    counter_access(addr, 1'b0);
    fork
      apb(clear_access, addr, 32'h0, 4'hF, data, slverr, access_edge);
      begin
        longint first;
        wait (apb_penable);
        first = edge_count + 1;
        wait (edge_count == first + SAMPLE_OFFSET - 2);
        @(negedge clk);
        count_event[port][index] = 1'b1;
        repeat (2) @(negedge clk);
        count_event[port][index] = 1'b0;
      end
    join
    if (!clear_access) expect_equal($sformatf("sampled 0x%04h", addr), data, 1);
    reg_read(addr, data);
    expect_equal($sformatf("after sample 0x%04h", addr), data,
                 (clear_access || read_clears) ? 1 : 2);
    expect_equal("transfer length", last_wait_cycles + 1, ACCESS_CYCLES);
  endtask

  // A flush count added in the sample cycle is left for the next access, and
  // one added the cycle before is read
  task automatic check_bulk_sample(input int port, input int vc, input bit clear_access);
    logic [31:0] data;
    logic slverr;
    longint access_edge;
    logic [15:0] addr;
    int early;
    int late;
    addr  = vc_counter(port, CNT_VC_IN_DISCARD, vc);
    early = 37;
    late  = IBUF_DEPTH;
    counter_access(addr, 1'b1);
    fork
      apb(clear_access, addr, 32'h0, 4'hF, data, slverr, access_edge);
      begin
        longint first;
        wait (apb_penable);
        first = edge_count + 1;
        wait (edge_count == first + SAMPLE_OFFSET - 2);
        @(negedge clk);
        bulk_amount[port] = '0;
        bulk_amount[port][1+vc] = BANK_BULK_W'(early);
        bulk_valid[port] = 1'b1;
        @(negedge clk);
        bulk_amount[port][1+vc] = BANK_BULK_W'(late);
        @(negedge clk);
        bulk_valid[port] = 1'b0;
        bulk_amount[port] = '0;
      end
    join
    if (!clear_access) expect_equal($sformatf("bulk sampled 0x%04h", addr), data, early);
    reg_read(addr, data);
    expect_equal($sformatf("bulk after sample 0x%04h", addr), data,
                 (clear_access || read_clears) ? late : early + late);
  endtask

  // Random events on every counter with accesses in between
  task automatic random_phase(input int accesses, input int percent, input int focus_port);
    density   = percent;
    events_on = 1'b1;
    for (int i = 0; i < accesses; i++) begin
      int port;
      int pick;
      logic [15:0] addr;
      port = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, P - 1)) : focus_port;
      pick = $urandom_range(0, 2);
      if (pick == 0) addr = in_counter(port, $urandom_range(0, NUM_IN_COUNTERS - 1));
      else if (pick == 1) addr = out_counter(port, $urandom_range(0, NUM_OUT_COUNTERS - 1));
      else
        addr = vc_counter(
            port, $urandom_range(0, NUM_VC_COUNTER_KINDS - 1), $urandom_range(0, NUM_VCS - 1)
        );
      counter_access(addr, $urandom_range(0, 9) == 0);
    end
    events_on = 1'b0;
    @(negedge clk);
    count_event = '0;
    bulk_valid  = '0;
  endtask

  // Every counter of a few ports
  task automatic sweep_ports(input int first, input int count);
    for (int p = first; p < first + count; p++) begin
      for (int s = 0; s < NUM_IN_COUNTERS; s++) counter_access(in_counter(p, s), 1'b0);
      for (int s = 0; s < NUM_OUT_COUNTERS; s++) counter_access(out_counter(p, s), 1'b0);
      for (int k = 0; k < NUM_VC_COUNTER_KINDS; k++) begin
        for (int v = 0; v < NUM_VCS; v++) counter_access(vc_counter(p, k, v), 1'b0);
      end
    end
  endtask

  // Narrow bank: an event every cycle wraps the counter modulo 2^WIDTH
  task automatic check_wrap();
    int cycles;
    cycles = 3 * (1 << NARROW_WIDTH) + 5;
    @(negedge clk);
    narrow_event = '1;
    repeat (cycles) @(negedge clk);
    narrow_event = '0;
    repeat (2 * NARROW_COUNTERS + 4) @(negedge clk);
    narrow_request = '{
        valid: 1'b1,
        clear: 1'b0,
        port: '0,
        index: BANK_INDEX_W'(NARROW_COUNTERS - 1)
    };
    @(negedge clk);
    narrow_request.valid = 1'b0;
    repeat (4) @(negedge clk);
    expect_equal("narrow counter wraps", narrow_value, cycles % (1 << NARROW_WIDTH));
  endtask

  initial begin
    logic [31:0] data;
    logic slverr;
    longint access_edge;

    // PREADY stays low in reset, and a transfer started then completes after it
    repeat (3) @(negedge clk);
    fork
      apb(1'b0, REG_ID, 32'h0, 4'h0, data, slverr, access_edge);
      begin
        repeat (12) begin
          @(negedge clk);
          if (apb_pready) error("apb_pready in reset");
        end
        rst_n = 1'b1;
      end
    join
    expect_equal("ID read across reset", data, 32'h4B4C_5652);

    check_reset_values();
    check_registers();
    check_interrupts();
    check_counter_decode();
    check_distribution();
    check_wrap();

    // Sample cycle against single events, with reads and with clears
    check_sample_cycle(in_counter(9, CNT_IN_FLITS), 1'b0);
    check_sample_cycle(out_counter(62, CNT_OUT_STALL), 1'b1);
    check_sample_cycle(vc_counter(33, CNT_VC_OUT_DISCARD, NUM_VCS - 1), 1'b0);
    reg_write(REG_CTRL, 32'h2);
    read_clears = 1'b1;
    check_sample_cycle(vc_counter(1, CNT_VC_IN_DISCARD, 0), 1'b0);
    check_bulk_sample(17, NUM_VCS - 1, 1'b1);
    reg_write(REG_CTRL, 32'h0);
    read_clears = 1'b0;
    check_bulk_sample(2, 0, 1'b0);
    check_bulk_sample(40 % P, 1 % NUM_VCS, 1'b1);

    // Random runs: sparse, dense and every counter every cycle, which is the
    // worst case for the pending counts
    random_phase(150, 10, 5);
    random_phase(150, 90, 12);
    random_phase(200, 100, 60);
    sweep_ports(5, 1);
    sweep_ports(60, 2);

    // Read-clear mode: consecutive reads return disjoint counts
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_CTRL, 32'h2);
    read_clears = 1'b1;
    random_phase(200, 70, 20);
    sweep_ports(20, 1);
    reg_write(REG_CTRL, 32'h0);
    read_clears = 1'b0;

    // Counters clear at the global reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sweep_ports(60, 1);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #4_000_000;
    $display("FAIL: time limit");
    $finish;
  end

endmodule
