// Unit test of the adaptive decision inside one input port: routes, header rewrite, decisions at enqueue
module tb_klv_adaptive_port;
  import klv_pkg::*;

  localparam port_t ARRIVAL_PORT = port_t'(0);
  localparam int OWN_GROUP = 3;
  localparam int OWN_ROUTER = 2;
  localparam int GROUPS = 16;
  localparam int TARGET_GROUP = 5;
  localparam int FIRST_GLOBAL = 8;
  localparam int FIRST_LOCAL = 16;
  localparam int TW = 6;
  localparam int RW = 4;
  localparam int SEED = 7101;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                                   rx_valid;
  logic                                   rx_head;
  logic                                   rx_tail;
  logic                                   rx_poison;
  vc_t                                    rx_vc;
  logic        [       FLIT_W-1:0]        rx_data;
  logic        [      NUM_VCS-1:0]        rx_credit;
  cfg_global_t                            cfg_global;
  cfg_port_t                              cfg_port;
  table_write_t                           table_write;
  in_event_t                              input_event;
  logic        [    NUM_PORTS-1:0]        port_dead;
  logic        [    NUM_PORTS-1:0][CONG_W-1:0] cong_estimate;
  logic                                   nonminimal_event;
  logic                                   rowbus_valid;
  int_flit_t                              rowbus_flit;
  logic        [    TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_credit;
  logic        [    TILE_COLS-1:0]        column_hold;

  klv_input_port u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_id             (ARRIVAL_PORT),
      .link_up             (1'b1),
      .fault_input_end     (1'b0),
      .fault_input_flush   (1'b0),
      .rx_valid            (rx_valid),
      .rx_head             (rx_head),
      .rx_tail             (rx_tail),
      .rx_poison           (rx_poison),
      .rx_vc               (rx_vc),
      .rx_data             (rx_data),
      .rx_credit           (rx_credit),
      .cfg_global          (cfg_global),
      .cfg_port            (cfg_port),
      .table_write         (table_write),
      .input_event         (input_event),
      .age_clock           ('0),
      .port_dead           (port_dead),
      .cong_estimate       (cong_estimate),
      .nonminimal_event    (nonminimal_event),
      .input_rowbus_valid  (rowbus_valid),
      .input_rowbus_flit   (rowbus_flit),
      .input_rowbus_stamp  (),
      .rowbuf_input_credit (rowbuf_credit),
      .rowbuf_input_blocked('0)
  );

  int errors = 0;
  int credits[NUM_VCS];
  int nonminimal_events = 0;

  // Row buffers drain at once unless their column is held
  int held_credits[TILE_COLS][NUM_VCS];

  always_ff @(posedge clk) begin
    for (int column = 0; column < TILE_COLS; column++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        rowbuf_credit[column][vc] <= 1'b0;
        if (rowbus_valid && (int'(rowbus_flit.out_port) % TILE_COLS == column) &&
            (int'(rowbus_flit.vc) == vc)) begin
          held_credits[column][vc]++;
        end
        if (!column_hold[column] && held_credits[column][vc] > 0) begin
          rowbuf_credit[column][vc] <= 1'b1;
          held_credits[column][vc]--;
        end
      end
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (rx_credit[vc]) credits[vc]++;
    end
    if (nonminimal_event) nonminimal_events++;
  end

  // Row bus record
  typedef struct {
    int    id;
    int    port;
    int    vc;
    bit    nonminimal;
    int    inter_group;
    int    flits;
  } seen_t;

  seen_t seen[int];

  always @(posedge clk) begin
    if (rst_n && rowbus_valid) begin
      int id;
      id = int'(rowbus_flit.data[159:128]);
      if (rowbus_flit.head) begin
        header_t header;
        header = flit_header(rowbus_flit.data);
        seen[id] = '{id: id, port: int'(rowbus_flit.out_port), vc: int'(rowbus_flit.out_vc),
                     nonminimal: header.nonminimal, inter_group: int'(header.inter_group),
                     flits: 1};
      end else if (!seen.exists(id)) begin
        errors++;
        $display("FAIL body of packet %0d before its head", id);
      end else begin
        if (int'(rowbus_flit.out_port) != seen[id].port || int'(rowbus_flit.out_vc) != seen[id].vc)
        begin
          errors++;
          $display("FAIL packet %0d body on port %0d vc %0d, head on %0d vc %0d", id,
                   rowbus_flit.out_port, rowbus_flit.out_vc, seen[id].port, seen[id].vc);
        end
        seen[id].flits++;
      end
    end
  end

  function automatic int address(int group, int router, int terminal);
    return (group << (TW + RW)) | (router << TW) | terminal;
  endfunction

  task automatic send_packet(input int id, input int dst, input int vc, input int length,
                             input bit ordered);
    header_t header;
    header = '0;
    header.dst = ADDR_W'(dst);
    header.src = ADDR_W'(address(OWN_GROUP, OWN_ROUTER, int'(ARRIVAL_PORT)) + id);
    header.length = LEN_W'(length);
    header.mclass = vc_mclass(vc_t'(vc));
    header.ordered = ordered;
    for (int index = 0; index < length; index++) begin
      while (credits[vc] == 0) @(negedge clk);
      credits[vc]--;
      rx_valid = 1'b1;
      rx_head = (index == 0);
      rx_tail = (index == length - 1);
      rx_vc = vc_t'(vc);
      rx_data = {$urandom, $urandom, $urandom, $urandom};
      rx_data[159:128] = 32'(id);
      if (index == 0) rx_data[HEADER_W-1:0] = header;
      @(negedge clk);
      rx_valid = 1'b0;
    end
  endtask

  task automatic wait_quiet(input int cycles);
    int quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(negedge clk);
      quiet = rowbus_valid ? 0 : quiet + 1;
    end
  endtask

  task automatic expect_route(input int id, input bit nonminimal, input int port, input int level,
                              input int length);
    if (!seen.exists(id)) begin
      errors++;
      $display("FAIL packet %0d never reached the row bus", id);
      return;
    end
    if (seen[id].flits != length) begin
      errors++;
      $display("FAIL packet %0d sent %0d of %0d flits", id, seen[id].flits, length);
    end
    if (seen[id].nonminimal != nonminimal) begin
      errors++;
      $display("FAIL packet %0d nonminimal %b, expected %b", id, seen[id].nonminimal, nonminimal);
    end
    if (!nonminimal && seen[id].port != port) begin
      errors++;
      $display("FAIL packet %0d on port %0d, expected minimal port %0d", id, seen[id].port, port);
    end
    if (nonminimal) begin
      int group;
      group = seen[id].inter_group;
      if (group == OWN_GROUP || group == TARGET_GROUP || group >= GROUPS ||
          seen[id].port != FIRST_GLOBAL + group % 8) begin
        errors++;
        $display("FAIL packet %0d non-minimal via group %0d on port %0d", id, group, seen[id].port);
      end
    end
    if (vc_level(vc_t'(seen[id].vc)) != level_t'(level)) begin
      errors++;
      $display("FAIL packet %0d output level %0d, expected %0d", id, vc_level(vc_t'(seen[id].vc)),
               level);
    end
  endtask

  // A loaded minimal link: non-minimal unless the held draw was the destination group
  int adaptive_nonminimal;

  task automatic expect_adaptive(input int id, input int port, input int level, input int length);
    bit nonminimal;
    nonminimal = seen.exists(id) && seen[id].nonminimal;
    expect_route(id, nonminimal, port, level, length);
    adaptive_nonminimal += int'(nonminimal);
  endtask

  task automatic expect_most_nonminimal(input int packets);
    if (adaptive_nonminimal < packets - 2) begin
      errors++;
      $display("FAIL only %0d of %0d packets went non-minimal", adaptive_nonminimal, packets);
    end
    adaptive_nonminimal = 0;
  endtask

  task automatic table_entry(input int index, input bit ingroup, input logic [15:0] data);
    @(negedge clk);
    table_write = '{valid: 1'b1, ingroup: ingroup, index: GT_INDEX_W'(index), data: data};
    @(negedge clk);
    table_write = '0;
  endtask

  int id;
  int minimal_port;

  // Estimates of global ports 8 to 11 in the least-loaded cases
  int least_load[2][4] = '{'{30, 20, 5, 25}, '{30, 3, 9, 4}};

  initial begin
    void'($urandom(SEED));
    rx_valid = 1'b0;
    rx_head = 1'b0;
    rx_tail = 1'b0;
    rx_poison = 1'b0;
    rx_vc = '0;
    rx_data = '0;
    table_write = '0;
    port_dead = '0;
    cong_estimate = '0;
    column_hold = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) credits[vc] = 0;
    for (int c = 0; c < TILE_COLS; c++) for (int v = 0; v < NUM_VCS; v++) held_credits[c][v] = 0;

    cfg_global = '0;
    cfg_global.group_id = GROUP_FIELD_W'(OWN_GROUP);
    cfg_global.router_id = 6'(OWN_ROUTER);
    cfg_global.terminal_width = 3'(TW);
    cfg_global.router_width = 3'(RW);
    cfg_global.group_width = 4'(10);
    cfg_global.input_timeout = '0;
    cfg_global.port_valid = '1;
    cfg_global.group_count = GROUP_COUNT_W'(GROUPS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p >= FIRST_GLOBAL && p < FIRST_LOCAL) cfg_global.port_role[p] = 2'(ROLE_GLOBAL);
      else if (p >= FIRST_LOCAL && p < FIRST_LOCAL + 8) cfg_global.port_role[p] = 2'(ROLE_LOCAL);
      else cfg_global.port_role[p] = 2'(ROLE_TERMINAL);
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      cfg_port.allotment[vc] = ALLOT_W'(16);
      cfg_port.reservation[vc] = ALLOT_W'(2);
      cfg_port.ds_allotment[vc] = ALLOT_W'(16);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Group g leaves on global port 8 + g % 8; the own group has no entry
    for (int g = 0; g < GROUPS; g++) begin
      table_entry(g, 1'b0, {1'(g != OWN_GROUP), 3'b0, 6'd1, 6'(FIRST_GLOBAL + g % 8)});
    end
    for (int r = 0; r < 16; r++) table_entry(r, 1'b1, 16'({1'b1, 6'(FIRST_LOCAL + r % 8)}));
    @(negedge clk);
    cfg_global.active_bank = 1'b1;
    cfg_global.adaptive_enable = 1'b1;
    repeat (40) @(negedge clk);

    minimal_port = FIRST_GLOBAL + TARGET_GROUP % 8;
    id = 1;

    // Idle estimates keep every packet minimal
    for (int n = 0; n < 8; n++) begin
      send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 1 + n % 4, 1'b0);
    end
    wait_quiet(30);
    for (int n = 0; n < 8; n++) expect_route(id + n, 1'b0, minimal_port, 1, 1 + n % 4);
    id += 8;

    // A loaded minimal link sends unordered packets through another group
    cong_estimate[minimal_port] = CONG_W'(40);
    repeat (6) @(negedge clk);
    for (int n = 0; n < 8; n++) begin
      send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 1 + n % 4, 1'b0);
      repeat (3) @(negedge clk);
    end
    wait_quiet(30);
    adaptive_nonminimal = 0;
    for (int n = 0; n < 8; n++) expect_adaptive(id + n, minimal_port, 1, 1 + n % 4);
    expect_most_nonminimal(8);
    id += 8;

    // Ordered packets and packets for this group stay minimal
    for (int n = 0; n < 4; n++) send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 3, 1'b1);
    send_packet(id + 4, address(OWN_GROUP, 7, 0), 0, 2, 1'b0);
    send_packet(id + 5, address(OWN_GROUP, OWN_ROUTER, 33), 0, 2, 1'b0);
    wait_quiet(30);
    for (int n = 0; n < 4; n++) expect_route(id + n, 1'b0, minimal_port, 1, 3);
    expect_route(id + 4, 1'b0, FIRST_LOCAL + 7 % 8, 0, 2);
    expect_route(id + 5, 1'b0, 33, 0, 2);
    id += 6;

    // The bias keeps them minimal: 40 * 2 against 0 * 4 + 80
    cfg_global.ugal_bias = BIAS_W'(80);
    repeat (4) @(negedge clk);
    for (int n = 0; n < 4; n++) send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 2, 1'b0);
    wait_quiet(30);
    for (int n = 0; n < 4; n++) expect_route(id + n, 1'b0, minimal_port, 1, 2);
    id += 4;
    cfg_global.ugal_bias = '0;

    // The decision is taken as a head is enqueued, with the estimates of
    // that moment, and a queued packet keeps its output. Heads written while
    // the link looked idle stay minimal behind a held column even after the
    // estimate rises, and heads written after the rise go non-minimal. The
    // 24 flits stay within the 16-flit allotment and the nine row-buffer
    // slots of the held column.
    cong_estimate = '0;
    column_hold[minimal_port % TILE_COLS] = 1'b1;
    repeat (4) @(negedge clk);
    for (int n = 0; n < 3; n++) send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 4, 1'b0);
    repeat (10) @(negedge clk);
    cong_estimate[minimal_port] = CONG_W'(50);
    repeat (4) @(negedge clk);
    for (int n = 3; n < 6; n++) begin
      send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 4, 1'b0);
      repeat (3) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    column_hold = '0;
    wait_quiet(40);
    for (int n = 0; n < 3; n++) expect_route(id + n, 1'b0, minimal_port, 1, 4);
    adaptive_nonminimal = 0;
    for (int n = 3; n < 6; n++) expect_adaptive(id + n, minimal_port, 1, 4);
    if (adaptive_nonminimal < 2) begin
      errors++;
      $display("FAIL only %0d of 3 heads enqueued after the rise went non-minimal",
               adaptive_nonminimal);
    end
    adaptive_nonminimal = 0;
    id += 6;

    // Progressive: arrival on a local port at level 0
    cong_estimate = '0;
    cong_estimate[minimal_port] = CONG_W'(63);
    cfg_global.port_role[ARRIVAL_PORT] = 2'(ROLE_LOCAL);
    repeat (4) @(negedge clk);
    for (int n = 0; n < 4; n++) begin
      send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 2, 1'b0);
      repeat (3) @(negedge clk);
    end
    send_packet(id + 4, address(TARGET_GROUP, 1, 0), 0, 2, 1'b1);
    wait_quiet(30);
    for (int n = 0; n < 4; n++) expect_adaptive(id + n, minimal_port, 1, 2);
    expect_most_nonminimal(4);
    expect_route(id + 4, 1'b0, minimal_port, 1, 2);
    id += 5;

    // Least loaded of four parallel links, with the bias holding every packet
    // minimal. The entry goes to the inactive bank, which then becomes active.
    cfg_global.port_role[ARRIVAL_PORT] = 2'(ROLE_TERMINAL);
    cfg_global.ugal_bias = BIAS_W'(200);
    for (int g = 0; g < GROUPS; g++) begin
      if (g == TARGET_GROUP) table_entry(g, 1'b0, {1'b1, 3'b0, 6'd4, 6'(FIRST_GLOBAL)});
      else table_entry(g, 1'b0, {1'(g != OWN_GROUP), 3'b0, 6'd1, 6'(FIRST_GLOBAL + g % 8)});
    end
    @(negedge clk);
    cfg_global.active_bank = 1'b0;
    cong_estimate = '0;
    for (int link = 0; link < 4; link++) begin
      cong_estimate[FIRST_GLOBAL+link] = CONG_W'(least_load[0][link]);
    end
    repeat (40) @(negedge clk);
    for (int n = 0; n < 3; n++) send_packet(id + n, address(TARGET_GROUP, 1, 0), 0, 2, 1'b0);
    wait_quiet(30);
    for (int n = 0; n < 3; n++) expect_route(id + n, 1'b0, FIRST_GLOBAL + 2, 1, 2);
    id += 3;

    // The estimates and the dead mask change between heads
    for (int link = 0; link < 4; link++) begin
      cong_estimate[FIRST_GLOBAL+link] = CONG_W'(least_load[1][link]);
    end
    repeat (4) @(negedge clk);
    send_packet(id, address(TARGET_GROUP, 1, 0), 0, 1, 1'b0);
    repeat (10) @(negedge clk);
    port_dead[FIRST_GLOBAL+1] = 1'b1;
    repeat (4) @(negedge clk);
    send_packet(id + 1, address(TARGET_GROUP, 1, 0), 0, 1, 1'b0);
    wait_quiet(30);
    expect_route(id, 1'b0, FIRST_GLOBAL + 1, 1, 1);
    expect_route(id + 1, 1'b0, FIRST_GLOBAL + 3, 1, 1);
    port_dead = '0;
    id += 2;

    $display("adaptive port: %0d packets, %0d non-minimal events", id - 1, nonminimal_events);
    if (nonminimal_events == 0) begin
      errors++;
      $display("FAIL no non-minimal event");
    end
    if (errors == 0) $display("PASS tb_klv_adaptive_port");
    else $display("FAIL tb_klv_adaptive_port: %0d errors", errors);
    $finish;
  end

endmodule
