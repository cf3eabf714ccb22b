// Input buffer and row-bus arbiter together, random on named seeds, against a packet model
module tb_ibuf_rowbus;
  import klv_pkg::*;

  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;
  localparam int RESET_CYCLES = 8;
  localparam int STALL_LIMIT = 20_000;
  localparam int DRAIN_LIMIT = 100_000;

  // A blocked bit may reach the arbiter's pick a few cycles late, and the pick reaches the row
  // bus two edges later, so a shared slot is an error only after this many blocked cycles
  localparam int BLOCKED_LATENESS = 6;

  // Seeds and their traffic
  typedef struct {
    string name;
    int    cycles;
    int    load;            // percent of cycles with a write
    int    trunc_rate;      // per mille of writes that truncate an open packet first
    int    columns;         // columns in use, from column 0
    int    long_share;      // percent of 33-flit packets, the rest 1 to 12 flits
    int    drain_rate[TILE_COLS];
    int    blocked_rate;    // per mille of cycles that flip a blocked bit
    int    age_threshold;
    bit    big_allotment;   // VC 0 may hold the whole buffer
  } seed_t;

  seed_t seeds[4];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Front side
  logic front_buffer_valid;
  int_flit_t front_buffer_flit;
  logic front_buffer_trunc_valid;
  vc_t front_buffer_trunc_vc;
  logic [NUM_VCS-1:0] buffer_front_release;

  // Between the two units
  logic [NUM_LISTS-1:0] buffer_arbiter_list_valid;
  logic [NUM_LISTS-1:0] buffer_arbiter_list_tail;
  logic buffer_arbiter_bypass_valid;
  int_flit_t buffer_arbiter_bypass_flit;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] buffer_arbiter_error_tail;
  logic buffer_arbiter_read_valid;
  int_flit_t buffer_arbiter_read_flit;
  logic arbiter_buffer_pop;
  logic [LIST_W-1:0] arbiter_buffer_pop_list;
  logic arbiter_buffer_bypass;
  logic buffer_arbiter_early_valid;
  logic [LIST_W-1:0] buffer_arbiter_early_list;
  logic arbiter_buffer_early_valid;
  logic [LIST_W-1:0] arbiter_buffer_early_list;

  // Configuration and row side
  logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] cfg_class_weight;
  logic [AGE_W-1:0] cfg_age_threshold;
  stamp_t age_clock;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked;
  logic input_rowbus_valid;
  int_flit_t input_rowbus_flit;
  stamp_t input_rowbus_stamp;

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
      .cfg_class_weight           (cfg_class_weight),
      .cfg_age_threshold          (cfg_age_threshold),
      .age_clock                  (age_clock),
      .rowbuf_input_credit        (rowbuf_input_credit),
      .rowbuf_input_blocked       (rowbuf_input_blocked),
      .input_rowbus_valid         (input_rowbus_valid),
      .input_rowbus_flit          (input_rowbus_flit),
      .input_rowbus_stamp         (input_rowbus_stamp)
  );

  // Packets as the front wrote them
  int_flit_t packet_flits[int][$];
  int packet_length[int];
  int packet_written[int];
  int packet_sent[int];
  bit packet_truncated[int];
  bit packet_closed[int];
  bit packet_owes_error_tail[int];

  // Model state
  int next_packet;
  int open_packet[NUM_VCS];
  int list_order[NUM_LISTS][$];
  int pair_open[TILE_COLS][NUM_VCS];
  int held[NUM_VCS];
  int held_total;
  int allotment[NUM_VCS];
  longint written_flits[NUM_VCS];
  longint released_flits[NUM_VCS];
  longint rowbus_flits[NUM_VCS];
  int rowbuf_queue[TILE_COLS][NUM_VCS][$];
  int blocked_run[TILE_COLS][NUM_VCS];
  int errors;
  int cycle;
  int last_rowbus_cycle;
  longint total_rowbus;
  longint total_error_tails;
  longint total_marked;
  longint total_early;
  longint shared_arrivals;
  longint late_blocked_arrivals;
  int most_shared;
  int most_held;
  int writing;
  seed_t seed;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL %s cycle %0d: %s", seed.name, cycle, message);
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int list_of(input int column, input int vc, input int sclass);
    return (column * NUM_VCS + vc) * NUM_SCLASSES + sclass;
  endfunction

  function automatic int_flit_t make_flit(input int id, input int index, input int column,
                                          input int vc, input int sclass, input int length);
    int_flit_t flit;
    flit = '0;
    flit.head = index == 0;
    flit.tail = index == length - 1;
    flit.vc = vc_t'(vc);
    flit.out_vc = vc_t'($urandom % NUM_VCS);
    flit.out_port = port_t'(random_range(0, TILE_ROWS - 1) * TILE_COLS + column);
    flit.sclass = sclass_t'(sclass);
    flit.data = {$urandom, $urandom, $urandom, 8'(index), 32'(id)};
    return flit;
  endfunction

  // A new packet on one VC; its body repeats the head's route and class
  function automatic int new_packet(input int vc);
    int id;
    int length;
    int column;
    int sclass;
    int_flit_t flit;
    id = ++next_packet;
    length = (random_range(1, 100) <= seed.long_share) ? MAX_PKT_LEN : random_range(1, 12);
    column = random_range(0, seed.columns - 1);
    sclass = random_range(0, NUM_SCLASSES - 1);
    packet_flits[id] = {};
    for (int k = 0; k < length; k++) begin
      flit = make_flit(id, k, column, vc, sclass, length);
      if (k > 0) begin
        flit.out_vc = packet_flits[id][0].out_vc;
        flit.out_port = packet_flits[id][0].out_port;
      end
      packet_flits[id].push_back(flit);
    end
    packet_length[id] = length;
    packet_written[id] = 0;
    packet_sent[id] = 0;
    packet_truncated[id] = 1'b0;
    packet_closed[id] = 1'b0;
    packet_owes_error_tail[id] = 1'b0;
    list_order[list_of(column, vc, sclass)].push_back(id);
    return id;
  endfunction

  function automatic int column_of(input int id);
    return int'(packet_flits[id][0].out_port) % TILE_COLS;
  endfunction

  // Row bus: order per list, contiguity per (column, VC), intact flits
  function automatic void check_rowbus(input int_flit_t flit);
    int id;
    int index;
    int column;
    int vc;
    int list;
    int_flit_t expected;
    bit last_written;

    column = int'(flit.out_port) % TILE_COLS;
    vc = int'(flit.vc);
    rowbus_flits[vc]++;
    total_rowbus++;
    last_rowbus_cycle = cycle;
    id = int'(flit.data[31:0]);
    index = int'(flit.data[39:32]);

    // Error tail of a truncated packet whose flits had all been read
    if (id == 0) begin
      total_error_tails++;
      id = pair_open[column][vc];
      if (flit.head || !flit.tail || !flit.poison || flit.data != '0) begin
        fail($sformatf("flit without a packet on column %0d vc %0d: head %b tail %b poison %b",
                       column, vc, flit.head, flit.tail, flit.poison));
      end else if (id == 0) begin
        fail($sformatf("error tail on column %0d vc %0d with no open packet", column, vc));
      end else if (!packet_truncated[id] || packet_sent[id] != packet_written[id]) begin
        fail($sformatf("error tail for packet %0d, truncated %b, %0d of %0d written flits sent",
                       id, packet_truncated[id], packet_sent[id], packet_written[id]));
      end else begin
        packet_closed[id] = 1'b1;
        packet_owes_error_tail[id] = 1'b0;
        pair_open[column][vc] = 0;
      end
      return;
    end

    if (!packet_flits.exists(id)) begin
      fail($sformatf("unknown packet %0d on the row bus", id));
      return;
    end
    if (packet_closed[id] || index != packet_sent[id] || index >= packet_written[id]) begin
      fail($sformatf("packet %0d flit %0d out of order: %0d sent, %0d written, closed %b", id,
                     index, packet_sent[id], packet_written[id], packet_closed[id]));
      return;
    end
    expected = packet_flits[id][index];
    last_written = packet_truncated[id] && index == packet_written[id] - 1;

    // The last written flit of a truncated packet may carry the error mark
    if (last_written && flit.tail && flit.poison && !expected.tail) begin
      expected.tail = 1'b1;
      expected.poison = 1'b1;
      total_marked++;
    end
    if (flit != expected) begin
      fail($sformatf("packet %0d flit %0d differs: head %b tail %b poison %b port %0d vc %0d",
                     id, index, flit.head, flit.tail, flit.poison, flit.out_port, flit.vc));
    end

    if (flit.head) begin
      list = list_of(column, vc, int'(expected.sclass));
      if (pair_open[column][vc] != 0) begin
        fail($sformatf("head of packet %0d while packet %0d is open on column %0d vc %0d", id,
                       pair_open[column][vc], column, vc));
      end
      if (list_order[list].size() == 0 || list_order[list][0] != id) begin
        fail($sformatf("head of packet %0d out of its list order (front %0d)", id,
                       (list_order[list].size() == 0) ? 0 : list_order[list][0]));
      end else begin
        void'(list_order[list].pop_front());
      end
      pair_open[column][vc] = id;
    end else if (pair_open[column][vc] != id) begin
      fail($sformatf("flit %0d of packet %0d inside packet %0d on column %0d vc %0d", index, id,
                     pair_open[column][vc], column, vc));
    end

    packet_sent[id]++;
    if (flit.tail) begin
      packet_closed[id] = 1'b1;
      pair_open[column][vc] = 0;
    end else if (last_written) begin
      packet_owes_error_tail[id] = 1'b1;
    end
  endfunction

  // Row buffers: the credit rule at every arrival
  function automatic void row_arrival(input int_flit_t flit);
    int column;
    int vc;
    int shared;
    int total;
    column = int'(flit.out_port) % TILE_COLS;
    vc = int'(flit.vc);
    if (rowbuf_queue[column][vc].size() > 0 && blocked_run[column][vc] >= BLOCKED_LATENESS) begin
      fail($sformatf("column %0d vc %0d took a shared slot after %0d blocked cycles", column, vc,
                     blocked_run[column][vc]));
    end
    if (rowbuf_queue[column][vc].size() > 0) begin
      shared_arrivals++;
      if (blocked_run[column][vc] > 0) late_blocked_arrivals++;
    end
    rowbuf_queue[column][vc].push_back(1);
    shared = 0;
    total = 0;
    for (int u = 0; u < NUM_VCS; u++) begin
      total += rowbuf_queue[column][u].size();
      if (rowbuf_queue[column][u].size() > 1) shared += rowbuf_queue[column][u].size() - 1;
    end
    if (shared > most_shared) most_shared = shared;
    if (shared > SHARED_SLOTS || total > RBUF_DEPTH) begin
      fail($sformatf("row buffer of column %0d holds %0d flits, %0d shared", column, total,
                     shared));
    end
  endfunction

  // RAM picks whose slot the input buffer had in its read address registers already
  always @(negedge clk) begin
    if (rst_n && arbiter_buffer_pop && buffer_arbiter_early_valid
        && arbiter_buffer_pop_list == buffer_arbiter_early_list) begin
      total_early++;
    end
  end

  // One write of the front, and perhaps a truncation before it
  task automatic front_step(input bit closing);
    int candidates[$];
    int vc;
    int id;
    int index;
    int_flit_t flit;

    front_buffer_valid <= 1'b0;
    front_buffer_trunc_valid <= 1'b0;

    if (!closing && $urandom % 1000 < seed.trunc_rate) begin
      for (int v = 0; v < NUM_VCS; v++) if (open_packet[v] != 0) candidates.push_back(v);
      if (candidates.size() > 0) begin
        vc = candidates[$urandom % candidates.size()];
        id = open_packet[vc];
        packet_truncated[id] = 1'b1;
        open_packet[vc] = 0;
        front_buffer_trunc_valid <= 1'b1;
        front_buffer_trunc_vc <= vc_t'(vc);
      end
      candidates = {};
    end

    if ($urandom % 100 >= seed.load || held_total >= IBUF_DEPTH) return;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (held[v] >= allotment[v]) continue;
      if (closing && open_packet[v] == 0) continue;
      candidates.push_back(v);
    end
    if (candidates.size() == 0) return;
    vc = candidates[$urandom % candidates.size()];
    if (open_packet[vc] == 0) open_packet[vc] = new_packet(vc);
    id = open_packet[vc];
    index = packet_written[id];
    flit = packet_flits[id][index];
    packet_written[id]++;
    if (flit.tail) open_packet[vc] = 0;
    held[vc]++;
    held_total++;
    if (held_total > most_held) most_held = held_total;
    written_flits[vc]++;
    front_buffer_valid <= 1'b1;
    front_buffer_flit <= flit;
  endtask

  // One cycle: observe the outputs of the last cycle, then drive the next
  task automatic tick(input bit closing);
    @(posedge clk);
    cycle++;
    age_clock <= age_clock + 1'b1;

    // Releases to the front, never ahead of the flits on the row bus
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!buffer_front_release[v]) continue;
      released_flits[v]++;
      held[v]--;
      held_total--;
      if (held[v] < 0) fail($sformatf("vc %0d released more slots than were written", v));
    end

    if (input_rowbus_valid) begin
      check_rowbus(input_rowbus_flit);
      row_arrival(input_rowbus_flit);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (released_flits[v] > rowbus_flits[v] + 2) begin
        fail($sformatf("vc %0d released %0d slots with %0d flits on the row bus", v,
                       released_flits[v], rowbus_flits[v]));
      end
    end

    // Row buffers drain at their own rates, and blocked bits come and go
    for (int c = 0; c < TILE_COLS; c++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        blocked_run[c][v] = rowbuf_input_blocked[c][v] ? blocked_run[c][v] + 1 : 0;
        if (rowbuf_queue[c][v].size() > 0 && $urandom % 100 < seed.drain_rate[c]) begin
          void'(rowbuf_queue[c][v].pop_front());
          rowbuf_input_credit[c][v] <= 1'b1;
        end else begin
          rowbuf_input_credit[c][v] <= 1'b0;
        end
        if (closing) rowbuf_input_blocked[c][v] <= 1'b0;
        else if ($urandom % 1000 < seed.blocked_rate) begin
          rowbuf_input_blocked[c][v] <= !rowbuf_input_blocked[c][v];
        end
      end
    end

    front_step(closing);
  endtask

  function automatic int packets_open();
    int count;
    count = 0;
    foreach (packet_closed[id]) if (!packet_closed[id]) count++;
    return count;
  endfunction

  task automatic run_seed(input seed_t chosen);
    int seed_value;
    int waited;

    seed = chosen;
    seed_value = 0;
    for (int k = 0; k < seed.name.len(); k++) seed_value = seed_value * 31 + int'(seed.name[k]);
    void'($urandom(seed_value));

    // Model and inputs to their reset state
    packet_flits.delete();
    packet_length.delete();
    packet_written.delete();
    packet_sent.delete();
    packet_truncated.delete();
    packet_closed.delete();
    packet_owes_error_tail.delete();
    next_packet = 0;
    held_total = 0;
    total_rowbus = 0;
    total_error_tails = 0;
    total_marked = 0;
    total_early = 0;
    shared_arrivals = 0;
    late_blocked_arrivals = 0;
    most_shared = 0;
    most_held = 0;
    for (int l = 0; l < NUM_LISTS; l++) list_order[l] = {};
    for (int v = 0; v < NUM_VCS; v++) begin
      open_packet[v] = 0;
      held[v] = 0;
      written_flits[v] = 0;
      released_flits[v] = 0;
      rowbus_flits[v] = 0;
      allotment[v] = (seed.big_allotment && v == 0) ? IBUF_DEPTH : random_range(2, 64);
    end
    for (int c = 0; c < TILE_COLS; c++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        pair_open[c][v] = 0;
        rowbuf_queue[c][v] = {};
        blocked_run[c][v] = 0;
      end
    end
    for (int s = 0; s < NUM_SCLASSES; s++) cfg_class_weight[s] <= WEIGHT_W'(random_range(1, 8));
    cfg_age_threshold <= AGE_W'(seed.age_threshold);
    front_buffer_valid <= 1'b0;
    front_buffer_flit <= '0;
    front_buffer_trunc_valid <= 1'b0;
    front_buffer_trunc_vc <= '0;
    rowbuf_input_credit <= '0;
    rowbuf_input_blocked <= '0;
    age_clock <= '0;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    cycle = 0;
    last_rowbus_cycle = 0;

    // Random traffic, then the open packets are finished and everything drains
    repeat (seed.cycles) begin
      tick(1'b0);
      if (cycle - last_rowbus_cycle > STALL_LIMIT) begin
        fail($sformatf("no flit on the row bus for %0d cycles", STALL_LIMIT));
        break;
      end
    end
    for (int c = 0; c < TILE_COLS; c++) seed.drain_rate[c] = 100;
    seed.load = 100;
    waited = 0;
    while (packets_open() != 0 && waited++ < DRAIN_LIMIT) tick(1'b1);
    repeat (8) tick(1'b1);

    // Nothing lost, duplicated or left
    if (packets_open() != 0) fail($sformatf("%0d packets never closed on the row bus", packets_open()));
    foreach (packet_closed[id]) begin
      if (packet_sent[id] != packet_written[id]) begin
        fail($sformatf("packet %0d: %0d of %0d written flits sent", id, packet_sent[id],
                       packet_written[id]));
      end
    end
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (list_order[l].size() != 0) fail($sformatf("list %0d still expects packets", l));
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (released_flits[v] != written_flits[v] || held[v] != 0) begin
        fail($sformatf("vc %0d: %0d slots released of %0d written", v, released_flits[v],
                       written_flits[v]));
      end
    end
    if (buffer_arbiter_list_valid != '0) fail("a list is still valid after the drain");
    $display("seed %s: %0d packets, %0d row-bus flits, %0d error tails, %0d marked tails",
             seed.name, next_packet, total_rowbus, total_error_tails, total_marked);
    $display("seed %s: %0d RAM picks read early", seed.name, total_early);
    $display("%s", $sformatf({"seed %s: %0d flits took a shared row-buffer slot, %0d of them ",
                              "within %0d cycles of a blocked bit rising; at most %0d shared ",
                              "slots in use and %0d input slots held"}, seed.name,
                             shared_arrivals, late_blocked_arrivals, BLOCKED_LATENESS,
                             most_shared, most_held));
  endtask

  initial begin
    int failed_before;

    seeds[0] = '{name: "steady", cycles: 30_000, load: 90, trunc_rate: 4, columns: TILE_COLS,
                 long_share: 30, drain_rate: '{default: 50}, blocked_rate: 5,
                 age_threshold: AGE_THRESHOLD_RESET, big_allotment: 1'b0};
    seeds[1] = '{name: "crowded", cycles: 30_000, load: 100, trunc_rate: 2, columns: 3,
                 long_share: 50, drain_rate: '{3, 20, 100, 100, 100, 100, 100, 100},
                 blocked_rate: 20, age_threshold: AGE_THRESHOLD_RESET, big_allotment: 1'b1};
    seeds[2] = '{name: "escalating", cycles: 30_000, load: 95, trunc_rate: 4,
                 columns: TILE_COLS, long_share: 20,
                 drain_rate: '{20, 100, 40, 100, 70, 100, 30, 100}, blocked_rate: 10,
                 age_threshold: 64, big_allotment: 1'b0};
    seeds[3] = '{name: "lone", cycles: 30_000, load: 30, trunc_rate: 20, columns: 1,
                 long_share: 60, drain_rate: '{default: 25}, blocked_rate: 10,
                 age_threshold: AGE_THRESHOLD_RESET, big_allotment: 1'b0};

    errors = 0;
    foreach (seeds[k]) begin
      failed_before = errors;
      run_seed(seeds[k]);
      $display("TEST ibuf_rowbus SEED %s %s", seeds[k].name,
               (errors == failed_before) ? "PASS" : "FAIL");
    end
    if (errors == 0) $display("TEST ibuf_rowbus PASS");
    else $display("TEST ibuf_rowbus FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
