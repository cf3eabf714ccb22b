// Switch slice unit testbench
//
// Row input models follow the row-bus credit rule of the interface, and
// column buffer models drain at a programmed rate and return credits after a
// fixed delay. A scoreboard per (row input, arrival VC) checks order, content
// and completeness, and a tracker per column VC checks that packets never
// interleave on it. Directed tests measure latency and throughput.
module tb_tile_switch #(
    parameter bit WAITING_FIRST_ONLY = 1'b0,
    parameter bit SHARES_ONLY        = 1'b0
);
  import klv_pkg::*;

  localparam int SHARED_ROW_SLOTS = RBUF_DEPTH - NUM_VCS;
  localparam int MAX_CREDIT_DELAY = 16;
  localparam int TIMEOUT_CYCLES = 200000;
  // Rates are checked only where the buffers cover the credit loops
  localparam bit CHECK_RATES = (RBUF_DEPTH >= 16);
  localparam logic [ROW_W-1:0] TILE_ROW = ROW_W'(TILE_ROWS - 1);
  localparam logic [COL_W-1:0] TILE_COL = COL_W'(TILE_COLS / 2 + 1);

  typedef struct {
    int      id;
    int      length;
    int      col;
    vc_t     vc;
    vc_t     out_vc;
    port_t   out_port;
    sclass_t sclass;
    bit      poison;
  } packet_t;

  logic                                                   clk;
  logic                                                   rst_n;

  logic      [TILE_COLS-1:0]                              rowbus_valid;
  int_flit_t [TILE_COLS-1:0]                              rowbus_flit;
  logic      [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_credit;
  logic      [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_blocked;
  logic      [TILE_ROWS-1:0]                              colch_valid;
  int_flit_t [TILE_ROWS-1:0]                              colch_flit;
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_credit;
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_blocked;
  cfg_global_t                                            cfg_global;

  klv_tile_switch u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_row      (TILE_ROW),
      .tile_col      (TILE_COL),
      .cfg_global    (cfg_global),
      .rowbus_valid  (rowbus_valid),
      .rowbus_flit   (rowbus_flit),
      .rowbus_stamp  ({TILE_COLS{stamp_clock}}),
      .rowbus_lift   ('0),
      .age_cutoff    (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .rowbuf_credit (rowbuf_credit),
      .rowbuf_blocked(rowbuf_blocked),
      .colch_valid   (colch_valid),
      .colch_flit    (colch_flit),
      .colch_stamp   (),
      .colch_reqcount(colch_reqcount),
      .colch_lifted  (),
      .colbuf_credit (colbuf_credit),
      .colbuf_blocked(colbuf_blocked)
  );

  // Heads enter with the stamp of their row-bus cycle
  stamp_t stamp_clock = '0;

  always @(posedge clk) stamp_clock <= stamp_clock + stamp_t'(1);

  initial clk = 1'b0;
  always #1 clk = ~clk;

  string bench_name = WAITING_FIRST_ONLY ? "tb_switch_waiting_first"
                    : SHARES_ONLY ? "tb_switch_shares" : "tb_tile_switch";

  // Test knobs
  int                                     fixed_class = -1;
  int                                     idle_percent;
  int                                     drain_percent;
  int                                     credit_delay;
  int                                     blocked_percent;
  int                                     other_column_percent;

  // Row input models
  packet_t                                pending              [       TILE_COLS] [NUM_VCS] [$];
  int                                     flit_index           [       TILE_COLS] [NUM_VCS];
  int                                     row_occupancy        [       TILE_COLS] [NUM_VCS];
  int                                     row_pointer          [       TILE_COLS];
  int_flit_t                              expected             [       TILE_COLS] [NUM_VCS] [$];

  // Column buffer models
  int                                     column_held          [       TILE_ROWS] [NUM_VCS];
  int                                     column_pointer       [       TILE_ROWS];
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0] credit_line          [MAX_CREDIT_DELAY];

  // Column VC trackers and statistics
  bit                                     vc_open              [       TILE_ROWS] [NUM_VCS];
  int                                     vc_open_id           [       TILE_ROWS] [NUM_VCS];
  int                                     last_tail_cycle      [       TILE_ROWS] [NUM_VCS];
  int                                     handovers;
  int                                     handover_gaps;
  int                                     column_flits         [       TILE_ROWS];
  int                                     first_flit_cycle     [       TILE_ROWS];
  int                                     last_flit_cycle      [       TILE_ROWS];
  int                                     head_sources         [       TILE_ROWS] [NUM_VCS] [$];
  int                                     head_in_vcs          [       TILE_ROWS] [NUM_VCS] [$];
  int                                     head_drive_cycle     [int];
  int                                     packet_first_cycle   [int];
  int                                     packet_last_cycle    [int];
  int                                     head_latency         [int];
  int                                     window_start;
  int                                     window_end;
  int                                     window_flits         [       TILE_COLS];

  int                                     cycle;
  int                                     errors;
  int                                     next_id;
  int                                     flits_sent;
  int                                     flits_received;
  bit                                     models_on;

  function automatic logic [COL_W-1:0] port_column(port_t port);
    return port[COL_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] port_row(port_t port);
    return port[PORT_W-1:COL_W];
  endfunction

  function automatic int_flit_t make_flit(packet_t packet, int index);
    int_flit_t flit;
    flit = '0;
    flit.head = (index == 0);
    flit.tail = (index == packet.length - 1);
    flit.poison = flit.tail && packet.poison;
    flit.vc = packet.vc;
    flit.out_vc = packet.out_vc;
    flit.out_port = packet.out_port;
    flit.sclass = packet.sclass;
    for (int word = 0; word < FLIT_W / 32; word++) begin
      flit.data[word*32+:32] = 32'(packet.id * 7919 + index * 104729 + word * 31);
    end
    flit.data[31:0]  = 32'(packet.id);
    flit.data[39:32] = 8'(index);
    flit.data[47:40] = 8'(packet.col);
    return flit;
  endfunction

  task automatic add_packet(int col, int vc, int row, int out_vc, int length, bit own_column);
    packet_t packet;
    packet.id = next_id++;
    packet.length = length;
    packet.col = col;
    packet.vc = vc_t'(vc);
    packet.out_vc = vc_t'(out_vc);
    packet.out_port = port_t'({ROW_W'(row), own_column ? TILE_COL : COL_W'(TILE_COL + 1)});
    packet.sclass = (fixed_class >= 0) ? sclass_t'(fixed_class)
                                       : sclass_t'($urandom_range(0, NUM_SCLASSES - 1));
    packet.poison = ($urandom_range(0, 9) == 0);
    pending[col][vc].push_back(packet);
  endtask

  function automatic bit all_done();
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (pending[col][vc].size() != 0 || expected[col][vc].size() != 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic clear_state();
    for (int col = 0; col < TILE_COLS; col++) begin
      row_pointer[col] = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        pending[col][vc].delete();
        expected[col][vc].delete();
        flit_index[col][vc] = 0;
        row_occupancy[col][vc] = 0;
      end
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      column_pointer[row] = 0;
      column_flits[row] = 0;
      first_flit_cycle[row] = -1;
      last_flit_cycle[row] = -1;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        column_held[row][vc] = 0;
        vc_open[row][vc] = 1'b0;
        last_tail_cycle[row][vc] = -1;
        head_sources[row][vc].delete();
        head_in_vcs[row][vc].delete();
      end
    end
    for (int slot = 0; slot < MAX_CREDIT_DELAY; slot++) begin
      credit_line[slot] = '0;
    end
    head_drive_cycle.delete();
    packet_first_cycle.delete();
    packet_last_cycle.delete();
    head_latency.delete();
    window_start = -1;
    window_end = -1;
    for (int col = 0; col < TILE_COLS; col++) begin
      window_flits[col] = 0;
    end
    handovers = 0;
    handover_gaps = 0;
    flits_sent = 0;
    flits_received = 0;
    idle_percent = 0;
    drain_percent = 100;
    credit_delay = 2;
    blocked_percent = 0;
    other_column_percent = 0;
  endtask

  // Release at a falling edge and drive at once, so the first cycle after
  // reset already carries flits
  task automatic reset_dut();
    models_on = 1'b0;
    rst_n = 1'b0;
    rowbus_valid = '0;
    rowbus_flit = '0;
    colbuf_credit = '0;
    colbuf_blocked = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #0.1;
    rst_n = 1'b1;
    cycle = 0;
    model_step();
    models_on = 1'b1;
  endtask

  // Column channel receive and checks
  task automatic receive_columns();
    for (int row = 0; row < TILE_ROWS; row++) begin
      if (colch_valid[row]) begin
        int_flit_t flit;
        int        col;
        int        vc;
        int        id;
        int        out_vc;
        flit = colch_flit[row];
        col = int'(flit.data[47:40]);
        vc = int'(flit.vc);
        id = int'(flit.data[31:0]);
        out_vc = int'(flit.out_vc);
        flits_received++;
        column_flits[row]++;
        if (cycle >= window_start && cycle < window_end && col < TILE_COLS) begin
          window_flits[col]++;
        end
        if (first_flit_cycle[row] < 0) begin
          first_flit_cycle[row] = cycle;
        end
        last_flit_cycle[row] = cycle;

        if (col >= TILE_COLS || expected[col][vc].size() == 0) begin
          $display("ERROR cycle %0d: column %0d got an unexpected flit of packet %0d", cycle, row,
                   id);
          errors++;
          continue;
        end
        if (flit !== expected[col][vc][0]) begin
          $display(
              "ERROR cycle %0d: column %0d got packet %0d flit %0d, expected packet %0d flit %0d",
              cycle, row, id, flit.data[39:32], expected[col][vc][0].data[31:0],
              expected[col][vc][0].data[39:32]);
          errors++;
        end
        void'(expected[col][vc].pop_front());
        if (!packet_first_cycle.exists(id)) begin
          packet_first_cycle[id] = cycle;
        end
        packet_last_cycle[id] = cycle;
        if (port_row(flit.out_port) != ROW_W'(row) || port_column(flit.out_port) != TILE_COL) begin
          $display("ERROR cycle %0d: column %0d got a flit for port %0d", cycle, row,
                   flit.out_port);
          errors++;
        end

        // Packets never interleave on one column VC
        if (flit.head) begin
          if (vc_open[row][out_vc]) begin
            $display("ERROR cycle %0d: head of packet %0d on open column VC (%0d, %0d)", cycle, id,
                     row, out_vc);
            errors++;
          end
          if (last_tail_cycle[row][out_vc] >= 0) begin
            handovers++;
            if (cycle - last_tail_cycle[row][out_vc] > 1) begin
              handover_gaps++;
            end
          end
          head_sources[row][out_vc].push_back(col);
          head_in_vcs[row][out_vc].push_back(vc);
          if (head_drive_cycle.exists(id)) begin
            head_latency[id] = cycle - head_drive_cycle[id];
          end
        end else if (!vc_open[row][out_vc] || vc_open_id[row][out_vc] != id) begin
          $display("ERROR cycle %0d: packet %0d interleaved on column VC (%0d, %0d)", cycle, id,
                   row, out_vc);
          errors++;
        end
        vc_open[row][out_vc] = !flit.tail;
        vc_open_id[row][out_vc] = id;
        if (flit.tail) begin
          last_tail_cycle[row][out_vc] = cycle;
        end

        // Column buffer model
        column_held[row][out_vc]++;
        begin
          int held;
          held = 0;
          for (int w = 0; w < NUM_VCS; w++) begin
            held += column_held[row][w];
          end
          if (held > CBUF_DEPTH) begin
            $display("ERROR cycle %0d: column buffer %0d overflows", cycle, row);
            errors++;
          end
        end
      end
    end
  endtask

  // Column buffer drain, credits and blocked bits
  task automatic drive_columns();
    logic [TILE_ROWS-1:0][NUM_VCS-1:0] drained;
    drained = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      if ($urandom_range(0, 99) < drain_percent) begin
        for (int step = 1; step <= NUM_VCS; step++) begin
          int vc;
          vc = (column_pointer[row] + step) % NUM_VCS;
          if (column_held[row][vc] != 0) begin
            column_held[row][vc]--;
            drained[row][vc] = 1'b1;
            column_pointer[row] = vc;
            break;
          end
        end
      end
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if ($urandom_range(0, 99) < blocked_percent) begin
          colbuf_blocked[row][vc] = !colbuf_blocked[row][vc];
        end else if (blocked_percent == 0) begin
          colbuf_blocked[row][vc] = 1'b0;
        end
      end
    end
    colbuf_credit = credit_line[0];
    for (int slot = 0; slot < MAX_CREDIT_DELAY - 1; slot++) begin
      credit_line[slot] = credit_line[slot+1];
    end
    credit_line[MAX_CREDIT_DELAY-1] = '0;
    credit_line[credit_delay-1] = credit_line[credit_delay-1] | drained;
  endtask

  // Row input models
  task automatic drive_rows();
    for (int col = 0; col < TILE_COLS; col++) begin
      int shared;
      int chosen;
      shared = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (rowbuf_credit[col][vc]) begin
          row_occupancy[col][vc]--;
          if (row_occupancy[col][vc] < 0) begin
            $display("ERROR cycle %0d: credit for empty row buffer %0d VC %0d", cycle, col, vc);
            errors++;
          end
        end
      end
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (row_occupancy[col][vc] > 1) begin
          shared += row_occupancy[col][vc] - 1;
        end
      end

      chosen = -1;
      if ($urandom_range(0, 99) >= idle_percent) begin
        for (int step = 1; step <= NUM_VCS; step++) begin
          int vc;
          vc = (row_pointer[col] + step) % NUM_VCS;
          if (pending[col][vc].size() != 0) begin
            bit own_column;
            own_column = port_column(pending[col][vc][0].out_port) == TILE_COL;
            if (!own_column || row_occupancy[col][vc] == 0
                || (shared < SHARED_ROW_SLOTS && !rowbuf_blocked[col][vc])) begin
              chosen = vc;
              break;
            end
          end
        end
      end

      rowbus_valid[col] = 1'b0;
      rowbus_flit[col]  = '0;
      if (chosen >= 0) begin
        packet_t   packet;
        int_flit_t flit;
        packet = pending[col][chosen][0];
        flit = make_flit(packet, flit_index[col][chosen]);
        rowbus_valid[col] = 1'b1;
        rowbus_flit[col] = flit;
        row_pointer[col] = chosen;
        if (port_column(packet.out_port) == TILE_COL) begin
          row_occupancy[col][chosen]++;
          expected[col][chosen].push_back(flit);
          flits_sent++;
          if (flit.head) begin
            head_drive_cycle[packet.id] = cycle;
          end
        end else if ($urandom_range(0, 99) >= other_column_percent) begin
          // Flits for other tile columns only appear at the configured rate
          rowbus_valid[col] = 1'b0;
          continue;
        end
        flit_index[col][chosen]++;
        if (flit_index[col][chosen] == packet.length) begin
          flit_index[col][chosen] = 0;
          void'(pending[col][chosen].pop_front());
        end
      end
    end
  endtask

  task automatic model_step();
    cycle++;
    receive_columns();
    drive_columns();
    drive_rows();
  endtask

  always @(negedge clk) begin
    if (models_on) begin
      model_step();
    end
  end

  task automatic run_until_done(string name);
    int limit;
    limit = cycle + TIMEOUT_CYCLES;
    while (!all_done() && cycle < limit) begin
      @(negedge clk);
    end
    repeat (4 * MAX_CREDIT_DELAY) @(negedge clk);
    if (!all_done()) begin
      $display("ERROR %s: %0d flits sent, %0d received, not drained by cycle %0d", name,
               flits_sent, flits_received, cycle);
      errors++;
    end
  endtask

  // Tests
  task automatic test_zero_load();
    int first_id;
    models_on = 1'b0;
    clear_state();
    first_id = next_id;
    add_packet(0, 0, 0, 0, 1, 1'b1);
    reset_dut();
    run_until_done("zero_load");
    add_packet(TILE_COLS - 1, NUM_VCS - 1, TILE_ROWS - 1, 1, 8, 1'b1);
    run_until_done("zero_load");
    for (int id = first_id; id < next_id; id++) begin
      // Driven before edge 6, on the column channel after edge 9
      if (!head_latency.exists(id) || head_latency[id] != 3) begin
        $display("ERROR zero_load: packet %0d head latency %0d cycles, expected 3", id,
                 head_latency.exists(id) ? head_latency[id] : -1);
        errors++;
      end
    end
    if (CHECK_RATES && last_flit_cycle[TILE_ROWS-1] - first_flit_cycle[TILE_ROWS-1] != 7) begin
      $display("ERROR zero_load: 8-flit packet took %0d cycles on the column channel",
               last_flit_cycle[TILE_ROWS-1] - first_flit_cycle[TILE_ROWS-1] + 1);
      errors++;
    end
    $display("zero_load: head on the column channel 3 edges after the row bus register");
  endtask

  task automatic test_stream();
    int span;
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 16; packet++) begin
      add_packet(1, 0, 0, 0, 8, 1'b1);
    end
    reset_dut();
    run_until_done("stream");
    span = last_flit_cycle[0] - first_flit_cycle[0] + 1;
    $display("stream: 128 flits of one row input in %0d cycles", span);
    if (CHECK_RATES && span != 128) begin
      $display("ERROR stream: bubbles between back-to-back packets");
      errors++;
    end
  endtask

  // One class, so that the class deficits leave the round robin alone
  task automatic test_handover();
    models_on = 1'b0;
    clear_state();
    fixed_class = 0;
    for (int packet = 0; packet < 6; packet++) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        add_packet(col, col % NUM_VCS, TILE_ROWS - 1, NUM_VCS - 1, 8, 1'b1);
      end
    end
    reset_dut();
    run_until_done("handover");
    $display(
        "handover: %0d packet handovers on one column VC, %0d with idle cycles, %0.3f flits per cycle",
        handovers, handover_gaps,
        real'(column_flits[TILE_ROWS-1]) / real'(last_flit_cycle[TILE_ROWS-1] - first_flit_cycle[TILE_ROWS-1] + 1));
    if (handovers != 6 * TILE_COLS - 1 || (CHECK_RATES && handover_gaps != 0)) begin
      $display("ERROR handover: a head did not follow the tail on the next cycle");
      errors++;
    end

    // Every row input has a head waiting, so ownership goes round robin
    for (
        int first = 0; first + TILE_COLS <= head_sources[TILE_ROWS-1][NUM_VCS-1].size(); first++
    ) begin
      bit [TILE_COLS-1:0] seen;
      seen = '0;
      for (int index = first; index < first + TILE_COLS; index++) begin
        seen[head_sources[TILE_ROWS-1][NUM_VCS-1][index]] = 1'b1;
      end
      if (seen != '1) begin
        $display("ERROR handover: owners %0d to %0d are not one of each row input", first,
                 first + TILE_COLS - 1);
        errors++;
        break;
      end
    end
    fixed_class = -1;
  endtask

  // A head that arrives while the next owner is already chosen waits its
  // turn, even where the switch arbiter would favour it
  task automatic test_reservation_order();
    models_on = 1'b0;
    clear_state();
    add_packet(1, 0, 0, 0, MAX_PKT_LEN, 1'b1);
    reset_dut();
    repeat (4) @(negedge clk);
    add_packet(1, 1, 0, 0, 4, 1'b1);
    repeat (MAX_PKT_LEN / 2) @(negedge clk);
    add_packet(0, 0, 0, 0, 4, 1'b1);
    run_until_done("reservation_order");
    if (head_sources[0][0].size() != 3 || head_sources[0][0][1] != 1 || head_in_vcs[0][0][1] != 1
        || head_sources[0][0][2] != 0) begin
      $display("ERROR reservation_order: owners %p on VCs %p", head_sources[0][0],
               head_in_vcs[0][0]);
      errors++;
    end
    $display("reservation_order: the reserved head went before a later one");
  endtask

  // The second packet waits for the column VC that the first one owns, and
  // its blocked bit keeps it out of the shared slots the owner streams
  // through. The two share the row bus until the blocked bit arrives, which
  // costs the owner a few cycles at its start.
  // The same with the waiting packet first: it fills part of the row buffer
  // while row input 1 holds its column VC, and then an owner of the same
  // row input starts on a free column VC and must still stream
  task automatic test_waiting_first();
    int owner_id;
    int span;
    models_on = 1'b0;
    clear_state();
    add_packet(1, 0, 0, 0, MAX_PKT_LEN, 1'b1);
    reset_dut();
    repeat (4) @(negedge clk);
    add_packet(0, 0, 0, 0, 8, 1'b1);
    repeat (12) @(negedge clk);
    owner_id = next_id;
    add_packet(0, 1, 1, 1, MAX_PKT_LEN, 1'b1);
    run_until_done("waiting_first");
    span = packet_last_cycle[owner_id] - packet_first_cycle[owner_id] + 1;
    $display("waiting_first: owner packet of %0d flits took %0d cycles", MAX_PKT_LEN, span);
    if (CHECK_RATES && span > MAX_PKT_LEN + 4) begin
      $display("ERROR waiting_first: the owner did not stream at one flit per cycle");
      errors++;
    end
  endtask

  task automatic test_blocked_owner();
    int owner_id;
    int span;
    models_on = 1'b0;
    clear_state();
    owner_id = next_id;
    add_packet(0, 0, 0, 0, MAX_PKT_LEN, 1'b1);
    reset_dut();
    repeat (2) @(negedge clk);
    add_packet(0, 1, 0, 0, MAX_PKT_LEN, 1'b1);
    run_until_done("blocked_owner");
    span = packet_last_cycle[owner_id] - packet_first_cycle[owner_id] + 1;
    $display("blocked_owner: owner packet of %0d flits took %0d cycles", MAX_PKT_LEN, span);
    if (CHECK_RATES && span > MAX_PKT_LEN + 4) begin
      $display("ERROR blocked_owner: the owner did not stream at one flit per cycle");
      errors++;
    end
  endtask

  task automatic test_column_rate();
    int  window_flits;
    real rate;
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 24; packet++) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        add_packet(col, col % NUM_VCS, 0, (col + packet) % NUM_VCS, 8, 1'b1);
      end
    end
    reset_dut();
    run_until_done("column_rate");
    window_flits = column_flits[0];
    rate = real'(window_flits) / real'(last_flit_cycle[0] - first_flit_cycle[0] + 1);
    $display("column_rate: column output 0 carried %0.3f flits per cycle", rate);
    if (CHECK_RATES && rate < 0.95) begin
      $display("ERROR column_rate: below 0.95 flits per cycle");
      errors++;
    end
  endtask

  task automatic test_input_rate();
    real worst;
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 24; packet++) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        add_packet(col, col % NUM_VCS, col % TILE_ROWS, packet % NUM_VCS, 8, 1'b1);
      end
    end
    reset_dut();
    run_until_done("input_rate");
    worst = 1.0;
    for (int row = 0; row < TILE_ROWS && row < TILE_COLS; row++) begin
      real rate;
      rate = real'(column_flits[row]) / real'(last_flit_cycle[row] - first_flit_cycle[row] + 1);
      if (rate < worst) begin
        worst = rate;
      end
    end
    $display("input_rate: slowest column output carried %0.3f flits per cycle", worst);
    if (CHECK_RATES && worst < 0.95) begin
      $display("ERROR input_rate: below 0.95 flits per cycle");
      errors++;
    end
  endtask

  // Packets of one input on two arrival VCs to one column VC. The waiting
  // packet is blocked, so only its head is buffered when it takes the VC.
  task automatic test_arrival_vc_switch();
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 16; packet++) begin
      add_packet(0, packet % 2, 0, 0, 8, 1'b1);
    end
    reset_dut();
    run_until_done("arrival_vc_switch");
    $display("arrival_vc_switch: %0.3f flits per cycle on the column VC",
             real'(column_flits[0]) / real'(last_flit_cycle[0] - first_flit_cycle[0] + 1));
  endtask

  // Shares of one column VC among backlogged row inputs
  localparam int SHARE_WARMUP = 200;
  localparam real SHARE_TOLERANCE = 0.05;

  // A window of 900 cycles holds too few 8-flit packets of a class with
  // weight 1 to see 5%, so those cases run longer
  function automatic int share_window(int length);
    return (length == 1) ? 900 : 7200;
  endfunction

  // Every listed row input sends packets of its own class on arrival VC 0 to
  // column VC (0, 0), enough to stay backlogged past the window
  task automatic run_shares(int senders[], int classes[], int length);
    models_on = 1'b0;
    clear_state();
    window_start = SHARE_WARMUP;
    window_end = SHARE_WARMUP + share_window(length);
    foreach (senders[index]) begin
      fixed_class = classes[index];
      for (int packet = 0; packet < (window_end + 400) / length + 2; packet++) begin
        add_packet(senders[index], 0, 0, 0, length, 1'b1);
      end
    end
    fixed_class = -1;
    reset_dut();
    while (cycle < window_end) begin
      @(negedge clk);
    end
    run_until_done("shares");
  endtask

  // The rule of the interface: class c gets W[c] over the sum of W of the
  // waiting classes, and the inputs of one class split that equally
  task automatic check_shares(string name, int senders[], int classes[]);
    int  window;
    int  weight_sum;
    int  class_inputs[NUM_SCLASSES];
    int  total;
    real expected;
    real measured;
    window = window_end - window_start;
    weight_sum = 0;
    total = 0;
    class_inputs = '{default: 0};
    foreach (senders[index]) begin
      class_inputs[classes[index]]++;
      total += window_flits[senders[index]];
    end
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      if (class_inputs[c] != 0) begin
        weight_sum += (cfg_global.class_weight[c] == '0) ? 1 : int'(cfg_global.class_weight[c]);
      end
    end
    $display("%s: %0d flits in %0d cycles", name, total, window);
    if (CHECK_RATES && real'(total) < 0.98 * real'(window)) begin
      $display("ERROR %s: the column output was idle for %0d cycles", name, window - total);
      errors++;
    end
    foreach (senders[index]) begin
      int weight;
      weight = (cfg_global.class_weight[classes[index]] == '0) ? 1
             : int'(cfg_global.class_weight[classes[index]]);
      expected = real'(weight) / real'(weight_sum) / real'(class_inputs[classes[index]]);
      measured = real'(window_flits[senders[index]]) / real'(total);
      $display("%s: row input %0d class %0d share %0.3f, expected %0.3f (%0.3f of it)", name,
               senders[index], classes[index], measured, expected, measured / expected);
      if (measured / expected < 1.0 - SHARE_TOLERANCE || measured / expected > 1.0 + SHARE_TOLERANCE) begin
        $display("ERROR %s: row input %0d outside 5%% of its share", name, senders[index]);
        errors++;
      end
    end
  endtask

  // Class 0 against class 3 from two inputs of the row
  task automatic test_class_shares(int length);
    string name;
    int    senders[] = '{1, TILE_COLS - 2};
    int    classes[] = '{0, 3};
    name = $sformatf("class_shares_%0d", length);
    run_shares(senders, classes, length);
    check_shares(name, senders, classes);
  endtask

  // Every row input on class input % 4
  task automatic test_mixed_classes(int length);
    string name;
    int    senders[] = new[TILE_COLS];
    int    classes[] = new[TILE_COLS];
    foreach (senders[index]) begin
      senders[index] = index;
      classes[index] = index % NUM_SCLASSES;
    end
    name = $sformatf("mixed_classes_%0d", length);
    run_shares(senders, classes, length);
    check_shares(name, senders, classes);
  endtask

  // Equal shares of one class among the senders of the row
  task automatic test_input_shares(int count, int length);
    string name;
    int    senders[] = new[count];
    int    classes[] = new[count];
    foreach (senders[index]) begin
      senders[index] = index;
      classes[index] = 0;
    end
    name = $sformatf("input_shares_%0dx%0d", count, length);
    run_shares(senders, classes, length);
    check_shares(name, senders, classes);
  endtask

  task automatic test_random(int packets);
    models_on = 1'b0;
    clear_state();
    idle_percent = $urandom_range(0, 60);
    drain_percent = $urandom_range(30, 100);
    credit_delay = $urandom_range(1, MAX_CREDIT_DELAY - 1);
    blocked_percent = $urandom_range(0, 5);
    other_column_percent = 50;
    for (int packet = 0; packet < packets; packet++) begin
      add_packet($urandom_range(0, TILE_COLS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(
                 0, TILE_ROWS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(1, MAX_PKT_LEN),
                 ($urandom_range(0, 3) != 0));
    end
    reset_dut();
    run_until_done("random");
    $display("random: %0d flits, idle %0d%%, drain %0d%%, credit delay %0d, blocked %0d%%",
             flits_received, idle_percent, drain_percent, credit_delay, blocked_percent);
  endtask

  // Global reset with flits in every stage, then a fresh run from the first
  // cycle after reset
  task automatic test_reset_in_traffic();
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 200; packet++) begin
      add_packet($urandom_range(0, TILE_COLS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(
                 0, TILE_ROWS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(1, MAX_PKT_LEN),
                 1'b1);
    end
    reset_dut();
    repeat ($urandom_range(20, 200)) @(negedge clk);
    models_on = 1'b0;
    clear_state();
    for (int packet = 0; packet < 200; packet++) begin
      add_packet($urandom_range(0, TILE_COLS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(
                 0, TILE_ROWS - 1), $urandom_range(0, NUM_VCS - 1), $urandom_range(1, MAX_PKT_LEN),
                 1'b1);
    end
    reset_dut();
    run_until_done("reset_in_traffic");
    $display("reset_in_traffic: %0d flits after the reset", flits_received);
  endtask

  initial begin
    int seed;
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
    end
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD_RESET);
    errors = 0;
    next_id = 1;
    models_on = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // The waiting-first case fails today and runs alone, so that it does
    // not hide the other cases of this testbench
    if (WAITING_FIRST_ONLY) begin
      test_waiting_first();
    end else if (SHARES_ONLY) begin
      test_class_shares(1);
      test_class_shares(8);
      test_input_shares(6, 1);
      test_input_shares(6, 8);
      test_mixed_classes(1);
      test_mixed_classes(8);
    end else begin
      test_zero_load();
      test_stream();
      test_handover();
      test_reservation_order();
      test_blocked_owner();
      test_column_rate();
      test_input_rate();
      test_arrival_vc_switch();
      test_reset_in_traffic();
      for (int run = 0; run < 4; run++) begin
        test_random(400);
      end
    end

    if (errors == 0) begin
      $display("PASS %s seed %0d", bench_name, seed);
    end else begin
      $display("FAIL %s seed %0d: %0d errors", bench_name, seed, errors);
    end
    $finish;
  end

endmodule
