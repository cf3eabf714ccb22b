// Unit test of the input front and the route unit
module tb_klv_input_front;
  import klv_pkg::*;

  localparam int NUM_COUNTERS = NUM_REASONS + 2;
  localparam int SETTLE_CYCLES = 40;
  localparam int RANDOM_PACKETS = 9000;

  // Ports used by the directed tests, all present in both builds
  localparam port_t ARRIVAL_PORT = port_t'(1);
  localparam port_t TERMINAL_PORT = port_t'(2);
  localparam port_t LOCAL_PORT = port_t'(3);
  localparam port_t GLOBAL_PORT = port_t'(0);
  localparam int OWN_GROUP = 3;
  localparam int OWN_ROUTER = 1;
  localparam vc_t SMALL_VC = vc_t'(NUM_LEVELS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design
  logic                           link_up;
  logic                           rx_valid;
  logic                           rx_head;
  logic                           rx_tail;
  logic                           rx_poison;
  vc_t                            rx_vc;
  logic         [     FLIT_W-1:0] rx_data;
  logic         [    NUM_VCS-1:0] rx_credit;
  cfg_global_t                    cfg_global;
  cfg_port_t                      cfg_port;
  table_write_t                   table_write;
  logic                           route_valid_s2;
  header_t                        route_header_s2;
  vc_t                            route_vc_s2;
  logic                           route_valid_s4;
  port_t                          route_port_s4;
  vc_t                            route_vc_s4;
  logic                           route_drop_s4;
  reason_e                        route_reason_s4;
  logic                           buffer_valid;
  int_flit_t                      buffer_flit;
  logic                           trunc_valid;
  vc_t                            trunc_vc;
  logic         [    NUM_VCS-1:0] release_vc;
  logic         [  CNT_SEL_W-1:0] counter_select;
  logic         [  COUNTER_W-1:0] counter_value;
  logic         [NUM_REASONS-1:0] reason_event;

  klv_input_front u_front (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .port_id                 (ARRIVAL_PORT),
      .link_up                 (link_up),
      .rx_valid                (rx_valid),
      .rx_head                 (rx_head),
      .rx_tail                 (rx_tail),
      .rx_poison               (rx_poison),
      .rx_vc                   (rx_vc),
      .rx_data                 (rx_data),
      .rx_credit               (rx_credit),
      .cfg_global              (cfg_global),
      .cfg_port                (cfg_port),
      .front_route_valid_s2    (route_valid_s2),
      .front_route_header_s2   (route_header_s2),
      .front_route_vc_s2       (route_vc_s2),
      .route_front_valid_s4    (route_valid_s4),
      .route_front_port_s4     (route_port_s4),
      .route_front_vc_s4       (route_vc_s4),
      .route_front_drop_s4     (route_drop_s4),
      .route_front_reason_s4   (route_reason_s4),
      .front_buffer_valid      (buffer_valid),
      .front_buffer_flit       (buffer_flit),
      .front_buffer_trunc_valid(trunc_valid),
      .front_buffer_trunc_vc   (trunc_vc),
      .buffer_front_release    (release_vc),
      .counter_select          (counter_select),
      .counter_value           (counter_value),
      .reason_event            (reason_event)
  );

  klv_route_unit u_route (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_global           (cfg_global),
      .port_id              (ARRIVAL_PORT),
      .table_write          (table_write),
      .front_route_valid_s2 (route_valid_s2),
      .front_route_header_s2(route_header_s2),
      .front_route_vc_s2    (route_vc_s2),
      .route_front_valid_s4 (route_valid_s4),
      .route_front_port_s4  (route_port_s4),
      .route_front_vc_s4    (route_vc_s4),
      .route_front_drop_s4  (route_drop_s4),
      .route_front_reason_s4(route_reason_s4),
      .port_dead            ('0),
      .cong_estimate        ('0),
      .route_front_side_s4  ()
  );

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL %0t: %s", $time, message);
  endtask

  // Link partner: counts credits and sends queued flits on held credits
  typedef struct {
    logic head;
    logic tail;
    logic poison;
    vc_t vc;
    logic [FLIT_W-1:0] data;
    bit ignore_credit;
  } send_t;

  send_t send_queue[$];
  int    credits  [NUM_VCS];

  always @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!link_up) begin
        credits[v] = 0;
      end else if (rx_credit[v]) begin
        credits[v]++;
      end
    end
    rx_valid <= 1'b0;
    if (link_up && send_queue.size() > 0) begin
      send_t next;
      next = send_queue[0];
      if (next.ignore_credit || credits[next.vc] > 0) begin
        void'(send_queue.pop_front());
        if (!next.ignore_credit) begin
          credits[next.vc]--;
        end
        rx_valid <= 1'b1;
        rx_head <= next.head;
        rx_tail <= next.tail;
        rx_poison <= next.poison;
        rx_vc <= next.vc;
        rx_data <= next.data;
      end
    end
  end

  // Input buffer: logs writes and truncations, releases one flit a cycle
  int_flit_t written               [$];
  vc_t       truncated             [$];
  vc_t       release_queue         [$];
  bit        release_enable = 1'b1;

  always @(posedge clk) begin
    release_vc <= '0;
    if (buffer_valid) begin
      written.push_back(buffer_flit);
      release_queue.push_back(buffer_flit.vc);
    end
    if (trunc_valid) begin
      truncated.push_back(trunc_vc);
    end
    if (release_enable && release_queue.size() > 0) begin
      vc_t oldest;
      oldest = release_queue.pop_front();
      release_vc[oldest] <= 1'b1;
    end
  end

  // Expected results
  typedef struct {
    logic head;
    logic tail;
    logic poison;
    vc_t vc;
    port_t out_port;
    vc_t out_vc;
    logic [FLIT_W-1:0] data;
  } expect_t;

  expect_t expected_writes[           $];
  vc_t     expected_truncs[           $];
  int      expected_counts[NUM_COUNTERS];
  longint  counts_before  [NUM_COUNTERS];

  task automatic read_counters(output longint values[NUM_COUNTERS]);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      @(negedge clk);
      counter_select = CNT_SEL_W'(i);
      @(negedge clk);
      @(negedge clk);
      values[i] = longint'(counter_value);
    end
  endtask

  task automatic begin_test();
    written.delete();
    truncated.delete();
    expected_writes.delete();
    expected_truncs.delete();
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      expected_counts[i] = 0;
    end
    read_counters(counts_before);
  endtask

  task automatic wait_idle();
    while (send_queue.size() > 0) begin
      @(posedge clk);
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  task automatic end_test(input string name);
    longint counts_after[NUM_COUNTERS];
    int errors_before;
    errors_before = errors;
    wait_idle();
    read_counters(counts_after);
    if (written.size() != expected_writes.size()) begin
      fail($sformatf("%s: %0d writes, expected %0d", name, written.size(), expected_writes.size()));
    end
    for (int i = 0; i < written.size() && i < expected_writes.size(); i++) begin
      expect_t   e;
      int_flit_t w;
      e = expected_writes[i];
      w = written[i];
      if (w.head !== e.head || w.tail !== e.tail || w.poison !== e.poison || w.vc !== e.vc ||
          w.out_port !== e.out_port || w.out_vc !== e.out_vc || w.data !== e.data) begin
        fail($sformatf(
             {
               "%s: write %0d head %b tail %b poison %b vc %0d port %0d out_vc %0d,",
               " expected %b %b %b %0d %0d %0d%s"
             },
             name,
             i,
             w.head,
             w.tail,
             w.poison,
             w.vc,
             w.out_port,
             w.out_vc,
             e.head,
             e.tail,
             e.poison,
             e.vc,
             e.out_port,
             e.out_vc,
             (w.data !== e.data) ? ", data differs" : ""
             ));
      end
    end
    if (truncated != expected_truncs) begin
      fail($sformatf("%s: truncations %p, expected %p", name, truncated, expected_truncs));
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (counts_after[i] - counts_before[i] != longint'(expected_counts[i])) begin
        fail($sformatf(
             "%s: counter %0d moved by %0d, expected %0d",
             name,
             i,
             counts_after[i] - counts_before[i],
             expected_counts[i]
             ));
      end
    end
    $display("%s %s", (errors == errors_before) ? "ok  " : "FAIL", name);
  endtask

  // Stimulus helpers
  function automatic logic [FLIT_W-1:0] random_data();
    logic [FLIT_W-1:0] data;
    for (int i = 0; i < FLIT_W / 32; i++) begin
      data[i*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic logic [ADDR_W-1:0] address(input int group, input int router,
                                                input int terminal);
    int tw;
    int rw;
    tw = int'(cfg_global.terminal_width);
    rw = int'(cfg_global.router_width);
    return ADDR_W'((group << (tw + rw)) | (router << tw) | terminal);
  endfunction

  function automatic logic [FLIT_W-1:0] head_data(input logic [ADDR_W-1:0] dst, input int length,
                                                  input logic mclass);
    logic [FLIT_W-1:0] data;
    header_t header;
    data = random_data();
    header = header_t'(data[HEADER_W-1:0]);
    header.dst = dst;
    header.length = LEN_W'(length);
    header.mclass = mclass;
    header.nonminimal = 1'b0;
    data[HEADER_W-1:0] = header;
    return data;
  endfunction

  task automatic send(input logic head, input logic tail, input logic poison, input vc_t vc,
                      input logic [FLIT_W-1:0] data, input bit ignore_credit = 1'b0);
    send_t item;
    item.head = head;
    item.tail = tail;
    item.poison = poison;
    item.vc = vc;
    item.data = data;
    item.ignore_credit = ignore_credit;
    send_queue.push_back(item);
  endtask

  task automatic expect_write(input logic head, input logic tail, input logic poison, input vc_t vc,
                              input port_t out_port, input vc_t out_vc,
                              input logic [FLIT_W-1:0] data);
    expect_t item;
    item.head = head;
    item.tail = tail;
    item.poison = poison;
    item.vc = vc;
    item.out_port = out_port;
    item.out_vc = out_vc;
    item.data = data;
    expected_writes.push_back(item);
  endtask

  // A packet to the terminal port of this router. The first written_flits
  // flits are expected in the buffer, the last of them poisoned when
  // last_poison is set, and with its tail forced when it is not the sent tail.
  task automatic terminal_packet(input vc_t vc, input int flits, input int header_length,
                                 input int tail_at, input logic poison_tail,
                                 input int written_flits, input logic last_poison);
    logic [FLIT_W-1:0] data;
    logic [ADDR_W-1:0] dst;
    dst = address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT));
    for (int i = 0; i < flits; i++) begin
      logic tail;
      data = (i == 0) ? head_data(dst, header_length, vc_mclass(vc)) : random_data();
      tail = (i == tail_at);
      send(i == 0, tail, tail && poison_tail, vc, data);
      if (i < written_flits) begin
        expect_write(i == 0, tail || ((i == written_flits - 1) && last_poison),
                     (i == written_flits - 1) && last_poison, vc, TERMINAL_PORT, vc, data);
      end
    end
  endtask

  // Reference routing function, written from the interface specification
  logic [  TABLE_ENTRY_W-1:0] group_model  [2][  GROUP_TABLE_DEPTH];
  logic [INGROUP_ENTRY_W-1:0] ingroup_model[2][INGROUP_TABLE_DEPTH];

  typedef struct {
    bit drop;
    reason_e reason;
    port_t port;
    vc_t vc;
  } route_t;

  function automatic route_t model_route(input header_t header, input vc_t vc);
    route_t result;
    int tw, rw, gw;
    int terminal, router, group, own_group, target;
    int arrival_level, level, out_port;
    int arrival_role, out_role;
    bit destination, intermediate;
    tw = int'(cfg_global.terminal_width);
    rw = int'(cfg_global.router_width);
    gw = int'(cfg_global.group_width);
    terminal = int'(header.dst) % (1 << tw);
    router = (int'(header.dst) >> tw) % (1 << rw);
    group = (int'(header.dst) >> (tw + rw)) % (1 << gw);
    own_group = int'(cfg_global.group_id);
    destination = (group == own_group);
    intermediate = !destination && header.nonminimal && (int'(header.inter_group) == own_group);
    target = (!destination && !intermediate && header.nonminimal) ? int'(header.inter_group) :
        group;
    arrival_level = int'(vc) % NUM_LEVELS;
    arrival_role = int'(cfg_global.port_role[ARRIVAL_PORT]);
    result.drop = 1'b0;
    result.reason = REASON_UNROUTABLE;
    result.port = '0;
    result.vc = '0;
    level = 0;
    out_port = 0;

    if (arrival_role == 0) begin
      result.drop = 1'b1;
      return result;
    end

    if (!destination) begin
      logic [TABLE_ENTRY_W-1:0] entry;
      int count, base, hash, start;
      bit found;
      if (target >= GROUP_TABLE_DEPTH) begin
        result.drop = 1'b1;
        return result;
      end
      entry = group_model[cfg_global.active_bank][target];
      count = int'(entry[11:6]);
      base  = int'(entry[5:0]);
      if (!entry[15] || count == 0 || count > NUM_PORTS || base >= NUM_PORTS) begin
        result.drop = 1'b1;
        return result;
      end
      hash  = int'(flow_hash(header.src, header.dst));
      start = (hash * count) / 256;
      found = 1'b0;
      for (int j = 0; j < count && !found; j++) begin
        int candidate;
        candidate = (base + ((start + j) % count)) % NUM_PORTS;
        if (cfg_global.port_valid[candidate]) begin
          out_port = candidate;
          found = 1'b1;
        end
      end
      if (!found) begin
        result.drop = 1'b1;
        return result;
      end
      out_role = int'(cfg_global.port_role[out_port]);
      if (out_role != 2 && out_role != 3) begin
        result.drop = 1'b1;
        return result;
      end
      if (intermediate) begin
        level = 2;
      end else if (out_role == 3) begin
        level = 1;
      end else if (arrival_role == 1) begin
        level = 0;
      end else begin
        result.drop   = 1'b1;
        result.reason = REASON_ROUTE_ERROR;
        return result;
      end
    end else if (router != int'(cfg_global.router_id)) begin
      logic [INGROUP_ENTRY_W-1:0] entry;
      if (router >= INGROUP_TABLE_DEPTH) begin
        result.drop = 1'b1;
        return result;
      end
      entry = ingroup_model[cfg_global.active_bank][router];
      out_port = int'(entry[5:0]);
      if (!entry[6] || out_port >= NUM_PORTS || !cfg_global.port_valid[out_port] ||
          int'(cfg_global.port_role[out_port]) != 2) begin
        result.drop = 1'b1;
        return result;
      end
      level = (arrival_role == 1) ? 0 : 3;
    end else begin
      out_port = terminal;
      if (terminal >= NUM_PORTS || !cfg_global.port_valid[terminal] ||
          int'(cfg_global.port_role[terminal]) != 1) begin
        result.drop = 1'b1;
        return result;
      end
      level = arrival_level;
    end

    if (level > NUM_LEVELS - 1) begin
      level = NUM_LEVELS - 1;
    end
    if (level < arrival_level) begin
      result.drop   = 1'b1;
      result.reason = REASON_ROUTE_ERROR;
      return result;
    end
    result.port = port_t'(out_port);
    result.vc   = vc_t'(int'(header.mclass) * NUM_LEVELS + level);
    return result;
  endfunction

  // Front checks of a head, 0 when it passes
  function automatic int model_head_check(input header_t header, input vc_t vc);
    int level;
    int role;
    level = int'(vc) % NUM_LEVELS;
    role  = int'(cfg_global.port_role[ARRIVAL_PORT]);
    if (header.length == 0 || int'(header.length) > MAX_PKT_LEN) begin
      return int'(REASON_BAD_LENGTH) + 1;
    end
    if ((role == 1 && level != 0) ||
        (role == 3 && level != ((NUM_LEVELS > 1) ? 1 : 0) && level != ((NUM_LEVELS > 2) ? 2 :
                                                                      NUM_LEVELS - 1))) begin
      return int'(REASON_BAD_VC) + 1;
    end
    if (int'(header.mclass) != int'(vc) / NUM_LEVELS) begin
      return int'(REASON_CLASS_MISMATCH) + 1;
    end
    return 0;
  endfunction

  task automatic write_table(input bit ingroup, input int index, input int data);
    @(negedge clk);
    table_write.valid = 1'b1;
    table_write.ingroup = ingroup;
    table_write.index = GT_INDEX_W'(index);
    table_write.data = TABLE_ENTRY_W'(data);
    if (ingroup) begin
      ingroup_model[!cfg_global.active_bank][index] = INGROUP_ENTRY_W'(data);
    end else begin
      group_model[!cfg_global.active_bank][index] = TABLE_ENTRY_W'(data);
    end
    @(negedge clk);
    table_write.valid = 1'b0;
  endtask

  task automatic swap_banks();
    @(negedge clk);
    cfg_global.active_bank = !cfg_global.active_bank;
  endtask

  function automatic int group_entry(input bit valid, input int count, input int base);
    return (int'(valid) << 15) | ((count & 63) << 6) | (base & 63);
  endfunction

  // Configuration defaults
  task automatic configure();
    cfg_global = '0;
    cfg_global.group_id = GROUP_FIELD_W'(OWN_GROUP);
    cfg_global.router_id = 6'(OWN_ROUTER);
    cfg_global.terminal_width = 3'd4;
    cfg_global.router_width = 3'd5;
    cfg_global.group_width = 4'd10;
    cfg_global.input_timeout = TIMEOUT_W'(0);
    cfg_global.port_valid = '1;
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_TERMINAL;
    cfg_global.port_role[TERMINAL_PORT] = ROLE_TERMINAL;
    cfg_global.port_role[LOCAL_PORT] = ROLE_LOCAL;
    cfg_global.port_role[GLOBAL_PORT] = ROLE_GLOBAL;
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_port.allotment[v] = ALLOT_W'(ALLOTMENT_RESET);
      cfg_port.reservation[v] = ALLOT_W'(RESERVATION_RESET);
      cfg_port.ds_allotment[v] = ALLOT_W'(DS_ALLOTMENT_RESET);
    end
    cfg_port.allotment[SMALL_VC] = ALLOT_W'(2);
    table_write = '0;
  endtask

  // Tests
  task automatic test_credit_start();
    begin_test();
    repeat (IBUF_DEPTH + 20) @(posedge clk);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != int'(cfg_port.allotment[v])) begin
        fail($sformatf(
             "VC %0d holds %0d credits after link up, allotment %0d",
             v,
             credits[v],
             cfg_port.allotment[v]
             ));
      end
    end
    end_test("credits at link up");
  endtask

  task automatic test_good_packets();
    begin_test();
    terminal_packet(vc_t'(0), 3, 3, 2, 1'b0, 3, 1'b0);
    terminal_packet(vc_encode(1'b1, '0), 1, 1, 0, 1'b0, 1, 1'b0);
    terminal_packet(vc_t'(0), 33, 33, 32, 1'b0, 33, 1'b0);
    expected_counts[CNT_IN_FLITS]   = 37;
    expected_counts[CNT_IN_PACKETS] = 3;
    end_test("good packets");
  endtask

  task automatic test_framing();
    vc_t vc;
    vc = vc_t'(0);

    begin_test();
    send(1'b0, 1'b1, 1'b0, vc, random_data());
    expected_counts[REASON_ORPHAN_FLIT] = 1;
    expected_counts[CNT_IN_FLITS] = 1;
    end_test("orphan flit");

    begin_test();
    terminal_packet(vc, 3, 0, 2, 1'b0, 0, 1'b0);
    terminal_packet(vc, 2, 40, 1, 1'b0, 0, 1'b0);
    expected_counts[REASON_BAD_LENGTH] = 2;
    expected_counts[CNT_IN_FLITS] = 5;
    end_test("bad length");

    if (NUM_LEVELS > 1) begin
      begin_test();
      terminal_packet(vc_encode(1'b0, level_t'(1)), 2, 2, 1, 1'b0, 0, 1'b0);
      expected_counts[REASON_BAD_VC] = 1;
      expected_counts[CNT_IN_FLITS]  = 2;
      end_test("bad VC");
    end

    begin_test();
    begin
      logic [FLIT_W-1:0] data;
      data = head_data(address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT)), 2, 1'b1);
      send(1'b1, 1'b0, 1'b0, vc, data);
      send(1'b0, 1'b1, 1'b0, vc, random_data());
    end
    expected_counts[REASON_CLASS_MISMATCH] = 1;
    expected_counts[CNT_IN_FLITS] = 2;
    end_test("class mismatch");

    begin_test();
    terminal_packet(vc, 2, 3, 1, 1'b0, 2, 1'b1);
    expected_counts[REASON_SHORT_PACKET] = 1;
    expected_counts[CNT_IN_FLITS] = 2;
    expected_counts[CNT_IN_PACKETS] = 1;
    end_test("short packet");

    begin_test();
    terminal_packet(vc, 4, 2, 3, 1'b0, 2, 1'b1);
    terminal_packet(vc, 2, 1, 1, 1'b0, 1, 1'b1);
    expected_counts[REASON_LONG_PACKET] = 2;
    expected_counts[CNT_IN_FLITS] = 6;
    expected_counts[CNT_IN_PACKETS] = 2;
    end_test("long packet");

    begin_test();
    terminal_packet(vc, 2, 2, 1, 1'b1, 2, 1'b1);
    terminal_packet(vc, 1, 2, 0, 1'b1, 1, 1'b1);
    expected_counts[REASON_POISON_IN] = 1;
    expected_counts[REASON_SHORT_PACKET] = 1;
    expected_counts[CNT_IN_FLITS] = 3;
    expected_counts[CNT_IN_PACKETS] = 2;
    end_test("poison in");

    begin_test();
    terminal_packet(vc, 2, 4, -1, 1'b0, 2, 1'b0);
    expected_truncs.push_back(vc);
    terminal_packet(vc, 1, 1, 0, 1'b0, 1, 1'b0);
    expected_counts[REASON_HEAD_IN_PACKET] = 1;
    expected_counts[CNT_IN_FLITS] = 3;
    expected_counts[CNT_IN_PACKETS] = 2;
    end_test("head in packet");
  endtask

  task automatic test_routing_drops();
    vc_t vc;
    vc = vc_t'(0);

    begin_test();
    cfg_global.port_valid[TERMINAL_PORT] = 1'b0;
    terminal_packet(vc, 3, 3, 2, 1'b0, 0, 1'b0);
    expected_counts[REASON_UNROUTABLE] = 1;
    expected_counts[CNT_IN_FLITS] = 3;
    end_test("unroutable");

    // Neither a new head nor a timeout truncates a packet whose head was dropped
    begin_test();
    cfg_global.input_timeout = TIMEOUT_W'(10);
    terminal_packet(vc, 2, 4, -1, 1'b0, 0, 1'b0);
    wait_idle();
    terminal_packet(vc, 2, 4, -1, 1'b0, 0, 1'b0);
    while (send_queue.size() > 0) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    cfg_global.port_valid[TERMINAL_PORT] = 1'b1;
    terminal_packet(vc, 2, 2, 1, 1'b0, 2, 1'b0);
    expected_counts[REASON_UNROUTABLE] = 2;
    expected_counts[CNT_IN_FLITS] = 6;
    expected_counts[CNT_IN_PACKETS] = 1;
    wait_idle();
    cfg_global.input_timeout = TIMEOUT_W'(0);
    end_test("dropped packet ends");

    // A head dropped by its route ends the packet without a truncation
    begin_test();
    write_table(1'b0, OWN_GROUP + 1, group_entry(1'b1, 1, int'(LOCAL_PORT)));
    swap_banks();
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_LOCAL;
    begin
      logic [FLIT_W-1:0] data;
      data = head_data(address(OWN_GROUP + 1, 0, 0), 3, 1'b0);
      send(1'b1, 1'b0, 1'b0, vc, data);
      send(1'b0, 1'b0, 1'b0, vc, random_data());
      send(1'b0, 1'b1, 1'b0, vc, random_data());
    end
    expected_counts[REASON_ROUTE_ERROR] = 1;
    expected_counts[CNT_IN_FLITS] = 3;
    wait_idle();
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_TERMINAL;
    end_test("route error");
  endtask

  task automatic test_no_credit();
    begin_test();
    release_enable = 1'b0;
    terminal_packet(SMALL_VC, 2, 3, -1, 1'b0, 2, 1'b0);
    wait_idle();
    send(1'b0, 1'b1, 1'b0, SMALL_VC, random_data(), 1'b1);
    expected_truncs.push_back(SMALL_VC);
    expected_counts[REASON_NO_CREDIT] = 1;
    expected_counts[CNT_IN_FLITS] = 3;
    expected_counts[CNT_IN_PACKETS] = 1;
    wait_idle();
    release_enable = 1'b1;
    end_test("no credit");
  endtask

  task automatic test_timeout();
    begin_test();
    cfg_global.input_timeout = TIMEOUT_W'(20);
    terminal_packet(vc_t'(0), 1, 3, -1, 1'b0, 1, 1'b0);
    repeat (40) @(posedge clk);
    expected_truncs.push_back(vc_t'(0));
    send(1'b0, 1'b0, 1'b0, vc_t'(0), random_data());
    send(1'b0, 1'b1, 1'b0, vc_t'(0), random_data());
    terminal_packet(vc_t'(0), 2, 2, 1, 1'b0, 2, 1'b0);
    wait_idle();

    // No timeout while the partner holds no credit for the VC
    release_enable = 1'b0;
    terminal_packet(SMALL_VC, 2, 4, -1, 1'b0, 2, 1'b0);
    wait_idle();
    repeat (40) @(posedge clk);
    if (truncated.size() != 1) begin
      fail("input timeout with no credit held by the partner");
    end
    release_enable = 1'b1;
    expected_truncs.push_back(SMALL_VC);
    expected_counts[REASON_INPUT_TIMEOUT] = 2;
    expected_counts[CNT_IN_FLITS] = 7;
    expected_counts[CNT_IN_PACKETS] = 3;
    wait_idle();
    cfg_global.input_timeout = TIMEOUT_W'(0);
    end_test("input timeout");
  endtask

  task automatic test_link_down();
    begin_test();
    terminal_packet(vc_t'(0), 2, 3, -1, 1'b0, 2, 1'b0);
    terminal_packet(SMALL_VC, 1, 3, -1, 1'b0, 1, 1'b0);
    wait_idle();
    @(negedge clk);
    link_up = 1'b0;
    repeat (5) @(negedge clk);
    link_up = 1'b1;
    expected_truncs.push_back(vc_t'(0));
    expected_truncs.push_back(SMALL_VC);
    expected_counts[REASON_LINK_DOWN] = 2;
    expected_counts[CNT_IN_FLITS] = 3;
    expected_counts[CNT_IN_PACKETS] = 2;
    repeat (IBUF_DEPTH + 20) @(posedge clk);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != int'(cfg_port.allotment[v])) begin
        fail($sformatf(
             "VC %0d holds %0d credits after the link came back, allotment %0d",
             v,
             credits[v],
             cfg_port.allotment[v]
             ));
      end
    end
    end_test("link down");
  endtask

  // Random headers through the whole routing function, one-flit packets
  task automatic test_random_routes();
    int widths[3][3] = '{'{4, 5, 10}, '{2, 2, 4}, '{1, 3, 6}};
    begin_test();
    for (int phase = 0; phase < 3; phase++) begin
      wait_idle();
      cfg_global.terminal_width = 3'(widths[phase][0]);
      cfg_global.router_width = 3'(widths[phase][1]);
      cfg_global.group_width = 4'(widths[phase][2]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        cfg_global.port_role[p]  = 2'($urandom_range(0, 3));
        cfg_global.port_valid[p] = ($urandom_range(0, 9) != 0);
      end
      cfg_global.port_role[ARRIVAL_PORT] = (phase == 0) ? ROLE_TERMINAL :
          port_role_e'($urandom_range(1, 3));
      for (int bank = 0; bank < 2; bank++) begin
        for (int g = 0; g < 16 && g < GROUP_TABLE_DEPTH; g++) begin
          write_table(1'b0, g, group_entry(
                      $urandom_range(
                          0, 9
                      ) != 0,
                      ($urandom_range(
                          0, 9
                      ) == 0) ? $urandom_range(
                          0, 63
                      ) : $urandom_range(
                          1, (NUM_PORTS < 8) ? NUM_PORTS : 8
                      ),
                      ($urandom_range(
                          0, 15
                      ) == 0) ? $urandom_range(
                          0, 63
                      ) : $urandom_range(
                          0, NUM_PORTS - 1)
                      ));
        end
        for (int r = 0; r < INGROUP_TABLE_DEPTH; r++) begin
          write_table(1'b1, r, ((($urandom_range(0, 7) != 0) ? 1 : 0) << 6) | (($urandom_range(0, 15
                      ) == 0) ? $urandom_range(0, 63) : $urandom_range(0, NUM_PORTS - 1)));
        end
        swap_banks();
      end

      for (int i = 0; i < RANDOM_PACKETS / 3; i++) begin
        logic [FLIT_W-1:0] data;
        header_t header;
        vc_t vc;
        int check;
        int group;
        if (phase == 2 && i == RANDOM_PACKETS / 4) begin
          wait_idle();
          cfg_global.port_role[ARRIVAL_PORT] = ROLE_DISABLED;
        end
        data = random_data();
        header = header_t'(data[HEADER_W-1:0]);
        group = ($urandom_range(0, 2) == 0) ? OWN_GROUP :
            $urandom_range(0, 15) % (1 << widths[phase][2]);
        header.dst = address(
            group,
            ($urandom_range(
                0, 2
            ) == 0) ? OWN_ROUTER : $urandom_range(
                0, (1 << widths[phase][1]) - 1
            ),
            $urandom_range(
                0, (1 << widths[phase][0]) - 1) % (NUM_PORTS + 2)
        );
        header.length = LEN_W'(1);
        header.inter_group =
            GROUP_FIELD_W'(($urandom_range(0, 3) == 0) ? OWN_GROUP : $urandom_range(0, 15));
        if ($urandom_range(0, 15) == 0) begin
          header.length = LEN_W'($urandom_range(0, 63));
        end
        vc = vc_t'($urandom_range(0, NUM_VCS - 1));
        if ($urandom_range(0, 4) != 0) begin
          int level;
          case (cfg_global.port_role[ARRIVAL_PORT])
            ROLE_TERMINAL: level = 0;
            ROLE_GLOBAL: level = $urandom_range(1, 2);
            default: level = $urandom_range(0, 3);
          endcase
          vc = vc_encode(vc_mclass(vc), level_t'(level));
        end
        if ($urandom_range(0, 9) != 0) begin
          header.mclass = vc_mclass(vc);
        end
        data[HEADER_W-1:0] = header;
        send(1'b1, 1'b1, 1'b0, vc, data);
        expected_counts[CNT_IN_FLITS]++;
        check = model_head_check(header, vc);
        if (check != 0) begin
          expected_counts[check-1]++;
        end else begin
          route_t route;
          route = model_route(header, vc);
          if (route.drop) begin
            expected_counts[route.reason]++;
          end else begin
            logic short_packet;
            short_packet = (header.length > 1);
            expected_counts[CNT_IN_PACKETS]++;
            if (short_packet) begin
              expected_counts[REASON_SHORT_PACKET]++;
            end
            expect_write(1'b1, 1'b1, short_packet, vc, route.port, route.vc, data);
          end
        end
      end
    end
    $display("random routes: %0d written, outcome counts %p", expected_writes.size(),
             expected_counts);
    end_test("random routes");
  endtask

  // Credits must come back to every allotment once traffic stops
  task automatic test_credit_balance();
    begin_test();
    for (int i = 0; i < 400; i++) begin
      vc_t vc;
      int  length;
      vc = vc_encode(1'($urandom_range(0, 1)), '0);
      length = $urandom_range(1, 6);
      for (int f = 0; f < length; f++) begin
        logic [FLIT_W-1:0] data;
        data = (f == 0) ? head_data(address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT)), length,
                                    vc_mclass(vc)) : random_data();
        send(f == 0, f == length - 1, 1'b0, vc, data);
        expect_write(f == 0, f == length - 1, 1'b0, vc, TERMINAL_PORT, vc_encode(vc_mclass(vc), '0),
                     data);
        expected_counts[CNT_IN_FLITS]++;
      end
      expected_counts[CNT_IN_PACKETS]++;
      if ($urandom_range(0, 3) == 0) begin
        release_enable = !release_enable;
      end
    end
    while (send_queue.size() > 0) begin
      @(posedge clk);
      if ($urandom_range(0, 20) == 0) begin
        release_enable = !release_enable;
      end
    end
    release_enable = 1'b1;
    wait_idle();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != int'(cfg_port.allotment[v])) begin
        fail($sformatf(
             "VC %0d holds %0d credits after traffic, allotment %0d",
             v,
             credits[v],
             cfg_port.allotment[v]
             ));
      end
    end
    end_test("credit balance");
  endtask

  // Shared pool rule at rest: a VC reserved above its allotment reaches the
  // allotment, and the others share what the reservations leave.
  task automatic check_shared_split(input string name, input int reserved_vcs);
    int reserved_claim;
    int shared_allotment;
    int shared_credits;
    reserved_claim   = 0;
    shared_allotment = 0;
    shared_credits   = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (v < reserved_vcs) begin
        reserved_claim += int'(cfg_port.reservation[v]);
        if (credits[v] != int'(cfg_port.allotment[v])) begin
          fail($sformatf(
               "%s: reserved VC %0d holds %0d credits, allotment %0d",
               name,
               v,
               credits[v],
               cfg_port.allotment[v]
               ));
        end
      end else begin
        shared_allotment += int'(cfg_port.allotment[v]);
        shared_credits += credits[v];
      end
    end
    if (shared_credits != ((shared_allotment < IBUF_DEPTH - reserved_claim) ?
                           shared_allotment : IBUF_DEPTH - reserved_claim)) begin
      fail($sformatf(
           "%s: shared VCs hold %0d credits, allotments %0d, room %0d",
           name,
           shared_credits,
           shared_allotment,
           IBUF_DEPTH - reserved_claim
           ));
    end
  endtask

  task automatic fill_buffer();
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int i = 0; i < credits[v]; i++) begin
        logic [FLIT_W-1:0] data;
        data =
            head_data(address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT)), 1, vc_mclass(vc_t'(v)));
        send(1'b1, 1'b1, 1'b0, vc_t'(v), data);
        expect_write(1'b1, 1'b1, 1'b0, vc_t'(v), TERMINAL_PORT, vc_t'(v), data);
        expected_counts[CNT_IN_FLITS]++;
        expected_counts[CNT_IN_PACKETS]++;
      end
    end
  endtask

  task automatic test_credit_rules();
    begin_test();
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_LOCAL;
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_port.allotment[v]   = ALLOT_W'(ALLOTMENT_RESET);
      cfg_port.reservation[v] = '0;
    end
    cfg_port.reservation[0] = ALLOT_W'(IBUF_DEPTH * 3 / 8 + 1);
    @(negedge clk);
    link_up = 1'b0;
    repeat (3) @(negedge clk);
    link_up = 1'b1;
    repeat (IBUF_DEPTH + 40) @(posedge clk);
    check_shared_split("one VC reserved", 1);

    // Raise a reservation with the buffer full of held flits
    release_enable = 1'b0;
    fill_buffer();
    wait_idle();
    cfg_port.reservation[1] = ALLOT_W'(IBUF_DEPTH / 4 + 1);
    repeat (20) @(posedge clk);
    fill_buffer();
    wait_idle();
    release_enable = 1'b1;
    wait_idle();
    repeat (IBUF_DEPTH + 40) @(posedge clk);
    check_shared_split("two VCs reserved", 2);
    end_test("credit rules");
  endtask

  // Reservations rewritten under traffic; the checker holds every grant to
  // the rule
  task automatic test_credit_stress();
    begin_test();
    for (int i = 0; i < 3000; i++) begin
      vc_t vc;
      logic [FLIT_W-1:0] data;
      vc   = vc_t'($urandom_range(0, NUM_VCS - 1));
      data = head_data(address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT)), 1, vc_mclass(vc));
      send(1'b1, 1'b1, 1'b0, vc, data);
      expect_write(1'b1, 1'b1, 1'b0, vc, TERMINAL_PORT, vc, data);
      expected_counts[CNT_IN_FLITS]++;
      expected_counts[CNT_IN_PACKETS]++;
    end
    while (send_queue.size() > 0) begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) begin
        release_enable = !release_enable;
      end
      if ($urandom_range(0, 19) == 0) begin
        cfg_port.reservation[$urandom_range(0, NUM_VCS-1)] =
            ALLOT_W'($urandom_range(0, IBUF_DEPTH / 2));
      end
    end
    release_enable = 1'b1;
    end_test("credit stress");
  endtask

  // A reservation raised just as a shared VC frees a slot must hold that
  // VC's credit back, whatever the cycle of the release
  task automatic test_reservation_raise();
    int  allotment_sum;
    vc_t vc_free;
    vc_t vc_raised;
    allotment_sum = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      allotment_sum += int'(cfg_port.allotment[v]);
    end
    if (allotment_sum >= IBUF_DEPTH) begin
      return;
    end
    vc_free   = vc_t'(0);
    vc_raised = vc_t'(1);
    begin_test();
    for (int offset = 0; offset < 4; offset++) begin
      logic [FLIT_W-1:0] data;
      release_enable = 1'b0;
      data = head_data(address(OWN_GROUP, OWN_ROUTER, int'(TERMINAL_PORT)), 1, 1'b0);
      send(1'b1, 1'b1, 1'b0, vc_free, data);
      expect_write(1'b1, 1'b1, 1'b0, vc_free, TERMINAL_PORT, vc_free, data);
      expected_counts[CNT_IN_FLITS]++;
      expected_counts[CNT_IN_PACKETS]++;
      wait_idle();
      @(negedge clk);
      cfg_port.reservation[vc_raised] = ALLOT_W'(int'(cfg_port.allotment[vc_raised]) +
                                                 IBUF_DEPTH - allotment_sum + 1);
      repeat (offset) @(negedge clk);
      release_enable = 1'b1;
      @(negedge clk);
      release_enable = 1'b0;
      repeat (30) @(posedge clk);
      if (credits[vc_free] != int'(cfg_port.allotment[vc_free]) - 1) begin
        fail($sformatf(
             "release %0d cycles after the raise: VC %0d holds %0d credits",
             offset,
             vc_free,
             credits[vc_free]
             ));
      end
      @(negedge clk);
      cfg_port.reservation[vc_raised] = '0;
      release_enable = 1'b1;
      repeat (30) @(posedge clk);
    end
    end_test("reservation raise");
  endtask

  // Reset in mid-traffic, then a packet in the first cycles after it
  task automatic test_reset();
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_port.reservation[v] = ALLOT_W'(RESERVATION_RESET);
    end
    for (int i = 0; i < 20; i++) begin
      terminal_packet(vc_t'(0), 3, 3, 2, 1'b0, 0, 1'b0);
    end
    repeat (25) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b0;
    link_up = 1'b0;
    send_queue.delete();
    release_queue.delete();
    @(negedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    link_up = 1'b1;
    begin_test();
    terminal_packet(vc_t'(0), 2, 2, 1, 1'b0, 2, 1'b0);
    expected_counts[CNT_IN_FLITS]   = 2;
    expected_counts[CNT_IN_PACKETS] = 1;
    wait_idle();
    repeat (IBUF_DEPTH) @(posedge clk);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != int'(cfg_port.allotment[v])) begin
        fail($sformatf(
             "VC %0d holds %0d credits after reset, allotment %0d",
             v,
             credits[v],
             cfg_port.allotment[v]
             ));
      end
    end
    end_test("reset under traffic");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    configure();
    link_up = 1'b0;
    rx_valid = 1'b0;
    rx_head = 1'b0;
    rx_tail = 1'b0;
    rx_poison = 1'b0;
    rx_vc = '0;
    rx_data = '0;
    release_vc = '0;
    counter_select = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      credits[v] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    link_up = 1'b1;

    test_credit_start();
    test_good_packets();
    test_framing();
    test_routing_drops();
    test_no_credit();
    test_timeout();
    test_link_down();
    test_random_routes();
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_TERMINAL;
    cfg_global.port_role[TERMINAL_PORT] = ROLE_TERMINAL;
    cfg_global.port_valid = '1;
    cfg_global.terminal_width = 3'd4;
    cfg_global.router_width = 3'd5;
    cfg_global.group_width = 4'd10;
    test_credit_balance();
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_port.reservation[v] = '0;
    end
    cfg_global.port_role[ARRIVAL_PORT] = ROLE_LOCAL;
    test_reservation_raise();
    test_credit_rules();
    test_credit_stress();
    test_reset();

    if (errors == 0) begin
      $display("TEST front SEED %0d PASS", seed);
    end else begin
      $display("TEST front SEED %0d FAIL (%0d errors)", seed, errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST front FAIL: time-out");
    $finish;
  end

endmodule
