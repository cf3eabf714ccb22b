// Unit test of class and input shares with one row sending two classes
module tb_output_alloc_mixed_row;
  import klv_pkg::*;

  localparam int WarmUp = 300;
  localparam int Window = 18000;
  localparam real Tolerance = 0.05;

  // Flits a row keeps queued in its column buffer behind its front packet,
  // as the blocked bits of the allocator let a waiting row fill it
  localparam int BacklogFlits = 8;

  // Of every nine packets of the mixed row, this one is of class 3
  localparam int MixedPeriod = 9;
  localparam int MixedSlot = 1;

  logic                                                   clk;
  logic                                                   rst_n;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   front_valid;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   front_head;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   front_tail;
  sclass_t [TILE_ROWS-1:0][NUM_VCS-1:0]                   front_class;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][  CBUF_CNT_W-1:0] occupancy;
  stamp_t  [TILE_ROWS-1:0][NUM_VCS-1:0]                   front_stamp;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   second_valid;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   second_head;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   second_tail;
  sclass_t [TILE_ROWS-1:0][NUM_VCS-1:0]                   second_class;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][NUM_SCLASSES-1:0] queued;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][  REQCOUNT_W-1:0] reqcount;
  logic    [TILE_ROWS-1:0]                                read_valid;
  vc_t                                                    read_vc;
  logic                                                   grant_valid;
  logic    [    ROW_W-1:0]                                grant_row;
  vc_t                                                    grant_vc;
  stamp_t                                                 stamp_clock;

  klv_output_alloc u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_up                     (1'b1),
      .buffer_alloc_front_valid    (front_valid),
      .buffer_alloc_front_head     (front_head),
      .buffer_alloc_front_tail     (front_tail),
      .buffer_alloc_front_class    (front_class),
      .buffer_alloc_occupancy      (occupancy),
      .buffer_alloc_front_stamp    (front_stamp),
      .buffer_alloc_second_valid   (second_valid),
      .buffer_alloc_second_head    (second_head),
      .buffer_alloc_second_tail    (second_tail),
      .buffer_alloc_second_class   (second_class),
      .buffer_alloc_second_stamp   (front_stamp),
      .buffer_alloc_queued         (queued),
      .colch_alloc_reqcount        (reqcount),
      .colch_alloc_lifted          ('0),
      .cfg_class_weight            (CFG_GLOBAL_RESET.class_weight),
      .cfg_age_threshold           (AGE_W'(AGE_THRESHOLD_RESET)),
      .age_cutoff                  (stamp_clock - stamp_t'(AGE_THRESHOLD_RESET)),
      .port_alloc_credit_ok        ({NUM_VCS{1'b1}}),
      .alloc_buffer_read_valid     (read_valid),
      .alloc_buffer_read_vc        (read_vc),
      .alloc_port_grant_valid_s11  (grant_valid),
      .alloc_port_grant_row_s11    (grant_row),
      .alloc_port_grant_vc_s11     (grant_vc),
      .alloc_port_grant_tail_s11   (),
      .alloc_port_grant_discard_s11(),
      .alloc_colbuf_credit         (),
      .alloc_colbuf_blocked        ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Sender a mixes classes 0 and 3 in its row, b sends class 0 and c class 3,
  // each alone in its row on link VC 0
  typedef enum int {
    SENDER_A = 0,
    SENDER_B = 1,
    SENDER_C = 2
  } sender_e;

  int packet_length = 1;
  int row_of            [3];
  int sent              [3];
  int class_flits       [3] [NUM_SCLASSES];
  int errors = 0;

  function automatic int class_of(int sender, int packet);
    if (sender == SENDER_A) begin
      return (packet % MixedPeriod == MixedSlot) ? 3 : 0;
    end
    return (sender == SENDER_B) ? 0 : 3;
  endfunction

  // Column buffer model: packets in the sender's order, a backlog of whole
  // packets behind the front
  always_comb begin
    front_valid  = '0;
    front_head   = '0;
    front_tail   = '0;
    front_class  = '0;
    occupancy    = '0;
    front_stamp  = '0;
    second_valid = '0;
    second_head  = '0;
    second_tail  = '0;
    second_class = '0;
    queued       = '0;
    reqcount     = '0;
    for (int sender = 0; sender < 3; sender++) begin
      int k;
      int packet;
      int backlog;
      k = row_of[sender];
      backlog = BacklogFlits / packet_length;
      packet = sent[sender] / packet_length;
      front_valid[k][0] = 1'b1;
      front_head[k][0] = sent[sender] % packet_length == 0;
      front_tail[k][0] = sent[sender] % packet_length == packet_length - 1;
      front_class[k][0] = sclass_t'(class_of(sender, packet));
      front_stamp[k][0] = stamp_clock;
      occupancy[k][0] = CBUF_CNT_W'((backlog + 1) * packet_length - sent[sender] % packet_length);
      second_valid[k][0] = 1'b1;
      second_head[k][0] = (sent[sender] + 1) % packet_length == 0;
      second_tail[k][0] = (sent[sender] + 1) % packet_length == packet_length - 1;
      second_class[k][0] = sclass_t'(class_of(sender, (sent[sender] + 1) / packet_length));
      reqcount[k][0] = REQCOUNT_W'(1);
      for (int behind = 1; behind <= backlog; behind++) begin
        queued[k][0][class_of(sender, packet+behind)] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    for (int sender = 0; sender < 3; sender++) begin
      if (read_valid[row_of[sender]]) begin
        class_flits[sender][class_of(sender, sent[sender]/packet_length)]++;
        sent[sender] <= sent[sender] + 1;
      end
    end
    if (rst_n && (read_valid & ~(TILE_ROWS'(1) << row_of[0]) & ~(TILE_ROWS'(1) << row_of[1])
                  & ~(TILE_ROWS'(1) << row_of[2])) != '0) begin
      $display("ERROR read of a row without packets: %b", read_valid);
      errors++;
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  // Shares by the rule, weights 8 and 1: class 0 split between a and b,
  // class 3 between a and c
  function automatic real expected_share(int sender, int sclass);
    real weight_0;
    real weight_3;

    weight_0 = real'(CFG_GLOBAL_RESET.class_weight[0]);
    weight_3 = real'(CFG_GLOBAL_RESET.class_weight[3]);
    if (sclass == 0 && sender != SENDER_C) begin
      return weight_0 / (weight_0 + weight_3) / 2.0;
    end
    if (sclass == 3 && sender != SENDER_B) begin
      return weight_3 / (weight_0 + weight_3) / 2.0;
    end
    return 0.0;
  endfunction

  task automatic run_case(string name, int length, int row_a, int row_b, int row_c);
    int counted[3][NUM_SCLASSES];
    int total;

    rst_n = 1'b0;
    packet_length = length;
    row_of[SENDER_A] = row_a;
    row_of[SENDER_B] = row_b;
    row_of[SENDER_C] = row_c;
    for (int sender = 0; sender < 3; sender++) begin
      sent[sender] = 0;
    end
    tick(2);
    rst_n = 1'b1;
    tick(WarmUp);

    for (int sender = 0; sender < 3; sender++) begin
      for (int sclass = 0; sclass < NUM_SCLASSES; sclass++) begin
        counted[sender][sclass] = -class_flits[sender][sclass];
      end
    end
    tick(Window);
    total = 0;
    for (int sender = 0; sender < 3; sender++) begin
      for (int sclass = 0; sclass < NUM_SCLASSES; sclass++) begin
        counted[sender][sclass] += class_flits[sender][sclass];
        total += counted[sender][sclass];
      end
    end

    if (total < Window - Window / 100) begin
      $display("ERROR %s: link carried %0d flits in %0d cycles", name, total, Window);
      errors++;
    end
    foreach (counted[sender, sclass]) begin
      real expected;
      real ratio;

      expected = expected_share(sender, sclass);
      if (expected == 0.0) begin
        if (counted[sender][sclass] != 0) begin
          $display("ERROR %s: sender %0d sent %0d flits of class %0d", name, sender,
                   counted[sender][sclass], sclass);
          errors++;
        end
        continue;
      end
      ratio = real'(counted[sender][sclass]) / (expected * real'(total));
      $display("%s: sender %s (row %0d) class %0d: %0d flits, %.3f of its share", name,
               (sender == SENDER_A) ? "a" : (sender == SENDER_B) ? "b" : "c", row_of[sender],
               sclass, counted[sender][sclass], ratio);
      if (ratio < 1.0 - Tolerance || ratio > 1.0 + Tolerance) begin
        $display("ERROR %s: sender %0d class %0d outside %.2f of its share", name, sender, sclass,
                 Tolerance);
        errors++;
      end
    end
  endtask

  initial begin
    // The model starts while the allocator is in reset, because its flops
    // start from random values and may read a flit before the reset edge
    stamp_clock = '0;
    row_of = '{0, 4, 2};
    sent = '{0, 0, 0};
    foreach (class_flits[sender, sclass]) begin
      class_flits[sender][sclass] = 0;
    end
    rst_n = 1'b1;
    #0.5;

    // Upward from the row of a, the row of c comes first, then the other way
    run_case("c before b, 1-flit packets", 1, 0, 4, 2);
    run_case("c before b, 4-flit packets", 4, 0, 4, 2);
    run_case("b before c, 1-flit packets", 1, 0, 2, 4);
    run_case("b before c, 4-flit packets", 4, 0, 2, 4);

    if (errors == 0) begin
      $display("PASS tb_output_alloc_mixed_row");
    end else begin
      $display("FAIL tb_output_alloc_mixed_row: %0d errors", errors);
    end
    $finish;
  end

endmodule
