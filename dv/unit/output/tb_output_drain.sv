// Output slice in and out of drain mode with picks in flight, against a partner that checks credits
module tb_output_drain;
  import klv_pkg::*;

  localparam int R = TILE_ROWS;
  localparam int V = NUM_VCS;
  localparam int SETTLE_LIMIT = 20000;
  localparam int QUIET_CYCLES = 40;

  typedef struct {
    int serial;
    int index;
    int length;
  } tb_flit_t;

  // DUT ports
  logic                                            clk;
  logic                                            rst_n;
  logic                                            link_up;
  logic                                            fault_drain;
  logic                                            fault_busy;
  cfg_global_t                                     cfg_global;
  out_event_t                                      output_event;
  logic        [     R-1:0]                        colch_valid;
  int_flit_t   [     R-1:0]                        colch_flit;
  logic        [     R-1:0][V-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic        [     R-1:0][V-1:0]                 colbuf_credit;
  logic        [     R-1:0][V-1:0]                 colbuf_blocked;
  logic                                            tx_valid;
  logic                                            tx_head;
  logic                                            tx_tail;
  logic                                            tx_poison;
  vc_t                                             tx_vc;
  logic        [FLIT_W-1:0]                        tx_data;
  logic        [     V-1:0]                        tx_credit;

  /* verilator lint_off PINCONNECTEMPTY */
  klv_tile_output u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_up              (link_up),
      .fault_drain          (fault_drain),
      .output_fault_starved (),
      .output_fault_activity(),
      .output_fault_busy    (fault_busy),
      .cfg_global           (cfg_global),
      .cfg_port             ('0),
      .output_event         (output_event),
      .colch_valid          (colch_valid),
      .colch_flit           (colch_flit),
      .colch_stamp          ({R{stamp_clock}}),
      .colch_reqcount       (colch_reqcount),
      .colch_lifted         ('0),
      .age_cutoff           (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .colbuf_credit        (colbuf_credit),
      .colbuf_blocked       (colbuf_blocked),
      .tx_valid             (tx_valid),
      .tx_head              (tx_head),
      .tx_tail              (tx_tail),
      .tx_poison            (tx_poison),
      .tx_vc                (tx_vc),
      .tx_data              (tx_data),
      .tx_credit            (tx_credit),
      .cong_estimate        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #1 clk = ~clk;

  stamp_t stamp_clock = '0;

  always @(posedge clk) stamp_clock <= stamp_clock + stamp_t'(1);

  // Senders, one per row
  tb_flit_t pending          [R] [V] [$];
  int       occupancy        [R] [V];
  int       inject_percent;

  // Partner: credits it has granted and not seen used, and flits it holds
  int       allotment        [V];
  int       granted          [V];
  int       held_release     [V] [$];
  bit       credit_stop;
  int       return_delay_max;

  // Link scoreboard
  bit       vc_open          [V];
  int       open_serial      [V];
  int       open_next        [V];

  // Totals per VC
  int       injected         [V];
  int       sent_data        [V];
  int       error_tails      [V];
  int       flit_events      [V];
  int       drain_events     [V];
  int       down_events      [V];

  int       cycle;
  int       next_serial;
  int       errors;
  int       drains;

  // Counter events, taken at the clock edge because link_up changes at the negative edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < V; w++) begin
        flit_events[w] += int'(output_event.flit[w]);
        drain_events[w] += int'(output_event.drain_discard[w]);
        down_events[w] += int'(output_event.link_down_discard[w]);
      end
    end
  end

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
    for (int index = 0; index < length; index++) begin
      pending[row][vc].push_back('{next_serial, index, length});
    end
    injected[vc] += length;
    next_serial++;
  endtask

  task automatic add_traffic(int packets, int max_length);
    for (int packet = 0; packet < packets; packet++) begin
      add_packet(random_range(0, R - 1), random_range(0, V - 1), random_range(1, max_length));
    end
  endtask

  // The partner forgets its link state when the link goes down
  task automatic partner_reset();
    for (int w = 0; w < V; w++) begin
      granted[w] = 0;
      held_release[w].delete();
      vc_open[w] = 1'b0;
    end
  endtask

  // The partner takes a flit on a credit it granted, or drops it without one
  function automatic bit take_credit(int vc);
    if (granted[vc] == 0) begin
      return 1'b0;
    end
    granted[vc]--;
    held_release[vc].push_back(cycle + random_range(1, return_delay_max));
    return 1'b1;
  endfunction

  // An error tail closes the open packet of its VC, and needs no credit
  task automatic receive_error_tail();
    int vc;
    vc = int'(tx_vc);
    void'(take_credit(vc));
    if (!vc_open[vc]) begin
      error($sformatf("error tail on VC %0d with no packet open", vc));
    end
    if (tx_data != '0) begin
      error($sformatf("error tail on VC %0d carries data", vc));
    end
    vc_open[vc] = 1'b0;
    error_tails[vc]++;
  endtask

  // A data flit needs a credit and the next place in the packet open on its VC
  task automatic receive_flit();
    int vc;
    int row;
    int serial;
    int index;
    int length;
    vc = int'(tx_vc);
    row = int'(tx_data[31:24]);
    serial = int'(tx_data[15:0]);
    index = int'(tx_data[23:16]);
    length = int'(tx_data[47:40]);
    sent_data[vc]++;

    if (!take_credit(vc)) begin
      error($sformatf("flit %0d.%0d on VC %0d without a credit", serial, index, vc));
    end
    if (int'(tx_data[39:32]) != vc || row >= R) begin
      error($sformatf("flit tag row %0d VC %0d on tx VC %0d", row, tx_data[39:32], vc));
      return;
    end
    if (tx_data !== pattern(serial, index, row, vc, length)) begin
      error($sformatf("data of %0d.%0d corrupted", serial, index));
    end
    if (tx_head != (index == 0) || tx_tail != (index == length - 1) || tx_poison) begin
      error($sformatf(
            "framing of %0d.%0d: head %b tail %b poison %b",
            serial,
            index,
            tx_head,
            tx_tail,
            tx_poison
            ));
    end

    if (index == 0) begin
      if (vc_open[vc]) begin
        error($sformatf("head of %0d inside packet %0d on VC %0d", serial, open_serial[vc], vc));
      end
    end else if (!vc_open[vc] || open_serial[vc] != serial || open_next[vc] != index) begin
      error($sformatf(
            "flit %0d.%0d on VC %0d outside its packet (open %b, %0d.%0d)",
            serial,
            index,
            vc,
            vc_open[vc],
            open_serial[vc],
            open_next[vc]
            ));
    end
    vc_open[vc] = (index != length - 1);
    open_serial[vc] = serial;
    open_next[vc] = index + 1;
  endtask

  // Everything that happens at one negative edge
  task automatic step();
    cycle++;

    if (tx_valid && link_up) begin
      if (tx_tail && tx_poison && !tx_head) begin
        receive_error_tail();
      end else begin
        receive_flit();
      end
    end

    // Credits from the partner
    tx_credit = '0;
    if (link_up) begin
      for (int w = 0; w < V; w++) begin
        if (held_release[w].size() > 0 && held_release[w][0] <= cycle) begin
          void'(held_release[w].pop_front());
        end
        if (!credit_stop && granted[w] + held_release[w].size() < allotment[w]) begin
          tx_credit[w] = 1'b1;
          granted[w]++;
        end
      end
    end

    // Column channel senders under the reserved-slot rule
    for (int k = 0; k < R; k++) begin
      int shared;
      int candidates[$];
      for (int w = 0; w < V; w++) begin
        occupancy[k][w] -= int'(colbuf_credit[k][w]);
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
      if (candidates.size() > 0 && int'($urandom_range(99)) < inject_percent) begin
        int w;
        tb_flit_t flit;
        w = candidates[$urandom_range(candidates.size()-1)];
        flit = pending[k][w].pop_front();
        colch_valid[k] = 1'b1;
        colch_flit[k] = '0;
        colch_flit[k].head = (flit.index == 0);
        colch_flit[k].tail = (flit.index == flit.length - 1);
        colch_flit[k].vc = vc_t'($urandom_range(V - 1));
        colch_flit[k].out_vc = vc_t'(w);
        colch_flit[k].sclass = sclass_t'($urandom_range(3));
        colch_flit[k].data = pattern(flit.serial, flit.index, k, w, flit.length);
        occupancy[k][w]++;
      end
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  function automatic bit senders_empty();
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        if (pending[k][w].size() > 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Credits flow until every flit is out or discarded, then every total must balance
  task automatic settle(string name);
    int quiet;
    int waited;
    credit_stop = 1'b0;
    fault_drain = 1'b0;
    quiet = 0;
    waited = 0;
    while (quiet < QUIET_CYCLES && waited < SETTLE_LIMIT) begin
      run_cycles(1);
      waited++;
      quiet = (senders_empty() && !fault_busy && !tx_valid) ? quiet + 1 : 0;
    end
    if (quiet < QUIET_CYCLES) begin
      error($sformatf("%s: output still busy after %0d cycles", name, SETTLE_LIMIT));
    end
    run_cycles(2 * return_delay_max + 4);

    for (int w = 0; w < V; w++) begin
      if (vc_open[w]) begin
        error($sformatf("%s: packet %0d on VC %0d left open on the link", name, open_serial[w], w));
      end
      if (injected[w] != sent_data[w] + drain_events[w] + down_events[w]) begin
        error($sformatf(
              "%s: VC %0d took %0d flits, sent %0d, %0d drain and %0d link-down discards",
              name,
              w,
              injected[w],
              sent_data[w],
              drain_events[w],
              down_events[w]
              ));
      end
      if (flit_events[w] != sent_data[w] + error_tails[w]) begin
        error($sformatf(
              "%s: VC %0d counted %0d flits sent, the partner saw %0d and %0d error tails",
              name,
              w,
              flit_events[w],
              sent_data[w],
              error_tails[w]
              ));
      end
      if (link_up && int'(u_dut.u_output_port.credit_q[w]) != granted[w]) begin
        error($sformatf(
              "%s: VC %0d credit counter %0d, partner granted %0d",
              name,
              w,
              u_dut.u_output_port.credit_q[w],
              granted[w]
              ));
      end
    end
  endtask

  task automatic set_partner(int low, int high, int delay_max);
    for (int w = 0; w < V; w++) begin
      allotment[w] = random_range(low, high);
    end
    return_delay_max = delay_max;
  endtask

  task automatic pulse_drain(int length);
    @(negedge clk);
    fault_drain = 1'b1;
    drains++;
    step();
    run_cycles(length - 1);
    @(negedge clk);
    fault_drain = 1'b0;
    step();
  endtask

  // A starved output, a drain of every length from every start, and the partner silent for a
  // while after it, so that picks of the last drain cycles meet zero credits
  task automatic sweep_starved(string name);
    for (int length = 1; length <= 8; length++) begin
      for (int offset = 0; offset < 6; offset++) begin
        set_partner(1, 4, 12);
        add_traffic(R * 2, 6);
        add_traffic(2, 24);
        run_cycles(random_range(15, 40));
        credit_stop = 1'b1;
        run_cycles(4 + offset);
        pulse_drain(length);
        run_cycles(random_range(0, 30));
        credit_stop = 1'b0;
        settle(name);
      end
    end
  endtask

  // Drains against a busy link, so that they begin and end with normal picks in flight and
  // packets open on the wire
  task automatic sweep_flowing(string name);
    for (int length = 1; length <= 6; length++) begin
      for (int offset = 0; offset < 8; offset++) begin
        set_partner(2, 16, 6);
        add_traffic(R * 3, 10);
        run_cycles(20 + offset);
        pulse_drain(length);
        if ((offset % 2) == 1) begin
          credit_stop = 1'b1;
          run_cycles(random_range(1, 20));
          credit_stop = 1'b0;
        end
        settle(name);
      end
    end
  endtask

  // One-cycle drains, as a LINK_DEAD write right after a death gives, against short packets
  // streaming on every VC, so that heads are in every stage when drain mode ends
  task automatic sweep_single(string name);
    for (int round = 0; round < 24; round++) begin
      set_partner(4, 16, 4);
      add_traffic(R * 8, 3);
      for (int offset = 0; offset < 8; offset++) begin
        run_cycles(6 + offset);
        pulse_drain(1);
      end
      settle(name);
    end
  endtask

  // Port reset: the link falls with drain mode and comes back a few cycles before or after it ends
  task automatic sweep_link_return(string name);
    for (int skew = -3; skew <= 3; skew++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        int drain_cycles;
        set_partner(1, 6, 8);
        add_traffic(R * 2, 8);
        run_cycles(random_range(10, 30));
        @(negedge clk);
        link_up = 1'b0;
        fault_drain = 1'b1;
        drains++;
        partner_reset();
        step();
        drain_cycles = random_range(4, 12);
        for (int c = 1; c < drain_cycles + 3 + 4; c++) begin
          @(negedge clk);
          if (c == drain_cycles) fault_drain = 1'b0;
          if (c == drain_cycles + skew) link_up = 1'b1;
          step();
        end
        settle(name);
      end
    end
  endtask

  // Drains, credit stops and link drops at random
  task automatic random_phase(string name, int rounds);
    for (int round = 0; round < rounds; round++) begin
      set_partner(1, 12, 20);
      inject_percent = random_range(30, 100);
      add_traffic(random_range(4, 30), 33);
      repeat (random_range(
          2, 12
      )) begin
        run_cycles(random_range(0, 60));
        case ($urandom_range(
            3
        ))
          0: pulse_drain(random_range(1, 4));
          1: pulse_drain(random_range(1, 40));
          2: begin
            credit_stop = 1'b1;
            run_cycles(random_range(1, 30));
            pulse_drain(random_range(1, 6));
            run_cycles(random_range(0, 10));
            credit_stop = 1'b0;
          end
          default: begin
            @(negedge clk);
            link_up = 1'b0;
            partner_reset();
            step();
            run_cycles(random_range(0, 6));
            @(negedge clk);
            link_up = 1'b1;
            step();
          end
        endcase
      end
      inject_percent = 100;
      settle(name);
    end
  endtask

  task automatic report(string name);
    int sent;
    int tails;
    int discarded;
    sent = 0;
    tails = 0;
    discarded = 0;
    for (int w = 0; w < V; w++) begin
      sent += sent_data[w];
      tails += error_tails[w];
      discarded += drain_events[w];
    end
    $display("%s: %0d drains, %0d flits sent, %0d error tails, %0d drain discards", name, drains,
             sent, tails, discarded);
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
    drains = 0;
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
    end
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD_RESET);
    colch_reqcount = '0;
    colch_valid = '0;
    colch_flit = '0;
    tx_credit = '0;
    fault_drain = 1'b0;
    credit_stop = 1'b0;
    inject_percent = 100;
    set_partner(4, 4, 4);
    for (int w = 0; w < V; w++) begin
      injected[w] = 0;
      sent_data[w] = 0;
      error_tails[w] = 0;
      flit_events[w] = 0;
      drain_events[w] = 0;
      down_events[w] = 0;
    end
    for (int k = 0; k < R; k++) begin
      for (int w = 0; w < V; w++) begin
        occupancy[k][w] = 0;
      end
    end
    partner_reset();
    rst_n   = 1'b0;
    link_up = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    link_up = 1'b1;
    step();

    sweep_starved("starved");
    report("starved");
    sweep_flowing("flowing");
    report("flowing");
    sweep_single("one cycle");
    report("one cycle");
    sweep_link_return("link return");
    report("link return");
    random_phase("random", 60);
    report("random");

    $display("seed %0d, %0d cycles", seed, cycle);
    if (errors == 0) begin
      $display("PASS tb_output_drain");
    end else begin
      $display("FAIL tb_output_drain: %0d errors", errors);
    end
    $finish;
  end

endmodule
