// Input buffer, row-bus arbiter, one tile switch and one tile output: owner and follower streams
module tb_ibuf_tile_stream;
  import klv_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int INPUT_COL = 2;
  localparam int OUTPUT_ROW = 1;
  localparam int OUT_PORT = OUTPUT_ROW * TILE_COLS;
  localparam int OUT_VC = 3;
  localparam int LINK_RETURN = 10;
  localparam int SETTLE_CYCLES = 100;
  localparam int STREAM_LIMIT = 2_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  stamp_t stamp_clock = '0;
  always @(posedge clk) stamp_clock <= stamp_clock + stamp_t'(1);

  cfg_global_t cfg_global;
  cfg_port_t cfg_port;

  // Front side of the input
  logic front_buffer_valid;
  int_flit_t front_buffer_flit;
  logic [NUM_VCS-1:0] buffer_front_release;

  // Between the input buffer and the arbiter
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

  // Row of tiles, of which only tile column 0 is present
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbus_lift;
  logic input_rowbus_valid;
  int_flit_t input_rowbus_flit;
  stamp_t input_rowbus_stamp;

  logic [TILE_COLS-1:0] rowbus_valid;
  int_flit_t [TILE_COLS-1:0] rowbus_flit;
  stamp_t [TILE_COLS-1:0] rowbus_stamp;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] switch_lift;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_credit;
  logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_blocked;

  // Column channels between the switch and the output
  logic [TILE_ROWS-1:0] colch_valid;
  int_flit_t [TILE_ROWS-1:0] colch_flit;
  stamp_t [TILE_ROWS-1:0] colch_stamp;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] colch_lifted;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] switch_colbuf_credit;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] switch_colbuf_blocked;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] output_colbuf_credit;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] output_colbuf_blocked;
  logic [TILE_ROWS-1:0] output_colch_valid;
  int_flit_t [TILE_ROWS-1:0] output_colch_flit;
  stamp_t [TILE_ROWS-1:0] output_colch_stamp;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] output_colch_reqcount;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] output_colch_lifted;

  // Link
  logic tx_valid;
  logic tx_head;
  logic tx_tail;
  logic tx_poison;
  vc_t tx_vc;
  logic [FLIT_W-1:0] tx_data;
  logic [NUM_VCS-1:0] tx_credit;

  klv_input_buffer u_input_buffer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (1'b0),
      .front_buffer_valid         (front_buffer_valid),
      .front_buffer_flit          (front_buffer_flit),
      .front_buffer_trunc_valid   (1'b0),
      .front_buffer_trunc_vc      ('0),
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
      .cfg_class_weight           (cfg_global.class_weight),
      .cfg_age_threshold          (cfg_global.age_threshold),
      .age_clock                  (stamp_clock),
      .rowbuf_input_credit        (rowbuf_input_credit),
      .rowbuf_input_blocked       (rowbuf_input_blocked),
      .input_rowbus_valid         (input_rowbus_valid),
      .input_rowbus_flit          (input_rowbus_flit),
`ifdef TB_INPUT_WITHOUT_LIFT
      .input_rowbus_stamp         (input_rowbus_stamp)
`else
      .input_rowbus_stamp         (input_rowbus_stamp),
      .rowbus_lift                (rowbus_lift)
`endif
  );

`ifdef TB_INPUT_WITHOUT_LIFT
  assign rowbus_lift = '0;
`endif

  // The input sits at column INPUT_COL of row 0 and the other inputs of the row are idle
  always_comb begin
    rowbus_valid = '0;
    rowbus_flit = '0;
    rowbus_stamp = '0;
    switch_lift = '0;
    rowbus_valid[INPUT_COL] = input_rowbus_valid;
    rowbus_flit[INPUT_COL] = input_rowbus_flit;
    rowbus_stamp[INPUT_COL] = input_rowbus_stamp;
    switch_lift[INPUT_COL] = rowbus_lift[0];
    rowbuf_input_credit = '0;
    rowbuf_input_blocked = '0;
    rowbuf_input_credit[0] = rowbuf_credit[INPUT_COL];
    rowbuf_input_blocked[0] = rowbuf_blocked[INPUT_COL];
  end

  klv_tile_switch u_tile_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_row      ('0),
      .tile_col      ('0),
      .cfg_global    (cfg_global),
      .rowbus_valid  (rowbus_valid),
      .rowbus_flit   (rowbus_flit),
      .rowbus_stamp  (rowbus_stamp),
      .rowbus_lift   (switch_lift),
      .age_cutoff    (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .rowbuf_credit (rowbuf_credit),
      .rowbuf_blocked(rowbuf_blocked),
      .colch_valid   (colch_valid),
      .colch_flit    (colch_flit),
      .colch_stamp   (colch_stamp),
      .colch_reqcount(colch_reqcount),
      .colch_lifted  (colch_lifted),
      .colbuf_credit (switch_colbuf_credit),
      .colbuf_blocked(switch_colbuf_blocked),
      .switch_busy   ()
  );

  // The switch is tile row 0, so it feeds column channel 0 of output row OUTPUT_ROW
  always_comb begin
    output_colch_valid = '0;
    output_colch_flit = '0;
    output_colch_stamp = '0;
    output_colch_reqcount = '0;
    output_colch_lifted = '0;
    output_colch_valid[0] = colch_valid[OUTPUT_ROW];
    output_colch_flit[0] = colch_flit[OUTPUT_ROW];
    output_colch_stamp[0] = colch_stamp[OUTPUT_ROW];
    output_colch_reqcount[0] = colch_reqcount[OUTPUT_ROW];
    output_colch_lifted[0] = colch_lifted[OUTPUT_ROW];
    switch_colbuf_credit = '0;
    switch_colbuf_blocked = '0;
    switch_colbuf_credit[OUTPUT_ROW] = output_colbuf_credit[0];
    switch_colbuf_blocked[OUTPUT_ROW] = output_colbuf_blocked[0];
  end

  klv_tile_output u_tile_output (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_up              (1'b1),
      .fault_drain          (1'b0),
      .output_fault_starved (),
      .output_fault_activity(),
      .output_fault_busy    (),
      .cfg_global           (cfg_global),
      .cfg_port             (cfg_port),
      .output_event         (),
      .colch_valid          (output_colch_valid),
      .colch_flit           (output_colch_flit),
      .colch_stamp          (output_colch_stamp),
      .colch_reqcount       (output_colch_reqcount),
      .colch_lifted         (output_colch_lifted),
      .age_cutoff           (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .colbuf_credit        (output_colbuf_credit),
      .colbuf_blocked       (output_colbuf_blocked),
      .tx_valid             (tx_valid),
      .tx_head              (tx_head),
      .tx_tail              (tx_tail),
      .tx_poison            (tx_poison),
      .tx_vc                (tx_vc),
      .tx_data              (tx_data),
      .tx_credit            (tx_credit),
      .cong_estimate        ()
  );

  // Packets, one per arrival VC
  int_flit_t packet_flits[NUM_VCS][$];
  int written[NUM_VCS];
  int held[NUM_VCS];
  int release_due[$];
  int release_vc[$];
  int received[NUM_VCS];
  int first_cycle[NUM_VCS];
  int last_cycle[NUM_VCS];
  int cycle;
  int errors;
  bit credits_on;
  bit trace;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic void make_packet(input int vc, input int sclass);
    int_flit_t flit;
    packet_flits[vc] = {};
    for (int k = 0; k < MAX_PKT_LEN; k++) begin
      flit = '0;
      flit.head = k == 0;
      flit.tail = k == MAX_PKT_LEN - 1;
      flit.vc = vc_t'(vc);
      flit.out_vc = vc_t'(OUT_VC);
      flit.out_port = port_t'(OUT_PORT);
      flit.sclass = sclass_t'(sclass);
      flit.data = FLIT_W'({8'(k), 8'(vc + 1)});
      packet_flits[vc].push_back(flit);
    end
  endfunction

  // One cycle, driven and observed at the falling edge
  task automatic tick(input int order);
    int vc;
    int candidates[$];
    int id;
    int index;
    @(negedge clk);
    cycle++;

    // Link credits come back to the sender a round trip after a slot is released
    for (int v = 0; v < NUM_VCS; v++) begin
      if (buffer_front_release[v]) begin
        release_due.push_back(cycle + LINK_RETURN);
        release_vc.push_back(v);
      end
    end
    while (release_due.size() > 0 && release_due[0] <= cycle) begin
      void'(release_due.pop_front());
      held[release_vc.pop_front()]--;
    end

    if (trace && credits_on) begin
      $display("trace %0d: pick %b/%0d bypass %b rowbus %b vc %0d flit %0d | credit %b blocked %b | colch %b vc %0d flit %0d | tx %b vc %0d flit %0d",
               cycle, arbiter_buffer_pop, arbiter_buffer_pop_list, arbiter_buffer_bypass,
               input_rowbus_valid, input_rowbus_flit.vc, input_rowbus_flit.data[15:8],
               rowbuf_credit[INPUT_COL][1:0], rowbuf_blocked[INPUT_COL][1:0],
               colch_valid[OUTPUT_ROW], colch_flit[OUTPUT_ROW].vc,
               colch_flit[OUTPUT_ROW].data[15:8], tx_valid, int'(tx_data[7:0]) - 1,
               tx_data[15:8]);
    end

    // Output link
    if (tx_valid) begin
      id = int'(tx_data[7:0]) - 1;
      index = int'(tx_data[15:8]);
      if (id < 0 || id >= 2 || index != received[id]) begin
        fail($sformatf("flit %0d of packet %0d out of order", index, id));
      end else begin
        if (index == 0) first_cycle[id] = cycle;
        if (index == MAX_PKT_LEN - 1) last_cycle[id] = cycle;
        received[id]++;
      end
      if (int'(tx_vc) != OUT_VC) fail($sformatf("flit on link VC %0d", tx_vc));
    end
    tx_credit = '0;
    tx_credit[OUT_VC] = credits_on;

    // Sender: one flit per cycle against the input's allotment, VCs in turn or one after
    // the other
    front_buffer_valid = 1'b0;
    for (int v = 0; v < 2; v++) begin
      if (written[v] < MAX_PKT_LEN && held[v] < ALLOTMENT_RESET) candidates.push_back(v);
    end
    if (candidates.size() > 0) begin
      vc = (order == 0 && candidates.size() == 2) ? (cycle % 2) : candidates[0];
      front_buffer_valid = 1'b1;
      front_buffer_flit = packet_flits[vc][written[vc]];
      written[vc]++;
      held[vc]++;
    end
  endtask

  task automatic run_case(input string name, input int order, input int class_zero,
                          input int class_one);
    int owner;
    int follower;
    int owner_span;
    int follower_span;
    int gap;
    int failed_before;

    failed_before = errors;
    make_packet(0, class_zero);
    make_packet(1, class_one);
    for (int v = 0; v < NUM_VCS; v++) begin
      written[v] = 0;
      held[v] = 0;
      received[v] = 0;
      first_cycle[v] = -1;
      last_cycle[v] = -1;
    end
    release_due = {};
    release_vc = {};
    credits_on = 1'b0;
    front_buffer_valid = 1'b0;
    front_buffer_flit = '0;
    tx_credit = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Pile-up with no link credit, then one credit per cycle
    while (written[0] + written[1] < 2 * MAX_PKT_LEN && cycle < STREAM_LIMIT) tick(order);
    repeat (SETTLE_CYCLES) tick(order);
    $display("case %s: %0d and %0d flits written before the credits, %0d and %0d held", name,
             written[0], written[1], held[0], held[1]);
    credits_on = 1'b1;
    while (received[0] + received[1] < 2 * MAX_PKT_LEN && cycle < STREAM_LIMIT + 1000) begin
      tick(order);
    end
    credits_on = 1'b0;
    repeat (8) tick(order);

    if (received[0] != MAX_PKT_LEN || received[1] != MAX_PKT_LEN) begin
      fail($sformatf("received %0d and %0d flits", received[0], received[1]));
    end else begin
      owner = (first_cycle[0] < first_cycle[1]) ? 0 : 1;
      follower = 1 - owner;
      owner_span = last_cycle[owner] - first_cycle[owner] + 1;
      follower_span = last_cycle[follower] - first_cycle[follower] + 1;
      gap = first_cycle[follower] - last_cycle[owner] - 1;
      $display("case %s: owner vc %0d %0d flits in %0d cycles, follower %0d cycles later, %0d flits in %0d cycles",
               name, owner, MAX_PKT_LEN, owner_span, gap, MAX_PKT_LEN, follower_span);
      if (owner_span != MAX_PKT_LEN) fail($sformatf("owner took %0d cycles", owner_span));
      // The follower may lose one cycle when it unblocks, to the RAM address register
      if (follower_span > MAX_PKT_LEN + 1) begin
        fail($sformatf("follower took %0d cycles", follower_span));
      end
      if (gap != 0) fail($sformatf("follower started %0d cycles after the owner", gap));
    end
    $display("TEST ibuf_tile_stream CASE %s %s", name, (errors == failed_before) ? "PASS" : "FAIL");
  endtask

  initial begin
    trace = $test$plusargs("trace");
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
    end
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD_RESET);
    cfg_port = '0;
    errors = 0;

    run_case("interleaved", 0, 0, 0);
    run_case("in_turn", 1, 0, 0);
    run_case("interleaved_classes", 0, 1, 2);
    run_case("in_turn_classes", 1, 2, 1);

    if (errors == 0) $display("TEST ibuf_tile_stream PASS");
    else $display("TEST ibuf_tile_stream FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
