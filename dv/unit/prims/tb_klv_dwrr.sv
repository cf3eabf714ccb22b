// Unit test of the deficit-counter arbiter and of escalation through the wait counter
//
// Four requesters, one per class, send packets that hold the grant to their
// tail, as a VC does. The flit shares must follow the weights within 5%, a
// class that idles must not save up, and a head whose wait reaches the
// threshold must win as soon as the packet on the point ends. Bodies of
// packets under way on several VCs, which request with no head waiting, must
// still share by weight, so a low class that lost a cycle is not passed over
// for as long as a high class streams.
module tb_klv_dwrr;

  localparam int N = 4;
  localparam int NUM_CLASSES = 4;
  localparam int WEIGHT_W = 8;
  localparam int AGE_W = 16;
  localparam int MAX_LENGTH = 33;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test with one wait counter per requester
  logic [          N-1:0]               req;
  logic [          N-1:0][         1:0] req_class;
  logic [          N-1:0]               urgent;
  logic [NUM_CLASSES-1:0]               class_waiting;
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight;
  logic                                 charge_valid;
  logic [            1:0]               charge_class;
  logic                                 advance;
  logic [          N-1:0]               grant;
  logic                                 grant_valid;
  logic [            1:0]               grant_index;
  logic [          N-1:0]               head_waiting;
  logic [      AGE_W-1:0]               threshold;

  klv_dwrr_arbiter #(
      .N          (N),
      .NUM_CLASSES(NUM_CLASSES),
      .WEIGHT_W   (WEIGHT_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .req_class    (req_class),
      .urgent       (urgent),
      .class_waiting(class_waiting),
      .weight       (weight),
      .charge_valid (charge_valid),
      .charge_class (charge_class),
      .advance      (advance),
      .grant        (grant),
      .grant_valid  (grant_valid),
      .grant_index  (grant_index)
  );

  for (genvar i = 0; i < N; i++) begin : g_wait
    assign req_class[i] = 2'(i);

    klv_wait_counter #(
        .W(AGE_W)
    ) u_wait (
        .clk      (clk),
        .rst_n    (rst_n),
        .waiting  (head_waiting[i]),
        .clear    (!head_waiting[i]),
        .threshold(threshold),
        .escalated(urgent[i])
    );
  end

  // Packet sources: a queue of lengths per requester and the packet that
  // holds the point
  int           queue_length  [N] [$];
  int           owner;
  int           remaining;
  int           flits         [N];
  int           wait_start    [N];
  int           longest_wait  [N];
  bit           escalation_on;
  bit           bodies_mode;
  logic [N-1:0] body_req;
  int           last_grant    [N];
  int           longest_gap   [N];

  function automatic int draw_length(int mode);
    case (mode)
      0: return 8;
      1: return MAX_LENGTH;
      default: return 1 + int'($urandom_range(MAX_LENGTH - 1));
    endcase
  endfunction

  // The point is free when no packet holds it; then every queue with a head
  // requests, otherwise only the owner does. Driven on the falling edge.
  always @(negedge clk) begin
    class_waiting = '0;
    head_waiting  = '0;
    if (bodies_mode) begin
      req = body_req;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (queue_length[i].size() > 0 && !(remaining > 0 && owner == i)) begin
          head_waiting[i]  = 1'b1;
          class_waiting[i] = 1'b1;
        end
      end
      req = (remaining > 0) ? N'(1) << owner : head_waiting;
    end
  end

  assign advance      = grant_valid;
  assign charge_valid = grant_valid;
  assign charge_class = grant_index;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < N; i++) begin
        if (head_waiting[i] && wait_start[i] < 0) wait_start[i] = cycle;
      end
      if (bodies_mode) begin
        for (int i = 0; i < N; i++) begin
          if (grant_valid && int'(grant_index) == i) begin
            if (cycle - last_grant[i] > longest_gap[i]) longest_gap[i] = cycle - last_grant[i];
            last_grant[i] = cycle;
          end
        end
      end
      if (grant_valid) begin
        int winner;
        winner = int'(grant_index);
        flits[winner]++;
        if (!bodies_mode && remaining == 0) begin
          int waited;
          owner = winner;
          remaining = queue_length[winner].pop_front();
          waited = cycle - wait_start[winner];
          if (waited > longest_wait[winner]) longest_wait[winner] = waited;
          wait_start[winner] = -1;
        end
        remaining--;
      end
    end
  end

  task automatic error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic reset_point();
    rst_n = 1'b0;
    remaining = 0;
    owner = 0;
    for (int i = 0; i < N; i++) begin
      queue_length[i].delete();
      flits[i] = 0;
      wait_start[i] = -1;
      longest_wait[i] = 0;
      last_grant[i] = cycle;
      longest_gap[i] = 0;
    end
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // Every class backlogged for a long run; shares against the weights
  task automatic shares(string name, int w0, int w1, int w2, int w3, int mode);
    int total;
    int weight_sum;
    int run;
    run = 200000;
    weight = {8'(w3), 8'(w2), 8'(w1), 8'(w0)};
    threshold = '1;
    reset_point();
    repeat (run) begin
      @(posedge clk);
      #1;
      for (int i = 0; i < N; i++) begin
        while (queue_length[i].size() < 4) queue_length[i].push_back(draw_length(mode));
      end
    end
    total = 0;
    weight_sum = 0;
    for (int i = 0; i < N; i++) begin
      total += flits[i];
      weight_sum += (weight[i] == 0) ? 1 : int'(weight[i]);
    end
    if (total < run - 8) error($sformatf("%s: %0d flits in %0d cycles", name, total, run));
    for (int i = 0; i < N; i++) begin
      real share;
      real expected;
      share = real'(flits[i]) / real'(total);
      expected = real'((weight[i] == 0) ? 1 : int'(weight[i])) / real'(weight_sum);
      $display("%s: class %0d share %0.4f, weight share %0.4f", name, i, share, expected);
      if (share < 0.95 * expected || share > 1.05 * expected) begin
        error($sformatf("%s: class %0d share %0.4f outside 5%% of %0.4f", name, i, share, expected
              ));
      end
    end
  endtask

  // A class that idles while the others run comes back with no more than one
  // round of deficit, so it cannot take the point for long
  task automatic no_saving();
    int burst;
    weight = {8'd1, 8'd2, 8'd4, 8'd8};
    threshold = '1;
    reset_point();
    repeat (5000) begin
      @(posedge clk);
      #1;
      for (int i = 0; i < 3; i++) begin
        while (queue_length[i].size() < 4) queue_length[i].push_back(8);
      end
    end
    for (int i = 0; i < 20; i++) queue_length[3].push_back(8);
    flits[3] = 0;
    repeat (400) begin
      @(posedge clk);
      #1;
      for (int i = 0; i < 3; i++) begin
        while (queue_length[i].size() < 4) queue_length[i].push_back(8);
      end
    end
    // Class 3 gets 1/15 of 400 cycles, about 27 flits; a saved-up deficit
    // would let it send its whole backlog
    burst = flits[3];
    $display("no saving: class 3 sent %0d flits in 400 cycles after idling", burst);
    if (burst > 48) error($sformatf("idle class sent %0d flits on return", burst));
    if (burst == 0) error("idle class never served on return");
  endtask

  // Class 3 with weight 1 against 33-flit packets of a weight-255 class
  // waits long by its share; with the threshold at 100 it must win as soon
  // as the packet on the point ends, within 100 + 33 cycles
  task automatic escalation();
    weight = {8'd1, 8'd1, 8'd1, 8'd255};
    threshold = 16'd100;
    reset_point();
    repeat (20000) begin
      @(posedge clk);
      #1;
      while (queue_length[0].size() < 4) queue_length[0].push_back(MAX_LENGTH);
      while (queue_length[3].size() < 2) queue_length[3].push_back(1);
    end
    $display("escalation: longest wait of class 3 is %0d cycles, bound %0d", longest_wait[3],
             100 + MAX_LENGTH + 1);
    if (longest_wait[3] > 100 + MAX_LENGTH + 1) begin
      error($sformatf("escalated head waited %0d cycles", longest_wait[3]));
    end
    if (flits[3] == 0) error("class 3 never served");
  endtask

  // Bodies of a class 0 and a class 3 packet request every cycle with no head
  // waiting anywhere, as two VCs' packets under way at an output do. Class 3
  // must get its weight's share, one flit in every round of 8 + 1, and so is
  // never passed over for more than a round and one flit. With alone_cycles
  // set, class 3 first runs alone that long: it must still get its share from
  // the first round of the contest, not pay back the flits it sent while
  // nobody else wanted the point.
  task automatic body_contest(string label, int alone_cycles, int contest_cycles);
    real share;
    weight = {8'd1, 8'd2, 8'd4, 8'd8};
    threshold = '1;
    reset_point();
    bodies_mode = 1'b1;
    if (alone_cycles > 0) begin
      body_req = 4'b1000;
      repeat (alone_cycles) @(posedge clk);
      #1;
      flits[0] = 0;
      flits[3] = 0;
      longest_gap[3] = 0;
    end
    body_req = 4'b1001;
    repeat (contest_cycles) @(posedge clk);
    #1;
    bodies_mode = 1'b0;
    body_req = '0;
    if (cycle - last_grant[3] > longest_gap[3]) longest_gap[3] = cycle - last_grant[3];
    share = real'(flits[3]) / real'(flits[0] + flits[3]);
    $display("%s: class 3 share %0.4f, weight share %0.4f, longest gap %0d cycles", label, share,
             1.0 / 9.0, longest_gap[3]);
    if (share < 0.95 / 9.0 || share > 1.05 / 9.0) begin
      error($sformatf("%s: class 3 share %0.4f outside 5%% of %0.4f", label, share, 1.0 / 9.0));
    end
    if (longest_gap[3] > 10) begin
      error($sformatf("%s: class 3 body passed over for %0d cycles", label, longest_gap[3]));
    end
  endtask

  initial begin
    weight = '0;
    bodies_mode = 1'b0;
    body_req = '0;
    threshold = '1;
    req = '0;
    head_waiting = '0;
    class_waiting = '0;
    remaining = 0;
    owner = 0;

    shares("8:4:2:1, 8-flit", 8, 4, 2, 1, 0);
    shares("8:4:2:1, 33-flit", 8, 4, 2, 1, 1);
    shares("8:4:2:1, 1 to 33 flits", 8, 4, 2, 1, 2);
    shares("1:1:1:1, 1 to 33 flits", 1, 1, 1, 1, 2);
    shares("0:3:0:12, 8-flit", 0, 3, 0, 12, 0);
    no_saving();
    escalation();
    body_contest("bodies", 0, 9000);
    body_contest("alone then contest", 3000, 900);

    if (errors == 0) begin
      $display("PASS tb_klv_dwrr");
    end else begin
      $display("FAIL tb_klv_dwrr: %0d errors", errors);
    end
    $finish;
  end

endmodule
