// Unit test of the link shares of rows and link VCs at the output allocator
//
// Every row keeps a backlog of 8-flit packets on link VC 0, and row 0 also
// has one input alone on link VC 1 and one alone on link VC 2, as in a
// hotspot row with mixed arrival levels. The requester counts say how many
// inputs stand behind each (row, VC) queue. Each queue must get its count's
// share of the link within 5%, whatever its VC holds. A second phase gives
// every row eight inputs and 33-flit packets, and checks that no row falls
// more than one packet behind, that is, no more than eight packets of other
// rows leave between two packets of one row.
module tb_output_alloc_shares;
  import klv_pkg::*;

  localparam int ShortPacket = 8;
  localparam int LongPacket = 33;
  localparam int LagWindow = 64 * LongPacket * 20;
  localparam int WarmUp = 2000;
  localparam int Window = 64 * 400;
  localparam real Tolerance = 0.05;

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

  // Queues and the inputs behind them
  int PacketLength = ShortPacket;
  int head_rows [$];
  int inputs    [TILE_ROWS][NUM_VCS];
  int sent      [TILE_ROWS][NUM_VCS];
  int counted   [TILE_ROWS][NUM_VCS];
  int errors = 0;

  initial begin
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        inputs[k][w] = 0;
      end
      inputs[k][0] = TILE_COLS;
    end
    inputs[0][0] = TILE_COLS - 2;
    inputs[0][1] = 1;
    inputs[0][2] = 1;
  end

  // Column buffer model: an endless backlog on every queue with inputs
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
    reqcount     = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (inputs[k][w] > 0) begin
          front_valid[k][w]  = 1'b1;
          front_head[k][w]   = sent[k][w] % PacketLength == 0;
          front_tail[k][w]   = sent[k][w] % PacketLength == PacketLength - 1;
          front_stamp[k][w]  = stamp_clock;
          occupancy[k][w]    = CBUF_CNT_W'(PacketLength);
          second_valid[k][w] = 1'b1;
          second_head[k][w]  = (sent[k][w] + 1) % PacketLength == 0;
          second_tail[k][w]  = (sent[k][w] + 1) % PacketLength == PacketLength - 1;
          reqcount[k][w]     = REQCOUNT_W'(inputs[k][w]);
        end
      end
    end
  end

  // Reads, one row at most per cycle
  always @(posedge clk) begin
    int row;

    stamp_clock <= stamp_clock + stamp_t'(1);
    row = -1;
    for (int k = 0; k < TILE_ROWS; k++) begin
      if (read_valid[k]) begin
        if (row >= 0) begin
          $display("ERROR rows %0d and %0d read in one cycle", row, k);
          errors++;
        end
        row = k;
      end
    end
    if (row >= 0) begin
      sent[row][read_vc] <= sent[row][read_vc] + 1;
      if (read_vc == '0 && sent[row][0] % PacketLength == 0) begin
        head_rows.push_back(row);
      end
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  // Second phase: the most packets of other rows between two of one row
  task automatic run_lag();
    int last [TILE_ROWS];
    int worst;
    int worst_row;

    rst_n = 1'b0;
    tick(2);
    PacketLength = LongPacket;
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        inputs[k][w] = 0;
        sent[k][w]   = 0;
      end
      inputs[k][0] = TILE_COLS;
      last[k] = -1;
    end
    rst_n = 1'b1;
    tick(WarmUp);
    head_rows.delete();
    tick(LagWindow);

    worst = 0;
    worst_row = 0;
    for (int i = 0; i < head_rows.size(); i++) begin
      int k;
      k = head_rows[i];
      if (last[k] >= 0 && i - last[k] - 1 > worst) begin
        worst = i - last[k] - 1;
        worst_row = k;
      end
      last[k] = i;
    end
    $display("lag: %0d packets of %0d flits, at most %0d packets of other rows between two of row %0d",
             head_rows.size(), LongPacket, worst, worst_row);
    if (head_rows.size() < TILE_ROWS || worst > TILE_ROWS) begin
      $display("ERROR lag: a row fell more than one packet behind");
      errors++;
    end
  endtask

  initial begin
    int total_inputs;
    int total_flits;
    real expected;
    real ratio;

    // The model starts while the allocator is in reset, because its flops
    // start from random values and may read a flit before the reset edge
    stamp_clock = '0;
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    tick(2);
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        sent[k][w]    = 0;
        counted[k][w] = 0;
      end
    end
    rst_n = 1'b1;
    tick(WarmUp);

    // Flits read in the window, from the read counts at its two ends
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        counted[k][w] = -sent[k][w];
      end
    end
    tick(Window);
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        counted[k][w] += sent[k][w];
      end
    end

    total_inputs = 0;
    total_flits  = 0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        total_inputs += inputs[k][w];
        total_flits += counted[k][w];
      end
    end
    if (total_flits < Window - Window / 100) begin
      $display("ERROR link carried %0d flits in %0d cycles", total_flits, Window);
      errors++;
    end

    // Share per input of every queue, against an equal share of the link
    for (int k = 0; k < TILE_ROWS; k++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (inputs[k][w] > 0) begin
          expected = real'(total_flits) * inputs[k][w] / total_inputs;
          ratio = real'(counted[k][w]) / expected;
          $display("row %0d link VC %0d: %0d inputs, %0d flits, %.3f of an equal share", k, w,
                   inputs[k][w], counted[k][w], ratio);
          if (ratio < 1.0 - Tolerance || ratio > 1.0 + Tolerance) begin
            $display("ERROR row %0d link VC %0d outside %.2f of an equal share", k, w, Tolerance);
            errors++;
          end
        end
      end
    end

    run_lag();

    if (errors == 0) begin
      $display("PASS tb_output_alloc_shares");
    end else begin
      $display("FAIL tb_output_alloc_shares: %0d errors", errors);
    end
    $finish;
  end

endmodule
