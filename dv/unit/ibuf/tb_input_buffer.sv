// Input buffer and row-bus arbiter against per-list reference packets
module tb_input_buffer;
  import klv_pkg::*;

  localparam int RANDOM_CYCLES = 40000;
  localparam int DRAIN_TIMEOUT = 20000;
  localparam int MAX_CYCLES = 200000;
  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;
  localparam int TYPICAL_LENGTH = 8;
  localparam int BURST_LENGTHS[4] = '{1, 2, 8, MAX_PKT_LEN};

  // A packet as the front wrote it
  class packet_c;
    int        id;
    vc_t       vc;
    sclass_t   sclass;
    port_t     out_port;
    vc_t       out_vc;
    int        length;
    bit        truncated;
    int_flit_t flits     [$];
  endclass

  logic                                    clk;
  logic                                    rst_n;

  logic                                    front_buffer_valid;
  int_flit_t                               front_buffer_flit;
  logic                                    front_buffer_trunc_valid;
  vc_t                                     front_buffer_trunc_vc;
  logic      [   NUM_VCS-1:0]              buffer_front_release;
  logic      [ TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit;
  logic      [ TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked;
  logic                                    input_rowbus_valid;
  int_flit_t                               input_rowbus_flit;

  logic      [ NUM_LISTS-1:0]              buffer_arbiter_list_valid;
  logic      [ NUM_LISTS-1:0]              buffer_arbiter_list_tail;
  logic                                    buffer_arbiter_bypass_valid;
  int_flit_t                               buffer_arbiter_bypass_flit;
  logic      [ TILE_COLS-1:0][NUM_VCS-1:0] buffer_arbiter_error_tail;
  logic                                    buffer_arbiter_read_valid;
  int_flit_t                               buffer_arbiter_read_flit;
  logic                                    arbiter_buffer_pop;
  logic      [    LIST_W-1:0]              arbiter_buffer_pop_list;
  logic                                    arbiter_buffer_bypass;
  logic buffer_arbiter_early_valid;
  logic [LIST_W-1:0] buffer_arbiter_early_list;
  logic arbiter_buffer_early_valid;
  logic [LIST_W-1:0] arbiter_buffer_early_list;

  klv_input_buffer u_input_buffer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (1'b0),
      .front_buffer_valid         (front_buffer_valid),
      .front_buffer_flit          (front_buffer_flit),
      .front_buffer_trunc_valid   (front_buffer_trunc_valid),
      .front_buffer_trunc_vc      (front_buffer_trunc_vc),
      .buffer_front_release       (buffer_front_release),
      .buffer_arbiter_list_valid  (buffer_arbiter_list_valid),
      .buffer_arbiter_list_tail   (buffer_arbiter_list_tail),
      .buffer_arbiter_bypass_valid(buffer_arbiter_bypass_valid),
      .buffer_arbiter_bypass_flit (buffer_arbiter_bypass_flit),
      .buffer_arbiter_error_tail  (buffer_arbiter_error_tail),
      .buffer_arbiter_read_valid  (buffer_arbiter_read_valid),
      .buffer_arbiter_read_flit   (buffer_arbiter_read_flit),
      .arbiter_buffer_pop         (arbiter_buffer_pop),
      .arbiter_buffer_pop_list    (arbiter_buffer_pop_list),
      .arbiter_buffer_bypass      (arbiter_buffer_bypass),
      .buffer_arbiter_early_valid (buffer_arbiter_early_valid),
      .buffer_arbiter_early_list  (buffer_arbiter_early_list),
      .arbiter_buffer_early_valid (arbiter_buffer_early_valid),
      .arbiter_buffer_early_list  (arbiter_buffer_early_list)
  );

  logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] class_weight;
  logic [AGE_W-1:0] age_threshold;

  for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_weight
    assign class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
  end
  assign age_threshold = AGE_W'(AGE_THRESHOLD_RESET);

  klv_rowbus_arbiter u_rowbus_arbiter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (1'b0),
      .buffer_arbiter_list_valid  (buffer_arbiter_list_valid),
      .buffer_arbiter_list_tail   (buffer_arbiter_list_tail),
      .buffer_arbiter_bypass_valid(buffer_arbiter_bypass_valid),
      .buffer_arbiter_bypass_flit (buffer_arbiter_bypass_flit),
      .buffer_arbiter_error_tail  (buffer_arbiter_error_tail),
      .buffer_arbiter_read_valid  (buffer_arbiter_read_valid),
      .buffer_arbiter_read_flit   (buffer_arbiter_read_flit),
      .arbiter_buffer_pop         (arbiter_buffer_pop),
      .arbiter_buffer_pop_list    (arbiter_buffer_pop_list),
      .arbiter_buffer_bypass      (arbiter_buffer_bypass),
      .buffer_arbiter_early_valid (buffer_arbiter_early_valid),
      .buffer_arbiter_early_list  (buffer_arbiter_early_list),
      .arbiter_buffer_early_valid (arbiter_buffer_early_valid),
      .arbiter_buffer_early_list  (arbiter_buffer_early_list),
      .cfg_class_weight           (class_weight),
      .cfg_age_threshold          (age_threshold),
      .age_clock                  ('0),
      .rowbuf_input_credit        (rowbuf_input_credit),
      .rowbuf_input_blocked       (rowbuf_input_blocked),
      .input_rowbus_valid         (input_rowbus_valid),
      .input_rowbus_flit          (input_rowbus_flit),
      .input_rowbus_stamp         ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference state
  packet_c list_model             [ NUM_LISTS] [      $];
  packet_c front_open             [   NUM_VCS];
  packet_c rowbus_open            [NUM_INPUT_PAIRS];
  int      rowbus_seen            [NUM_INPUT_PAIRS];
  int      held;
  int      written                [   NUM_VCS];
  int      released               [   NUM_VCS];
  int      next_id;
  int      errors;
  int      cycle;
  int      rowbus_flits;
  int      packets_done;
  int      marked_tails;
  int      error_tails;
  int      read_cycle_truncations;

  // Row buffer model
  int      rowbuf_arrival         [ TILE_COLS] [NUM_VCS] [$];
  int      rowbuf_count           [ TILE_COLS] [NUM_VCS];
  int      drain_pointer          [ TILE_COLS];
  bit      rowbuf_stalled         [ TILE_COLS] [NUM_VCS];
  bit      drain_enable;
  int      drain_percent;
  int      drain_delay;
  bit      blocked_random;

  // Front model knobs
  int      write_percent;
  int      trunc_per_mille;
  int      vc_limit;
  int      column_limit;
  bit      writes_enable;

  // Coverage of a truncation in the cycle that reads the packet's last flit
  always @(posedge clk) begin
    if (rst_n && front_buffer_trunc_valid && arbiter_buffer_pop
        && (arbiter_buffer_pop_list == u_input_buffer.mark_list)
        && (u_input_buffer.list_head_q[u_input_buffer.mark_list]
            == u_input_buffer.list_tail_q[u_input_buffer.mark_list])) begin
      read_cycle_truncations++;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Lists are {column, VC, class} and pairs {column, VC}
  function automatic int list_of(port_t port, vc_t vc, sclass_t sclass);
    return (int'(port) % TILE_COLS) * NUM_VCS * NUM_SCLASSES + int'(vc) * NUM_SCLASSES
        + int'(sclass);
  endfunction

  function automatic int pair_of(port_t port, vc_t vc);
    return (int'(port) % TILE_COLS) * NUM_VCS + int'(vc);
  endfunction

  function automatic packet_c new_packet(vc_t vc, sclass_t sclass, int length, port_t out_port);
    packet_c packet;
    packet = new();
    packet.id = next_id++;
    packet.vc = vc;
    packet.sclass = sclass;
    packet.length = length;
    packet.out_port = out_port;
    packet.out_vc = vc_t'($urandom_range(NUM_VCS - 1));
    packet.truncated = 1'b0;
    return packet;
  endfunction

  function automatic int_flit_t make_flit(packet_c packet);
    int_flit_t flit;
    int index;
    index = packet.flits.size();
    for (int word = 0; word < FLIT_W / 32; word++) begin
      flit.data[word*32+:32] = $urandom();
    end
    flit.data[31:0] = packet.id;
    flit.data[47:32] = 16'(index);
    flit.head = (index == 0);
    flit.tail = (index == packet.length - 1);
    flit.poison = flit.tail && ($urandom_range(9) == 0);
    flit.vc = packet.vc;
    flit.out_vc = packet.out_vc;
    flit.out_port = packet.out_port;
    flit.sclass = packet.sclass;
    return flit;
  endfunction

  // Front drive, set after a negedge and taken at the next posedge
  task automatic write_next_flit(packet_c packet);
    int_flit_t flit;
    flit = make_flit(packet);
    if (flit.head) begin
      list_model[list_of(packet.out_port, packet.vc, packet.sclass)].push_back(packet);
      front_open[packet.vc] = packet;
    end
    packet.flits.push_back(flit);
    if (flit.tail) begin
      front_open[packet.vc] = null;
    end
    front_buffer_valid = 1'b1;
    front_buffer_flit  = flit;
    held++;
    written[packet.vc]++;
  endtask

  task automatic truncate(vc_t vc);
    front_open[vc].truncated = 1'b1;
    front_open[vc] = null;
    front_buffer_trunc_valid = 1'b1;
    front_buffer_trunc_vc = vc;
  endtask

  function automatic port_t random_port();
    port_t port;
    port = port_t'($urandom_range(NUM_PORTS - 1));
    port[COL_W-1:0] = COL_W'($urandom_range(column_limit - 1));
    return port;
  endfunction

  // Random front traffic for one cycle
  task automatic random_front();
    vc_t vc;
    if (!writes_enable) begin
      return;
    end

    vc = vc_t'($urandom_range(vc_limit - 1));
    if (front_open[vc] != null && $urandom_range(999) < trunc_per_mille) begin
      truncate(vc);
    end

    if (held < IBUF_DEPTH && $urandom_range(99) < write_percent) begin
      vc = vc_t'($urandom_range(vc_limit - 1));
      if (front_open[vc] == null) begin
        write_next_flit(new_packet(
                        vc,
                        sclass_t'($urandom_range(
                            NUM_SCLASSES - 1
                        )),
                        ($urandom_range(
                            3
                        ) == 0) ? $urandom_range(
                            1, MAX_PKT_LEN
                        ) : $urandom_range(
                            1, TYPICAL_LENGTH
                        ),
                        random_port()
                        ));
      end else begin
        write_next_flit(front_open[vc]);
      end
    end
  endtask

  // Row bus monitor
  task automatic check_rowbus();
    int_flit_t flit;
    int_flit_t expected;
    packet_c packet;
    vc_t vc;
    int pair;
    int list;
    int seen;
    int column;
    int shared_sum;
    int total;

    if (!input_rowbus_valid) begin
      return;
    end

    flit = input_rowbus_flit;
    vc   = flit.vc;
    pair = pair_of(flit.out_port, vc);
    list = list_of(flit.out_port, vc, flit.sclass);
    rowbus_flits++;

    // Packets of one (column, VC) are contiguous, and each list is FIFO
    if (rowbus_open[pair] == null) begin
      if (!flit.head) begin
        fail($sformatf("pair %0d flit without a head on the row bus", pair));
        return;
      end
      if (list_model[list].size() == 0) begin
        fail($sformatf("list %0d head with no packet queued", list));
        return;
      end
      rowbus_open[pair] = list_model[list].pop_front();
      rowbus_seen[pair] = 0;
    end

    packet = rowbus_open[pair];
    seen   = rowbus_seen[pair];
    rowbus_seen[pair]++;

    if (seen < packet.flits.size()) begin
      expected = packet.flits[seen];
      if (packet.truncated && seen == packet.flits.size() - 1 && flit.tail && !expected.tail) begin
        expected.tail   = 1'b1;
        expected.poison = 1'b1;
        marked_tails++;
      end
      if (flit !== expected) begin
        fail($sformatf(
             "VC %0d packet %0d flit %0d: got h%0b t%0b p%0b port %0d id %0d/%0d",
             vc,
             packet.id,
             seen,
             flit.head,
             flit.tail,
             flit.poison,
             flit.out_port,
             flit.data[31:0],
             flit.data[47:32]
             ));
      end
    end else if (packet.truncated && seen == packet.flits.size()) begin
      expected = '0;
      expected.tail = 1'b1;
      expected.poison = 1'b1;
      expected.vc = vc;
      expected.out_vc = packet.out_vc;
      expected.out_port = packet.out_port;
      expected.sclass = packet.sclass;
      error_tails++;
      if (flit !== expected) begin
        fail($sformatf("VC %0d packet %0d: bad error tail", vc, packet.id));
      end
    end else begin
      fail($sformatf("VC %0d packet %0d flit %0d sent before it was written", vc, packet.id, seen));
    end

    if (flit.tail) begin
      rowbus_open[pair] = null;
      packets_done++;
    end

    // Row buffer arrival and the sharing rule
    column = int'(flit.out_port[COL_W-1:0]);
    rowbuf_arrival[column][vc].push_back(cycle);
    rowbuf_count[column][vc]++;
    total = 0;
    shared_sum = 0;
    for (int other = 0; other < NUM_VCS; other++) begin
      total += rowbuf_count[column][other];
      if (rowbuf_count[column][other] > 1) begin
        shared_sum += rowbuf_count[column][other] - 1;
      end
    end
    if (total > RBUF_DEPTH || shared_sum > SHARED_SLOTS) begin
      fail($sformatf("row buffer %0d holds %0d flits, %0d shared", column, total, shared_sum));
    end
  endtask

  // Row buffers drain one flit per tile per cycle and return its credit
  task automatic drain_rowbufs();
    rowbuf_input_credit = '0;
    if (!drain_enable) begin
      return;
    end
    for (int column = 0; column < TILE_COLS; column++) begin
      if ($urandom_range(99) < drain_percent) begin
        for (int step = 0; step < NUM_VCS; step++) begin
          int vc;
          vc = (drain_pointer[column] + step) % NUM_VCS;
          if (rowbuf_arrival[column][vc].size() != 0 && !rowbuf_stalled[column][vc]
              && rowbuf_arrival[column][vc][0] + drain_delay <= cycle) begin
            void'(rowbuf_arrival[column][vc].pop_front());
            rowbuf_count[column][vc]--;
            rowbuf_input_credit[column][vc] = 1'b1;
            drain_pointer[column] = (vc + 1) % NUM_VCS;
            break;
          end
        end
      end
    end
  endtask

  task automatic update_blocked();
    if (!blocked_random) begin
      return;
    end
    for (int column = 0; column < TILE_COLS; column++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if ($urandom_range(31) == 0) begin
          rowbuf_input_blocked[column][vc] = !rowbuf_input_blocked[column][vc];
        end
      end
    end
  endtask

  // One cycle: observe last edge's outputs, then drive the next edge
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      fail("testbench watchdog expired");
      $display("FAIL tb_input_buffer: %0d errors", errors);
      $finish;
    end
    check_rowbus();
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (buffer_front_release[vc]) begin
        held--;
        released[vc]++;
      end
    end
    front_buffer_valid = 1'b0;
    front_buffer_trunc_valid = 1'b0;
    drain_rowbufs();
    update_blocked();
  endtask

  function automatic int queued_packets();
    int count;
    count = 0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      count += list_model[list].size();
    end
    for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin
      if (rowbus_open[pair] != null) begin
        count++;
      end
    end
    return count;
  endfunction

  // Finish open packets and wait until everything left the buffer
  task automatic drain_all(string phase);
    int waited;
    writes_enable = 1'b0;
    drain_enable  = 1'b1;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      while (front_open[vc] != null) begin
        tick();
        if (held < IBUF_DEPTH) begin
          write_next_flit(front_open[vc]);
        end
      end
    end
    waited = 0;
    while ((queued_packets() != 0 || held != 0) && waited < DRAIN_TIMEOUT) begin
      tick();
      waited++;
    end
    if (waited >= DRAIN_TIMEOUT) begin
      fail($sformatf("%s: %0d packets and %0d flits never left", phase, queued_packets(), held));
    end
    repeat (4) tick();
  endtask

  // Zero load: a head written into an empty buffer is on the row bus one
  // edge later, and a packet written back to back streams through
  task automatic test_zero_load();
    packet_c packet;
    drain_delay = 0;
    tick();
    packet = new_packet(vc_t'(0), sclass_t'(1), 1, random_port());
    write_next_flit(packet);
    tick();
    if (!input_rowbus_valid || !input_rowbus_flit.head) begin
      fail("zero load: single-flit packet not on the row bus one edge after its write");
    end

    packet = new_packet(vc_t'(NUM_VCS - 1), sclass_t'(2), 5, random_port());
    for (int index = 0; index < 5; index++) begin
      write_next_flit(packet);
      tick();
      if (!input_rowbus_valid) begin
        fail($sformatf("zero load: flit %0d not bypassed", index));
      end
    end
    drain_all("zero load");
  endtask

  // Truncation of a packet whose last flit still waits in the buffer
  task automatic test_trunc_marked();
    packet_c packet;
    port_t port;
    int count_before;
    port = random_port();
    drain_enable = 1'b0;
    rowbuf_input_blocked = '1;
    packet = new_packet(vc_t'(0), sclass_t'(3), 8, port);
    count_before = marked_tails;
    for (int index = 0; index < ((IBUF_DEPTH < 3) ? IBUF_DEPTH : 3); index++) begin
      tick();
      write_next_flit(packet);
    end
    repeat (4) tick();
    truncate(vc_t'(0));
    repeat (2) tick();
    rowbuf_input_blocked = '0;
    drain_all("marked truncation");
    if (marked_tails != count_before + 1) begin
      fail("marked truncation: last queued flit did not come out as an error tail");
    end
  endtask

  // Truncation after every written flit left, and a new head in the same cycle
  task automatic test_trunc_error_tail();
    packet_c packet;
    int count_before;
    count_before = error_tails;
    drain_enable = 1'b1;
    drain_delay = 0;
    drain_percent = 100;
    packet = new_packet(vc_t'(NUM_VCS - 1), sclass_t'(0), 6, random_port());
    for (int index = 0; index < 2; index++) begin
      tick();
      write_next_flit(packet);
    end
    repeat (6) tick();
    truncate(vc_t'(NUM_VCS - 1));
    write_next_flit(new_packet(vc_t'(NUM_VCS - 1), sclass_t'(0), 3, random_port()));
    drain_all("error-tail truncation");
    if (error_tails != count_before + 1) begin
      fail("error-tail truncation: no synthesized error tail");
    end
  endtask

  // Fill the buffer with credits held back, then release them and count
  // idle row-bus cycles while flits remain
  task automatic test_burst(string name, int vcs, int columns, int length, output int bubbles,
                            output int flits);
    int start;
    int first;
    if (length > IBUF_DEPTH) begin
      length = IBUF_DEPTH;
    end
    drain_enable = 1'b0;
    writes_enable = 1'b0;
    blocked_random = 1'b0;
    rowbuf_input_blocked = '0;
    column_limit = columns;
    while (held + length <= IBUF_DEPTH) begin
      packet_c packet;
      packet = new_packet(vc_t'($urandom_range(vcs - 1)), sclass_t'($urandom_range(3)), length,
                          random_port());
      for (int index = 0; index < length; index++) begin
        tick();
        write_next_flit(packet);
      end
    end
    repeat (4) tick();

    drain_enable = 1'b1;
    drain_percent = 100;
    drain_delay = 0;
    start = rowbus_flits;
    first = -1;
    bubbles = 0;
    while (held != 0) begin
      tick();
      if (input_rowbus_valid && first < 0) begin
        first = cycle;
      end else if (!input_rowbus_valid && first >= 0) begin
        bubbles++;
      end
    end
    repeat (2) tick();
    flits = rowbus_flits - start;
    $display("burst %s: %0d flits, %0d idle row-bus cycles", name, flits, bubbles);
    drain_all(name);
  endtask

  // Packets queued for one stalled (column, VC) never hold back the others.
  // The stalled pair returns no credit and is blocked, as a row buffer marks
  // a VC that cannot move. One flit per cycle goes in, the stalled pair's
  // packets alternate with packets for the free pairs, and every free packet
  // must be out a few cycles after its last flit was written.
  task automatic test_stalled_pair(string name, int stall_column, vc_t stall_vc, vc_t free_vc,
                                   bit free_other_columns, int length);
    packet_c stalled[$];
    packet_c free[$];
    int      last_write;
    int      waited;
    drain_enable = 1'b1;
    drain_percent = 100;
    drain_delay = 0;
    writes_enable = 1'b0;
    blocked_random = 1'b0;
    rowbuf_input_blocked = '0;
    rowbuf_stalled[stall_column][stall_vc] = 1'b1;
    rowbuf_input_blocked[stall_column][stall_vc] = 1'b1;
    for (int round = 0; round < 12; round++) begin
      packet_c packet;
      port_t port;
      port = random_port();
      port[COL_W-1:0] = COL_W'(stall_column);
      packet = new_packet(stall_vc, sclass_t'($urandom_range(3)), length, port);
      stalled.push_back(packet);
      for (int index = 0; index < length; index++) begin
        tick();
        write_next_flit(packet);
      end
      port = random_port();
      if (free_other_columns) begin
        port[COL_W-1:0] = COL_W'((stall_column + 1 + (round % (TILE_COLS - 1))) % TILE_COLS);
      end else begin
        port[COL_W-1:0] = COL_W'(stall_column);
      end
      packet = new_packet(free_vc, sclass_t'($urandom_range(3)), length, port);
      free.push_back(packet);
      for (int index = 0; index < length; index++) begin
        tick();
        write_next_flit(packet);
      end
    end
    last_write = cycle;
    waited = 0;
    while (waited < 8) begin
      tick();
      waited++;
    end
    for (int index = 0; index < free.size(); index++) begin
      if (list_model[list_of(free[index].out_port, free[index].vc, free[index].sclass)].size() != 0
          || rowbus_open[pair_of(free[index].out_port, free[index].vc)] != null) begin
        fail($sformatf("%s: free packets still queued %0d cycles after the last write", name,
                       cycle - last_write));
        break;
      end
    end
    $display("%s: %0d free packets out within %0d cycles of the last write", name, free.size(),
             cycle - last_write);
    rowbuf_stalled[stall_column][stall_vc] = 1'b0;
    rowbuf_input_blocked = '0;
    drain_all(name);
  endtask

  // Everything random
  task automatic test_random();
    writes_enable = 1'b1;
    drain_enable = 1'b1;
    blocked_random = 1'b1;
    column_limit = TILE_COLS;
    vc_limit = NUM_VCS;
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      if (step % 5000 == 0) begin
        write_percent = 30 + $urandom_range(70);
        drain_percent = 20 + $urandom_range(80);
        drain_delay = $urandom_range(6);
        trunc_per_mille = $urandom_range(20);
      end
      tick();
      random_front();
    end
    blocked_random = 1'b0;
    rowbuf_input_blocked = '0;
    drain_all("random");
  endtask

  initial begin
    int bubbles;
    int flits;

    errors = 0;
    cycle = 0;
    read_cycle_truncations = 0;
    held = 0;
    next_id = 1;
    rowbus_flits = 0;
    packets_done = 0;
    marked_tails = 0;
    error_tails = 0;
    drain_enable = 1'b1;
    drain_percent = 100;
    drain_delay = 2;
    blocked_random = 1'b0;
    write_percent = 50;
    trunc_per_mille = 0;
    vc_limit = NUM_VCS;
    column_limit = TILE_COLS;
    writes_enable = 1'b0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      written[vc]  = 0;
      released[vc] = 0;
    end
    for (int column = 0; column < TILE_COLS; column++) begin
      drain_pointer[column] = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        rowbuf_count[column][vc] = 0;
        rowbuf_stalled[column][vc] = 1'b0;
      end
    end

    front_buffer_valid = 1'b0;
    front_buffer_flit = '0;
    front_buffer_trunc_valid = 1'b0;
    front_buffer_trunc_vc = '0;
    rowbuf_input_credit = '0;
    rowbuf_input_blocked = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_zero_load();
    test_trunc_marked();
    test_trunc_error_tail();

    foreach (BURST_LENGTHS[index]) begin
      test_burst($sformatf("one VC, one column, %0d-flit packets", BURST_LENGTHS[index]), 1, 1,
                 BURST_LENGTHS[index], bubbles, flits);
`ifndef KLV_SMALL
      if (bubbles != 0) begin
        fail($sformatf("burst of %0d-flit packets on one VC and column has idle row-bus cycles",
                       BURST_LENGTHS[index]));
      end
`endif
    end
    test_burst("all VCs, all columns", NUM_VCS, TILE_COLS, 5, bubbles, flits);
`ifndef KLV_SMALL
    if (bubbles != 0) begin
      fail("burst over all VCs and columns has idle row-bus cycles");
    end
`endif

`ifndef KLV_SMALL
    test_stalled_pair("column queues", 0, vc_t'(0), vc_t'(0), 1'b1, TYPICAL_LENGTH);
    test_stalled_pair("pair per VC", 3, vc_t'(0), vc_t'(1), 1'b0, TYPICAL_LENGTH);
`endif

    test_random();

    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (written[vc] != released[vc]) begin
        fail($sformatf("VC %0d: %0d flits written, %0d released", vc, written[vc], released[vc]));
      end
    end

    $display("%0d packets, %0d row-bus flits, %0d marked tails, %0d error tails", packets_done,
             rowbus_flits, marked_tails, error_tails);
    $display("%0d truncations in the cycle that read the last flit", read_cycle_truncations);
    if (read_cycle_truncations == 0) begin
      fail("no truncation met the read of its last flit");
    end
    if (errors == 0) begin
      $display("PASS tb_input_buffer");
    end else begin
      $display("FAIL tb_input_buffer: %0d errors", errors);
    end
    $finish;
  end

endmodule
