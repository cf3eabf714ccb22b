// Unit test of link shares between two backlogged rows on one link VC
module tb_output_alloc_two_rows;
  import klv_pkg::*;

  localparam int WarmUp = 200;
  localparam int Window = 9072;
  localparam real Tolerance = 0.05;
  localparam int RowA = 2;
  localparam int RowB = 5;

  logic                                                 clk;
  logic                                                 rst_n;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 front_valid;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 front_head;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 front_tail;
  sclass_t [TILE_ROWS-1:0][NUM_VCS-1:0]                 front_class;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy;
  stamp_t  [TILE_ROWS-1:0][NUM_VCS-1:0]                 front_stamp;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_valid;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_head;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_tail;
  sclass_t [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_class;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] reqcount;
  logic    [TILE_ROWS-1:0]                              read_valid;
  vc_t                                                  read_vc;
  logic                                                 grant_valid;
  logic    [    ROW_W-1:0]                              grant_row;
  vc_t                                                  grant_vc;
  stamp_t                                               stamp_clock;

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
      .buffer_alloc_queued         ('0),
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

  // Two queues on link VC 0, each with its class and the inputs behind it
  int packet_length = 1;
  int row_class         [2];
  int row_inputs        [2];
  int sent              [2];
  int errors = 0;

  // Column buffer model: an endless backlog of at least two packets
  always_comb begin
    int backlog;

    backlog      = (2 * packet_length < 4) ? 4 : 2 * packet_length;
    backlog      = (backlog > CBUF_DEPTH) ? CBUF_DEPTH : backlog;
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
    reqcount     = '0;
    for (int side = 0; side < 2; side++) begin
      int k;
      k                  = (side == 0) ? RowA : RowB;
      front_valid[k][0]  = 1'b1;
      front_head[k][0]   = sent[side] % packet_length == 0;
      front_tail[k][0]   = sent[side] % packet_length == packet_length - 1;
      front_class[k][0]  = sclass_t'(row_class[side]);
      front_stamp[k][0]  = stamp_clock;
      occupancy[k][0]    = CBUF_CNT_W'(backlog);
      second_valid[k][0] = 1'b1;
      second_head[k][0]  = (sent[side] + 1) % packet_length == 0;
      second_tail[k][0]  = (sent[side] + 1) % packet_length == packet_length - 1;
      second_class[k][0] = sclass_t'(row_class[side]);
      reqcount[k][0]     = REQCOUNT_W'(row_inputs[side]);
    end
  end

  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    if (read_valid[RowA]) begin
      sent[0] <= sent[0] + 1;
    end
    if (read_valid[RowB]) begin
      sent[1] <= sent[1] + 1;
    end
    if (rst_n && (read_valid & ~(TILE_ROWS'(1) << RowA) & ~(TILE_ROWS'(1) << RowB)) != '0) begin
      $display("ERROR read of a row without packets: %b", read_valid);
      errors++;
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  function automatic real weight_of(int sclass);
    int weight;
    weight = int'(CFG_GLOBAL_RESET.class_weight[sclass]);
    return (weight == 0) ? 1.0 : real'(weight);
  endfunction

  // Share of one side by the rule: class weight over the waiting classes,
  // then an equal share per input within the class
  function automatic real expected_share(int side);
    real class_share;
    int  class_inputs;

    if (row_class[0] == row_class[1]) begin
      class_share  = 1.0;
      class_inputs = row_inputs[0] + row_inputs[1];
    end else begin
      class_share = weight_of(row_class[side]) /
          (weight_of(row_class[0]) + weight_of(row_class[1]));
      class_inputs = row_inputs[side];
    end
    return class_share * row_inputs[side] / class_inputs;
  endfunction

  task automatic run_case(string name, int length, int class_a, int class_b, int inputs_a,
                          int inputs_b);
    int  counted[2];
    int  total;
    real share;
    real ratio;

    rst_n = 1'b0;
    packet_length = length;
    row_class[0] = class_a;
    row_class[1] = class_b;
    row_inputs[0] = inputs_a;
    row_inputs[1] = inputs_b;
    sent[0] = 0;
    sent[1] = 0;
    tick(2);
    rst_n = 1'b1;
    tick(WarmUp);

    counted[0] = -sent[0];
    counted[1] = -sent[1];
    tick(Window);
    counted[0] += sent[0];
    counted[1] += sent[1];
    total = counted[0] + counted[1];

    if (total < Window - Window / 100) begin
      $display("ERROR %s: link carried %0d flits in %0d cycles", name, total, Window);
      errors++;
    end
    for (int side = 0; side < 2; side++) begin
      share = real'(counted[side]) / real'(total);
      ratio = share / expected_share(side);
      $display(
          "%s: row %0d (class %0d, %0d inputs) %0d flits, share %.3f, expected %.3f, ratio %.3f",
          name, (side == 0) ? RowA : RowB, row_class[side], row_inputs[side], counted[side], share,
          expected_share(side), ratio);
      if (ratio < 1.0 - Tolerance || ratio > 1.0 + Tolerance) begin
        $display("ERROR %s: row %0d outside %.2f of its share", name, (side == 0) ? RowA : RowB,
                 Tolerance);
        errors++;
      end
    end
  endtask

  initial begin
    // The model starts while the allocator is in reset, because its flops
    // start from random values and may read a flit before the reset edge
    stamp_clock = '0;
    row_class[0] = 0;
    row_class[1] = 0;
    row_inputs[0] = 1;
    row_inputs[1] = 1;
    sent[0] = 0;
    sent[1] = 0;
    rst_n = 1'b1;
    #0.5;

    // Class weights
    run_case("classes 0 and 3, 1-flit packets", 1, 0, 3, 1, 1);
    run_case("classes 0 and 3, 8-flit packets", 8, 0, 3, 1, 1);
    run_case("classes 1 and 2, 1-flit packets", 1, 1, 2, 1, 1);
    run_case("classes 3 and 0, 8-flit packets", 8, 3, 0, 1, 1);

    // Row populations in one class
    run_case("1 input against 3", 1, 0, 0, 1, 3);
    run_case("1 input against 5", 1, 0, 0, 1, 5);
    run_case("1 input against 6", 1, 0, 0, 1, 6);
    run_case("6 inputs against 1, 8-flit packets", 8, 2, 2, 6, 1);
    run_case("one input each", 1, 1, 1, 1, 1);

    if (errors == 0) begin
      $display("PASS tb_output_alloc_two_rows");
    end else begin
      $display("FAIL tb_output_alloc_two_rows: %0d errors", errors);
    end
    $finish;
  end

endmodule
