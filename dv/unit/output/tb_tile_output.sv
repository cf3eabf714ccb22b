// Output slice testbench: column channel senders, a downstream partner and a tx scoreboard
module tb_tile_output;
  import klv_pkg::*;

  localparam int R = TILE_ROWS;
  localparam int V = NUM_VCS;
  localparam int ZERO_LOAD_LATENCY = 5;
  localparam int DRAIN_LIMIT = 200000;
  localparam int CNT_OUT_LINK_DOWN = 2;

  typedef struct {
    int serial;
    int index;
    int length;
    bit poison;
  } tb_flit_t;

  // DUT ports
  logic                                               clk;
  logic                                               rst_n;
  logic                                               link_up;
  cfg_global_t                                        cfg_global;
  cfg_port_t                                          cfg_port;
  out_event_t                                         output_event;
  logic        [        R-1:0]                        colch_valid;
  int_flit_t   [        R-1:0]                        colch_flit;
  logic        [        R-1:0][V-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic        [        R-1:0][V-1:0]                 colbuf_credit;
  logic        [        R-1:0][V-1:0]                 colbuf_blocked;
  logic                                               tx_valid;
  logic                                               tx_head;
  logic                                               tx_tail;
  logic                                               tx_poison;
  vc_t                                                tx_vc;
  logic        [   FLIT_W-1:0]                        tx_data;
  logic        [        V-1:0]                        tx_credit;

  klv_tile_output u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_up       (link_up),
      .fault_drain   (1'b0),
      .cfg_global    (cfg_global),
      .cfg_port      (cfg_port),
      .output_event  (output_event),
      .colch_valid   (colch_valid),
      .colch_flit    (colch_flit),
      .colch_stamp   ({TILE_ROWS{stamp_clock}}),
      .colch_reqcount(colch_reqcount),
      .colch_lifted  ('0),
      .age_cutoff    (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .colbuf_credit (colbuf_credit),
      .colbuf_blocked(colbuf_blocked),
      .tx_valid      (tx_valid),
      .tx_head       (tx_head),
      .tx_tail       (tx_tail),
      .tx_poison     (tx_poison),
      .tx_vc         (tx_vc),
      .tx_data       (tx_data),
      .tx_credit     (tx_credit),
      .cong_estimate ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Heads enter with the stamp of their column-channel cycle
  stamp_t stamp_clock = '0;

  always @(posedge clk) stamp_clock <= stamp_clock + stamp_t'(1);

  // Traffic knobs
  int       inject_percent;
  int       allotment        [V];
  int       return_delay_min;
  int       return_delay_max;
  int       return_percent;
  bit       check_idle;

  // Senders, one per row
  tb_flit_t pending          [R] [V]   [$];
  tb_flit_t expected         [R] [V]   [$];
  int       occupancy        [R] [V];
  bit       row_hold         [R];

  // Downstream partner
  int       granted          [V];
  int       release_time     [V] [$];

  // Scoreboard
  bit       vc_open          [V];
  int       vc_serial        [V];
  int       head_driven      [V] [int];
  bit       expect_head      [V];
  int       cycle;
  int       next_serial;
  int       errors;
  int       flits_received;
  int       flits_on_pins;
  int       heads_on_pins;
  int       flits_ignored;
  int       flits_skipped;
  bit       link_went_down;
  int       first_tx_cycle;
  int       last_tx_cycle;
  int       phase_flits;

  function automatic logic [FLIT_W-1:0] pattern(int serial, int index, int row, int vc, int length);
    logic [FLIT_W+31:0] data;
    logic [31:0] word;
    data = '0;
    word = 32'(serial) * 32'h9E37_79B9 ^ 32'(index) * 32'h85EB_CA6B;
    for (int bit_index = 64; bit_index < FLIT_W; bit_index += 32) begin
      word = word * 32'h0019_660D + 32'h3C6E_F35F;
      data[bit_index+:32] = word;
    end
    data[15:0]  = 16'(serial);
    data[23:16] = 8'(index);
    data[31:24] = 8'(row);
    data[39:32] = 8'(vc);
    data[47:40] = 8'(length);
    return data[FLIT_W-1:0];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  task automatic error(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic add_packet(int row, int vc, int length);
    bit poison;
    poison = ($urandom_range(7) == 0);
    for (int index = 0; index < length; index++) begin
      pending[row][vc].push_back('{next_serial, index, length, poison});
    end
    next_serial++;
  endtask

  task automatic clear_models();
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        pending[k][w].delete();
        expected[k][w].delete();
        occupancy[k][w] = 0;
      end
      row_hold[k] = 1'b0;
    end
    for (int w = 0; w < V; w++) begin
      granted[w] = 0;
      release_time[w].delete();
      vc_open[w] = 1'b0;
      head_driven[w].delete();
      expect_head[w] = 1'b0;
    end
    flits_on_pins  = 0;
    heads_on_pins  = 0;
    flits_ignored  = 0;
    flits_skipped  = 0;
    link_went_down = 1'b0;
  endtask

  // Partner side of a link that went down: nothing open, nothing granted
  task automatic partner_reset();
    for (int w = 0; w < V; w++) begin
      granted[w] = 0;
      release_time[w].delete();
      vc_open[w] = 1'b0;
      expect_head[w] = 1'b0;
    end
  endtask

  // One tx flit against its stream and its link VC
  task automatic receive();
    int row;
    int vc;
    int serial;
    int index;
    int skipped;
    bit skipped_tail;
    tb_flit_t front;

    row = int'(tx_data[31:24]);
    vc = int'(tx_data[39:32]);
    serial = int'(tx_data[15:0]);
    index = int'(tx_data[23:16]);
    if (row >= R || vc >= V || int'(tx_vc) != vc) begin
      error($sformatf("flit tag row %0d vc %0d on tx VC %0d", row, vc, tx_vc));
      return;
    end

    // Credit held by the partner
    if (granted[vc] == 0) begin
      error($sformatf("flit on VC %0d without credit", vc));
    end else begin
      granted[vc]--;
    end
    release_time[vc].push_back(cycle + random_range(return_delay_min, return_delay_max));

    // One packet at a time per link VC
    if (tx_head) begin
      if (vc_open[vc]) begin
        error($sformatf("head on VC %0d interleaves packet %0d", vc, vc_serial[vc]));
      end
      vc_open[vc]   = !tx_tail;
      vc_serial[vc] = serial;
    end else begin
      if (!vc_open[vc] || vc_serial[vc] != serial) begin
        error($sformatf("body of packet %0d on VC %0d outside its packet", serial, vc));
      end
      if (tx_tail) begin
        vc_open[vc] = 1'b0;
      end
    end

    // Stream order, allowing the rest of a packet cut by the link going down
    skipped = 0;
    skipped_tail = 1'b0;
    forever begin
      if (expected[row][vc].size() == 0) begin
        error($sformatf("unexpected flit %0d.%0d from row %0d VC %0d", serial, index, row, vc));
        return;
      end
      front = expected[row][vc].pop_front();
      if (16'(front.serial) == 16'(serial) && front.index == index) begin
        break;
      end
      if (front.index == 0) begin
        head_driven[vc].delete(front.serial);
      end
      skipped++;
      skipped_tail = (front.index == front.length - 1);
    end
    if (skipped > 0) begin
      flits_skipped += skipped;
      if (!link_went_down || !tx_head || !skipped_tail) begin
        error($sformatf(
              "%0d flits lost before %0d.%0d from row %0d VC %0d", skipped, serial, index, row, vc
              ));
      end
    end

    if (tx_head != (index == 0) || tx_tail != (index == front.length - 1)) begin
      error($sformatf("framing of %0d.%0d: head %b tail %b", serial, index, tx_head, tx_tail));
    end
    if (tx_tail && tx_poison != front.poison) begin
      error($sformatf("poison of packet %0d is %b", serial, tx_poison));
    end
    if (tx_data !== pattern(front.serial, index, row, vc, front.length)) begin
      error($sformatf("data of %0d.%0d corrupted", serial, index));
    end
    if (tx_head) begin
      head_driven[vc].delete(front.serial);
    end
    flits_received++;
  endtask

  // A tail with another head already waiting long enough must be followed by that head
  task automatic check_idle_after_tail();
    int waiting[int];
    if (!(tx_valid && link_up && tx_tail) || !check_idle) begin
      return;
    end
    waiting = head_driven[tx_vc];
    foreach (waiting[serial]) begin
      if (waiting[serial] <= cycle - (ZERO_LOAD_LATENCY - 1)) begin
        expect_head[tx_vc] = 1'b1;
      end
    end
  endtask

  // Everything that happens at one negative edge
  task automatic step();
    bit [V-1:0] head_due;
    cycle++;

    // Link output and the partner
    for (int w = 0; w < V; w++) begin
      head_due[w] = expect_head[w];
      expect_head[w] = 1'b0;
    end
    if (tx_valid) begin
      if (!link_up) begin
        flits_ignored++;
      end else begin
        flits_on_pins++;
        heads_on_pins += int'(tx_head);
        receive();
        if (first_tx_cycle < 0) begin
          first_tx_cycle = cycle;
        end
        last_tx_cycle = cycle;
        phase_flits++;
      end
    end
    for (int w = 0; w < V; w++) begin
      if (head_due[w] && !(tx_valid && link_up && int'(tx_vc) == w && tx_head)) begin
        error($sformatf("idle cycle on VC %0d after a tail with a head waiting", w));
      end
    end
    check_idle_after_tail();

    tx_credit = '0;
    if (link_up) begin
      for (int w = 0; w < V; w++) begin
        bit release_now;
        release_now = int'($urandom_range(99)) < return_percent;
        if (release_time[w].size() > 0 && release_time[w][0] <= cycle && release_now) begin
          void'(release_time[w].pop_front());
        end
        if (granted[w] + release_time[w].size() < allotment[w]) begin
          tx_credit[w] = 1'b1;
          granted[w]++;
        end
      end
    end else if (rst_n) begin
      // The port must ignore credit pulses while its link is down
      tx_credit = V'($urandom);
    end

    // Column channel senders under the reserved-slot rule
    for (int k = 0; k < R; k++) begin
      int shared;
      int candidates[$];
      for (int w = 0; w < V; w++) begin
        occupancy[k][w] -= int'(colbuf_credit[k][w]);
        if (occupancy[k][w] < 0) begin
          error($sformatf("credit from column buffer %0d VC %0d with nothing sent", k, w));
          occupancy[k][w] = 0;
        end
      end
      shared = 0;
      for (int w = 0; w < V; w++) begin
        shared += (occupancy[k][w] > 1) ? occupancy[k][w] - 1 : 0;
      end
      for (int w = 0; w < V; w++) begin
        if (pending[k][w].size() > 0
            && (occupancy[k][w] == 0 || (shared < CBUF_DEPTH - V && !colbuf_blocked[k][w]))) begin
          candidates.push_back(w);
        end
      end
      colch_valid[k] = 1'b0;
      if (candidates.size() > 0 && !row_hold[k] && int'($urandom_range(99)) < inject_percent) begin
        int w;
        tb_flit_t flit;
        w = candidates[$urandom_range(candidates.size()-1)];
        flit = pending[k][w].pop_front();
        colch_valid[k] = 1'b1;
        colch_flit[k] = '0;
        colch_flit[k].head = (flit.index == 0);
        colch_flit[k].tail = (flit.index == flit.length - 1);
        colch_flit[k].poison = colch_flit[k].tail && flit.poison;
        colch_flit[k].vc = vc_t'($urandom_range(V - 1));
        colch_flit[k].out_vc = vc_t'(w);
        colch_flit[k].sclass = sclass_t'($urandom_range(3));
        colch_flit[k].data = pattern(flit.serial, flit.index, k, w, flit.length);
        occupancy[k][w]++;
        expected[k][w].push_back(flit);
        if (flit.index == 0) begin
          head_driven[w][flit.serial] = cycle;
        end
      end
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  function automatic bit all_sent();
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        if (pending[k][w].size() > 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int flits_expected();
    int total;
    total = 0;
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        total += expected[k][w].size();
      end
    end
    return total;
  endfunction

  // Run until every flit is out or thrown away, then account for the rest
  task automatic drain(string name);
    int waited;
    waited = 0;
    while ((!all_sent() || flits_expected() > 0) && waited < DRAIN_LIMIT) begin
      run_cycles(1);
      waited++;
      if (all_sent() && waited > 400 && cycle - last_tx_cycle > 300) begin
        break;
      end
    end
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        while (expected[k][w].size() > 0) begin
          tb_flit_t flit;
          flit = expected[k][w].pop_front();
          flits_skipped++;
          if (!link_went_down) begin
            error(
                $sformatf(
                "%s: flit %0d.%0d of row %0d VC %0d never left", name, flit.serial, flit.index, k, w
                ));
          end
        end
      end
    end
    if (!all_sent()) begin
      error($sformatf("%s: senders still hold flits", name));
    end
  endtask

  // Event totals in output counter order, cleared by the reset like the
  // counters of the tile
  int event_total[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_total = '{0, 0, 0};
    end else begin
      event_total[CNT_OUT_FLITS] += int'(|output_event.flit);
      event_total[CNT_OUT_PACKETS] += int'(|output_event.packet);
      event_total[CNT_OUT_LINK_DOWN] += int'(|output_event.link_down_discard);
    end
  end

  task automatic read_counter(int select, output int value);
    @(negedge clk);
    step();
    @(negedge clk);
    value = event_total[select];
    step();
  endtask

  task automatic check_counters(string name);
    int sent;
    int packets;
    int drops;
    read_counter(CNT_OUT_FLITS, sent);
    read_counter(CNT_OUT_PACKETS, packets);
    read_counter(CNT_OUT_LINK_DOWN, drops);
    if (sent != flits_on_pins || packets != heads_on_pins) begin
      error($sformatf(
            "%s: counters %0d flits %0d packets, pins saw %0d and %0d",
            name,
            sent,
            packets,
            flits_on_pins,
            heads_on_pins
            ));
    end
    if (drops != flits_skipped) begin
      error($sformatf(
            "%s: %0d link-down drops counted, %0d flits missing, %0d of them on tx with the link down",
            name,
            drops,
            flits_skipped,
            flits_ignored
            ));
    end
    $display("%s: %0d flits sent, %0d packets, %0d dropped at link down", name, sent, packets,
             drops);
  endtask

  task automatic set_credits(int low, int high, int delay_min, int delay_max, int percent);
    for (int w = 0; w < V; w++) begin
      allotment[w] = random_range(low, high);
    end
    return_delay_min = delay_min;
    return_delay_max = delay_max;
    return_percent   = percent;
  endtask

  // Reset with traffic stopped and the first credit and flit on the first cycle out of it
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    link_up = 1'b0;
    colch_valid = '0;
    tx_credit = '0;
    clear_models();
    add_packet(0, 0, 2);
    repeat (3) @(negedge clk);
    if (tx_valid || colbuf_credit != '0 || colbuf_blocked != '0) begin
      error("outputs active in reset");
    end
    rst_n   = 1'b1;
    link_up = 1'b1;
    step();
  endtask

  // Phases
  task automatic zero_load_latency();
    int head_cycle;
    int length;
    set_credits(8, 8, 1, 1, 100);
    inject_percent = 100;
    run_cycles(40);
    length = 4;
    add_packet(R - 1, V - 1, length);
    run_cycles(1);
    head_cycle = cycle;
    first_tx_cycle = -1;
    run_cycles(20);
    if (first_tx_cycle - head_cycle != ZERO_LOAD_LATENCY
        || last_tx_cycle - first_tx_cycle != length - 1) begin
      error($sformatf(
            "zero-load head latency %0d cycles, %0d for the packet",
            first_tx_cycle - head_cycle,
            last_tx_cycle - head_cycle
            ));
    end
    $display("zero load: head latency %0d cycles from the column channel",
             first_tx_cycle - head_cycle);
  endtask

  task automatic back_to_back(int rows, int packets_per_row, int max_length);
    real utilisation;
    set_credits(64, 64, 1, 1, 100);
    inject_percent = 100;
    check_idle = 1'b1;
    for (int packet = 0; packet < packets_per_row; packet++) begin
      for (int k = R - rows; k < R; k++) begin
        add_packet(k, 0, random_range(1, max_length));
      end
    end
    first_tx_cycle = -1;
    phase_flits = 0;
    drain("back to back");
    check_idle  = 1'b0;
    utilisation = real'(phase_flits) / real'(last_tx_cycle - first_tx_cycle + 1);
    $display("back to back, one VC, %0d rows, lengths 1 to %0d: %0d flits, link busy %.3f", rows,
             max_length, phase_flits, utilisation);
    if (utilisation < 0.97) begin
      error($sformatf("one VC from %0d rows keeps the link busy %.3f", rows, utilisation));
    end
  endtask

  // A head waiting for a busy link VC takes no shared slot from its row's owner
  task automatic blocked_head_phase();
    int length;
    int first;
    int last;
    int span;
    length = 33;
    set_credits(64, 64, 1, 1, 100);
    inject_percent = 100;
    add_packet(0, V - 1, length);
    run_cycles(3);
    row_hold[0] = 1'b1;
    run_cycles(10);
    add_packet(R - 1, V - 1, length);
    add_packet(R - 1, 0, length);
    first = -1;
    last  = -1;
    while (last < 0 && cycle < DRAIN_LIMIT) begin
      run_cycles(1);
      if (tx_valid && link_up && tx_vc == vc_t'(0)) begin
        if (first < 0) begin
          first = cycle;
        end
        if (tx_tail) begin
          last = cycle;
        end
      end
    end
    span = last - first + 1;
    $display("blocked head: owner packet of %0d flits takes %0d cycles", length, span);
    if (span > length + 4) begin
      error($sformatf("owner packet of %0d flits took %0d cycles past a blocked head", length, span
            ));
    end
    row_hold[0] = 1'b0;
    drain("blocked head");
  endtask

  task automatic random_traffic(string name, int packets, int max_length, bit toggle_link);
    int next_toggle;
    for (int packet = 0; packet < packets; packet++) begin
      add_packet(random_range(0, R - 1), random_range(0, V - 1), random_range(1, max_length));
    end
    next_toggle = cycle + random_range(50, 400);
    while (!all_sent()) begin
      if (cycle % 500 == 0) begin
        inject_percent = random_range(20, 100);
        set_credits(2, 24, 1, 40, random_range(30, 100));
      end
      if (toggle_link && cycle >= next_toggle) begin
        @(negedge clk);
        link_up = 1'b0;
        link_went_down = 1'b1;
        partner_reset();
        step();
        run_cycles(random_range(0, 20));
        @(negedge clk);
        link_up = 1'b1;
        step();
        next_toggle = cycle + random_range(20, 600);
      end else begin
        run_cycles(1);
      end
    end
    set_credits(8, 24, 1, 10, 100);
    drain(name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    next_serial = 0;
    errors = 0;
    flits_received = 0;
    first_tx_cycle = -1;
    last_tx_cycle = 0;
    check_idle = 1'b0;
    inject_percent = 100;
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
    end
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD_RESET);
    cfg_port = '0;
    colch_reqcount = '0;
    colch_valid = '0;
    colch_flit = '0;
    tx_credit = '0;
    set_credits(8, 8, 1, 1, 100);
    rst_n   = 1'b0;
    link_up = 1'b0;

    // Traffic from the first cycle after reset
    apply_reset();
    drain("first cycle");
    zero_load_latency();
    check_counters("zero load");

    back_to_back(1, 48, 4);
    back_to_back(R, 24, 8);
    back_to_back(R, 8, 33);
    blocked_head_phase();
    check_counters("back to back");

    random_traffic("random", 600, 33, 1'b0);
    check_counters("random");

    random_traffic("link down", 600, 33, 1'b1);
    check_counters("link down");

    // Reset in mid traffic, then traffic again
    for (int packet = 0; packet < 100; packet++) begin
      add_packet(random_range(0, R - 1), random_range(0, V - 1), random_range(1, 33));
    end
    run_cycles(150);
    apply_reset();
    random_traffic("after reset", 300, 33, 1'b0);
    check_counters("after reset");

    $display("%0d flits checked, seed %0d", flits_received, seed);
    if (errors == 0) begin
      $display("PASS tb_tile_output");
    end else begin
      $display("FAIL tb_tile_output: %0d errors", errors);
    end
    $finish;
  end

endmodule
