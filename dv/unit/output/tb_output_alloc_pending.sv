// Unit test of an escalated head that is still on its way to the output
//
// Row 0 streams a 33-flit packet on link VC 0, and a head of row 1 waits for
// that VC and becomes its next owner. While row 0 streams, its subswitch
// reports column VC 0 lifted for a while, as it does for an escalated head
// that waits behind row 0's packet at a row buffer, and then drops the lift
// when that head takes the column VC. By then the escalated head is queued
// behind row 0's packet, and it reaches the front only after row 0's tail has
// been picked. It must still take link VC 0 before row 1's head. A second case gives the arriving
// head a young stamp, as after a raised threshold, and checks that row 0
// keeps the VC for that one head only. A third checks that without a lift
// row 1 follows row 0's tail.
module tb_output_alloc_pending;
  import klv_pkg::*;

  localparam int Threshold = 100;
  localparam int LongPacket = 33;
  localparam int ShortPacket = 8;
  localparam int LiftStart = 5;
  localparam int LiftCycles = 10;
  localparam int Slack = 8;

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
  stamp_t  [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_stamp;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] reqcount;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 lifted;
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
      .buffer_alloc_second_stamp   (second_stamp),
      .buffer_alloc_queued         ('0),
      .colch_alloc_reqcount        (reqcount),
      .colch_alloc_lifted          (lifted),
      .cfg_class_weight            (CFG_GLOBAL_RESET.class_weight),
      .cfg_age_threshold           (AGE_W'(Threshold)),
      .age_cutoff                  (stamp_clock - stamp_t'(Threshold)),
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

  // Column buffer model of link VC 0: per row a queue of packets, each with
  // its length, stamp and the cycle its head reaches the front
  typedef struct {
    int     length;
    stamp_t stamp;
    int     ready;
  } packet_t;

  packet_t queue[2][$];
  int      sent [2];
  int      cycle;
  int      first_head_row[$];
  int      tail_cycle[2];
  int      errors = 0;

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
    second_stamp = '0;
    reqcount     = '0;
    for (int k = 0; k < 2; k++) begin
      if (queue[k].size() > 0 && queue[k][0].ready <= cycle) begin
        front_valid[k][0] = 1'b1;
        front_head[k][0]  = sent[k] == 0;
        front_tail[k][0]  = sent[k] == queue[k][0].length - 1;
        front_stamp[k][0] = queue[k][0].stamp;
        occupancy[k][0]   = CBUF_CNT_W'(4);
        reqcount[k][0]    = REQCOUNT_W'(1);
        if (sent[k] + 1 < queue[k][0].length) begin
          second_valid[k][0] = 1'b1;
          second_tail[k][0]  = sent[k] + 2 == queue[k][0].length;
          second_stamp[k][0] = queue[k][0].stamp;
        end else if (queue[k].size() > 1 && queue[k][1].ready <= cycle + 1) begin
          second_valid[k][0] = 1'b1;
          second_head[k][0]  = 1'b1;
          second_tail[k][0]  = queue[k][1].length == 1;
          second_stamp[k][0] = queue[k][1].stamp;
        end
      end
    end
  end

  // Reads, with the row of every head that leaves
  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    cycle <= cycle + 1;
    for (int k = 0; k < 2; k++) begin
      if (read_valid[k] && read_vc == vc_t'(0) && queue[k].size() > 0) begin
        if (sent[k] == 0) begin
          first_head_row.push_back(k);
        end
        if (sent[k] == queue[k][0].length - 1) begin
          void'(queue[k].pop_front());
          sent[k] <= 0;
          tail_cycle[k] <= cycle;
        end else begin
          sent[k] <= sent[k] + 1;
        end
      end
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  task automatic restart();
    rst_n  = 1'b1;
    #0.5;
    rst_n  = 1'b0;
    lifted = '0;
    for (int k = 0; k < 2; k++) begin
      queue[k].delete();
      sent[k] = 0;
      tail_cycle[k] = -1;
    end
    first_head_row.delete();
    cycle = 0;
    tick(2);
    rst_n = 1'b1;
    tick(1);
  endtask

  // Row 0 streams, row 1 waits young, and the head behind row 0's packet is
  // written when the lift ends
  task automatic run_case(string name, bit lift, bit old_arrival, int expect_second_row);
    packet_t packet;
    int      deadline;

    restart();
    packet = '{length: LongPacket, stamp: stamp_clock, ready: 0};
    queue[0].push_back(packet);
    packet = '{length: ShortPacket, stamp: stamp_clock, ready: LiftStart};
    queue[1].push_back(packet);
    packet = '{length: ShortPacket, stamp: old_arrival ? stamp_clock - stamp_t'(4 * Threshold)
                                                       : stamp_clock,
               ready: LiftStart + LiftCycles};
    queue[0].push_back(packet);
    if (lift) begin
      tick(LiftStart);
      lifted[0][0] = 1'b1;
      tick(LiftCycles);
      lifted[0][0] = 1'b0;
    end
    deadline = LongPacket + 2 * ShortPacket + Slack;
    tick(deadline);
    if (first_head_row.size() != 3 || queue[0].size() != 0 || queue[1].size() != 0) begin
      $display("ERROR %s: %0d heads left, queues hold %0d and %0d packets after %0d cycles", name,
               first_head_row.size(), queue[0].size(), queue[1].size(), deadline);
      errors++;
    end else if (first_head_row[0] != 0 || first_head_row[1] != expect_second_row) begin
      $display("ERROR %s: heads left from rows %0d, %0d, %0d, expected 0, %0d, %0d", name,
               first_head_row[0], first_head_row[1], first_head_row[2], expect_second_row,
               1 - expect_second_row);
      errors++;
    end else begin
      $display("%s: heads left from rows %0d, %0d, %0d", name, first_head_row[0],
               first_head_row[1], first_head_row[2]);
    end
  endtask

  initial begin
    stamp_clock = '0;
    rst_n = 1'b0;
    run_case("escalated head on its way", 1'b1, 1'b1, 0);
    run_case("young head after a lift", 1'b1, 1'b0, 0);
    run_case("no lift", 1'b0, 1'b1, 1);
    if (errors == 0) begin
      $display("PASS tb_output_alloc_pending");
    end else begin
      $display("FAIL tb_output_alloc_pending: %0d errors", errors);
    end
    $finish;
  end

endmodule
