// Busy ports and port-reset flush count of one input, against the row bus
module tb_input_busy;
  import klv_pkg::*;

  localparam int ROUNDS = 60;
  localparam int MAX_CYCLES = 400000;
  localparam int COUNT_LIMIT = 8;
  localparam int CLOSE_LIMIT = 2000;
  localparam int TYPICAL_LENGTH = 8;

  // A packet as the front wrote it
  class packet_c;
    int      id;
    vc_t     vc;
    sclass_t sclass;
    port_t   out_port;
    vc_t     out_vc;
    int      length;
    int      written;
    bit      clean_tail;
    int      head_cycle;
    bit      head_out;
    bit      done;
  endclass

  logic                                    clk;
  logic                                    rst_n;
  logic                                    fault_input_flush;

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

  logic      [ NUM_PORTS-1:0]              input_busy;
  logic                                    input_quiet;
  flush_event_t                            input_flush;

  klv_input_buffer u_input_buffer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (fault_input_flush),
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
      .fault_input_flush          (fault_input_flush),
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

  klv_input_busy u_input_busy (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_input_flush (fault_input_flush),
      .front_buffer_valid(front_buffer_valid),
      .buffer_read_valid (buffer_arbiter_read_valid),
      .arbiter_bypass    (arbiter_buffer_bypass),
      .front_buffer_flit (front_buffer_flit),
      .buffer_read_flit  (buffer_arbiter_read_flit),
      .input_rowbus_flit (input_rowbus_flit),
      .input_rowbus_valid(input_rowbus_valid),
      .input_busy        (input_busy),
      .input_quiet       (input_quiet),
      .input_flush       (input_flush)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference state. A flit is held from its write until it is on the row bus; the flush
  // discards exactly the flits held when it is counted.
  packet_c packets         [int];
  packet_c front_open      [NUM_VCS];
  bit      rowbus_open     [NUM_INPUT_PAIRS];
  packet_c rowbus_packet   [NUM_INPUT_PAIRS];
  packet_c active          [$];
  int      busy_checks;
  int      held_flits      [NUM_VCS];
  int      held_complete;
  int      occupancy;
  int      next_id;
  int      errors;
  int      cycle;
  int      flushes;
  int      flushed_flits;
  int      flushed_packets;
  int      flush_pending_cycles;
  int      late_reads;

  // Row buffer model
  int      rowbuf_arrival  [TILE_COLS] [NUM_VCS] [$];
  int      drain_pointer   [TILE_COLS];
  bit      drain_enable;
  int      drain_percent;
  int      drain_delay;
  bit      blocked_random;
  int      write_percent;
  int      trunc_per_mille;

  // Coverage of a read in the flush cycle and in the cycles before the count
  always @(posedge clk) begin
    if (rst_n && flush_pending_cycles > 0 && buffer_arbiter_read_valid) late_reads++;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic packet_c new_packet(vc_t vc);
    packet_c packet;
    packet = new();
    packet.id = next_id++;
    packet.vc = vc;
    packet.sclass = sclass_t'($urandom_range(NUM_SCLASSES - 1));
    packet.length = ($urandom_range(3) == 0) ? $urandom_range(1, MAX_PKT_LEN)
                                             : $urandom_range(1, TYPICAL_LENGTH);
    packet.out_port = port_t'($urandom_range(NUM_PORTS - 1));
    packet.out_vc = vc_t'($urandom_range(NUM_VCS - 1));
    packet.written = 0;
    packet.clean_tail = 1'b0;
    packet.head_out = 1'b0;
    packet.done = 1'b0;
    packets[packet.id] = packet;
    active.push_back(packet);
    return packet;
  endfunction

  // Front drive, set after a negedge and taken at the next posedge. Data carries the packet
  // and flit number, so a synthesized error tail (all-zero data) is told apart.
  task automatic write_next_flit(packet_c packet);
    int_flit_t flit;
    int index;
    index = packet.written;
    flit = '0;
    for (int word = 0; word < FLIT_W / 32; word++) flit.data[word*32+:32] = $urandom();
    flit.data[31:0] = packet.id;
    flit.data[47:32] = 16'(index);
    flit.head = (index == 0);
    flit.tail = (index == packet.length - 1);
    flit.poison = flit.tail && ($urandom_range(9) == 0);
    flit.vc = packet.vc;
    flit.out_vc = packet.out_vc;
    flit.out_port = packet.out_port;
    flit.sclass = packet.sclass;
    packet.written++;
    if (flit.head) packet.head_cycle = cycle;
    front_open[packet.vc] = flit.tail ? null : packet;

    if (flit.tail && !flit.poison) begin
      packet.clean_tail = 1'b1;
      held_complete++;
    end
    held_flits[packet.vc]++;
    occupancy++;
    front_buffer_valid = 1'b1;
    front_buffer_flit  = flit;
  endtask

  task automatic truncate(vc_t vc);
    front_open[vc] = null;
    front_buffer_trunc_valid = 1'b1;
    front_buffer_trunc_vc = vc;
  endtask

  // Row bus monitor
  task automatic check_rowbus();
    int_flit_t flit;
    packet_c packet;
    int id;
    int index;
    int pair;
    if (!input_rowbus_valid) return;
    flit = input_rowbus_flit;
    pair = int'(flit.out_port[COL_W-1:0]) * NUM_VCS + int'(flit.vc);
    id = int'(flit.data[31:0]);
    index = int'(flit.data[47:32]);
    rowbuf_arrival[int'(flit.out_port[COL_W-1:0])][flit.vc].push_back(cycle);

    if (id == 0) begin
      if (!flit.tail || !flit.poison || !rowbus_open[pair]) begin
        fail($sformatf("pair %0d: zero-data flit that is no error tail of an open packet", pair));
      end
      rowbus_open[pair] = 1'b0;
      if (rowbus_packet[pair] != null) rowbus_packet[pair].done = 1'b1;
      rowbus_packet[pair] = null;
      return;
    end

    if (!packets.exists(id)) begin
      fail($sformatf("VC %0d: flit of unknown packet %0d", flit.vc, id));
      return;
    end
    packet = packets[id];
    if (held_flits[packet.vc] == 0) begin
      fail($sformatf("VC %0d: packet %0d flit %0d left after the flush count", packet.vc, id,
                     index));
      return;
    end
    held_flits[packet.vc]--;
    if (flit.tail && !flit.poison) begin
      if (!packet.clean_tail || index != packet.length - 1) begin
        fail($sformatf("packet %0d flit %0d: unexpected clean tail", id, index));
      end else begin
        held_complete--;
      end
    end
    rowbus_open[pair] = !flit.tail;
    packet.head_out = 1'b1;
    rowbus_packet[pair] = flit.tail ? null : packet;
    if (flit.tail) packet.done = 1'b1;
  endtask

  // A packet must show in the busy bit of its port from the cycle after its head is written
  // until its tail is on the row bus. The busy bits are registered, so a state must have held for
  // the whole cycle before the one observed.
  task automatic check_busy();
    packet_c keep[$];
    foreach (active[i]) begin
      packet_c packet;
      packet = active[i];
      if (packet.done) continue;
      keep.push_back(packet);
      if (packet.written == 0 || cycle < packet.head_cycle + 2) continue;
      busy_checks++;
      if (!input_busy[packet.out_port]) begin
        fail($sformatf("packet %0d: port %0d not busy", packet.id, packet.out_port));
      end
    end
    active = keep;
  endtask

  // The flush takes every packet whose head is still in the buffer
  function automatic void flush_forget();
    foreach (active[i]) if (!active[i].head_out) active[i].done = 1'b1;
  endfunction

  task automatic drain_rowbufs();
    rowbuf_input_credit = '0;
    if (!drain_enable) return;
    for (int column = 0; column < TILE_COLS; column++) begin
      if ($urandom_range(99) < drain_percent) begin
        for (int step = 0; step < NUM_VCS; step++) begin
          int vc;
          vc = (drain_pointer[column] + step) % NUM_VCS;
          if (rowbuf_arrival[column][vc].size() != 0
              && rowbuf_arrival[column][vc][0] + drain_delay <= cycle) begin
            void'(rowbuf_arrival[column][vc].pop_front());
            rowbuf_input_credit[column][vc] = 1'b1;
            drain_pointer[column] = (vc + 1) % NUM_VCS;
            break;
          end
        end
      end
    end
  endtask

  task automatic update_blocked();
    if (!blocked_random) return;
    for (int column = 0; column < TILE_COLS; column++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if ($urandom_range(31) == 0) begin
          rowbuf_input_blocked[column][vc] = !rowbuf_input_blocked[column][vc];
        end
      end
    end
  endtask

  // Compare the flush count with the flits and complete packets still held
  task automatic check_count();
    int total;
    total = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      total += held_flits[v];
      if (int'(input_flush.flits[v]) != held_flits[v]) begin
        fail($sformatf("flush %0d VC %0d: %0d flits counted, %0d held", flushes, v,
                       input_flush.flits[v], held_flits[v]));
      end
      held_flits[v] = 0;
    end
    if (int'(input_flush.packets) != held_complete) begin
      fail($sformatf("flush %0d: %0d packets counted, %0d complete packets held", flushes,
                     input_flush.packets, held_complete));
    end
    flushed_flits += total;
    flushed_packets += held_complete;
    held_complete = 0;
    occupancy = 0;
    flushes++;
  endtask

  // One cycle: observe last edge's outputs, then drive the next edge
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      fail("testbench watchdog expired");
      $display("FAIL tb_input_busy: %0d errors", errors);
      $finish;
    end
    check_busy();
    check_rowbus();
    for (int v = 0; v < NUM_VCS; v++) if (buffer_front_release[v] && occupancy > 0) occupancy--;
    if (input_flush.valid) begin
      if (flush_pending_cycles == 0) fail("flush count without a flush");
      check_count();
      flush_pending_cycles = 0;
    end else if (flush_pending_cycles > 0) begin
      flush_pending_cycles++;
      if (flush_pending_cycles > COUNT_LIMIT) begin
        fail($sformatf("no flush count %0d cycles after the flush", COUNT_LIMIT));
        flush_pending_cycles = 0;
      end
    end
    front_buffer_valid = 1'b0;
    front_buffer_trunc_valid = 1'b0;
    fault_input_flush = 1'b0;
    drain_rowbufs();
    update_blocked();
  endtask

  // Random front traffic for one cycle, new heads only when allowed
  task automatic random_front(bit new_heads);
    vc_t vc;
    vc = vc_t'($urandom_range(NUM_VCS - 1));
    if (front_open[vc] != null && $urandom_range(999) < trunc_per_mille) truncate(vc);
    if (occupancy < IBUF_DEPTH && $urandom_range(99) < write_percent) begin
      vc = vc_t'($urandom_range(NUM_VCS - 1));
      if (front_open[vc] != null) write_next_flit(front_open[vc]);
      else if (new_heads) write_next_flit(new_packet(vc));
    end
  endtask

  // Traffic, then the link goes down: open packets are cut one VC per cycle, some after a few
  // more flits, and the flush follows a random gap, with the row buffers draining or not
  task automatic flush_round();
    int traffic_cycles;
    int tail_cycles;
    int stall_from;
    int gap;
    write_percent = 30 + $urandom_range(70);
    drain_percent = 10 + $urandom_range(90);
    drain_delay = $urandom_range(6);
    trunc_per_mille = $urandom_range(10);
    drain_enable = 1'b1;
    blocked_random = 1'b1;
    traffic_cycles = $urandom_range(50, 1500);
    stall_from = ($urandom_range(2) == 0) ? $urandom_range(0, traffic_cycles) : traffic_cycles;
    for (int step = 0; step < traffic_cycles; step++) begin
      tick();
      if (step == stall_from) drain_enable = 1'b0;
      random_front(1'b1);
    end

    // A stalled row gives a full buffer at the flush; a moving one gives reads around it
    drain_enable = drain_enable && ($urandom_range(3) != 0);
    tail_cycles = $urandom_range(0, 6);
    for (int step = 0; step < tail_cycles; step++) begin
      tick();
      random_front(1'b0);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (front_open[v] != null) begin
        tick();
        truncate(vc_t'(v));
      end
    end

    gap = $urandom_range(0, 16);
    repeat (gap) tick();
    tick();
    fault_input_flush = 1'b1;
    flush_forget();
    flush_pending_cycles = 1;
    while (flush_pending_cycles > 0) tick();

    // Every packet open on the row bus is ended with an error tail
    drain_enable = 1'b1;
    blocked_random = 1'b0;
    rowbuf_input_blocked = '0;
    for (int waited = 0; waited < CLOSE_LIMIT; waited++) begin
      bit open;
      open = 1'b0;
      for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) open |= rowbus_open[pair];
      if (!open) break;
      tick();
    end
    for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin
      if (rowbus_open[pair]) fail($sformatf("pair %0d: open packet not ended after the flush", pair));
      rowbus_open[pair] = 1'b0;
    end
    repeat (4) tick();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 1;
    flushes = 0;
    flushed_flits = 0;
    flushed_packets = 0;
    flush_pending_cycles = 0;
    late_reads = 0;
    busy_checks = 0;
    held_complete = 0;
    occupancy = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      held_flits[v] = 0;
      front_open[v] = null;
    end
    for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin
      rowbus_open[pair] = 1'b0;
      rowbus_packet[pair] = null;
    end
    for (int column = 0; column < TILE_COLS; column++) drain_pointer[column] = 0;

    fault_input_flush = 1'b0;
    front_buffer_valid = 1'b0;
    front_buffer_flit = '0;
    front_buffer_trunc_valid = 1'b0;
    front_buffer_trunc_vc = '0;
    rowbuf_input_credit = '0;
    rowbuf_input_blocked = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < ROUNDS; round++) flush_round();

    $display("%0d flushes, %0d flits and %0d complete packets discarded", flushes, flushed_flits,
             flushed_packets);
    $display("%0d reads between a flush and its count", late_reads);
    $display("%0d busy checks", busy_checks);
    if (flushes != ROUNDS) fail($sformatf("%0d flush counts for %0d flushes", flushes, ROUNDS));
    if (flushed_packets == 0 || late_reads == 0) begin
      fail("flush cases not reached");
    end
    if (errors == 0) $display("PASS tb_input_busy");
    else $display("FAIL tb_input_busy: %0d errors", errors);
    $finish;
  end

endmodule
