// Unit test of the lift of a link VC owner that a subswitch reports for one cycle span
//
// Row 0 owns link VC 0 with a 33-flit class-3 packet while row 1 keeps link VC 1
// busy with class-0 packets, so with weights 128:8:4:1 row 0 gets about 1/129 of
// the link. The subswitch of row 0 then reports column VC 0 lifted for a few
// cycles only, as it does when the escalated head behind the owner takes the
// column VC once the owner's tail has passed the subswitch. The owner must keep
// the top standing until its tail, so the rest of its packet leaves within a
// few cycles per flit. A second case checks that a lift ends with the tail and
// does not carry over to the next packet of the row.
module tb_output_alloc_lift;
  import klv_pkg::*;

  localparam int Threshold = 1000;
  localparam int LongPacket = 33;
  localparam int SlowStart = 200;
  localparam int LiftCycles = 3;
  localparam int Slack = 8;
  localparam logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] ClassWeight = {
    WEIGHT_W'(1), WEIGHT_W'(4), WEIGHT_W'(8), WEIGHT_W'(128)
  };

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
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 lifted;
  logic    [TILE_ROWS-1:0]                              read_valid;
  vc_t                                                  read_vc;
  logic                                                 grant_valid;
  logic    [    ROW_W-1:0]                              grant_row;
  vc_t                                                  grant_vc;
  logic                                                 grant_discard;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 blocked;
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
      .colch_alloc_lifted          (lifted),
      .cfg_class_weight            (ClassWeight),
      .cfg_age_threshold           (AGE_W'(Threshold)),
      .age_cutoff                  (stamp_clock - stamp_t'(Threshold)),
      .port_alloc_credit_ok        ({NUM_VCS{1'b1}}),
      .alloc_buffer_read_valid     (read_valid),
      .alloc_buffer_read_vc        (read_vc),
      .alloc_port_grant_valid_s11  (grant_valid),
      .alloc_port_grant_row_s11    (grant_row),
      .alloc_port_grant_vc_s11     (grant_vc),
      .alloc_port_grant_tail_s11   (),
      .alloc_port_grant_discard_s11(grant_discard),
      .alloc_colbuf_credit         (),
      .alloc_colbuf_blocked        (blocked)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Column buffer model: row 0 queues class-3 packets on VC 0, row 1 an
  // endless class-0 stream on VC 1, each with the flit behind its front for
  // the cycle between a pick and its read
  int slow_length     [$];
  int slow_sent;
  int slow_tail_cycle;
  int cycle;
  int fast_sent;
  int errors = 0;

  always_comb begin
    front_valid = '0;
    front_head  = '0;
    front_tail  = '0;
    front_class = '0;
    occupancy   = '0;
    front_stamp = '0;
    second_valid = '0;
    second_head  = '0;
    second_tail  = '0;
    second_class = '0;
    reqcount    = '0;
    if (slow_length.size() > 0) begin
      front_valid[0][0] = 1'b1;
      front_head[0][0]  = slow_sent == 0;
      front_tail[0][0]  = slow_sent == slow_length[0] - 1;
      front_class[0][0] = sclass_t'(3);
      front_stamp[0][0] = stamp_clock;
      occupancy[0][0]   = CBUF_CNT_W'(CBUF_DEPTH);
      reqcount[0][0]    = REQCOUNT_W'(1);
      second_class[0][0] = sclass_t'(3);
      if (slow_sent + 1 < slow_length[0]) begin
        second_valid[0][0] = 1'b1;
        second_tail[0][0]  = slow_sent + 2 == slow_length[0];
      end else if (slow_length.size() > 1) begin
        second_valid[0][0] = 1'b1;
        second_head[0][0]  = 1'b1;
        second_tail[0][0]  = slow_length[1] == 1;
      end
    end
    front_valid[1][1] = 1'b1;
    front_head[1][1]  = fast_sent % LongPacket == 0;
    front_tail[1][1]  = fast_sent % LongPacket == LongPacket - 1;
    front_class[1][1] = sclass_t'(0);
    front_stamp[1][1] = stamp_clock;
    occupancy[1][1]   = CBUF_CNT_W'(CBUF_DEPTH);
    reqcount[1][1]    = REQCOUNT_W'(1);
    second_valid[1][1] = 1'b1;
    second_head[1][1]  = (fast_sent + 1) % LongPacket == 0;
    second_tail[1][1]  = (fast_sent + 1) % LongPacket == LongPacket - 1;
    second_class[1][1] = sclass_t'(0);
  end

  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    cycle <= cycle + 1;
    if (read_valid[0] && read_vc == vc_t'(0) && slow_length.size() > 0) begin
      if (slow_sent == slow_length[0] - 1) begin
        void'(slow_length.pop_front());
        slow_sent <= 0;
        slow_tail_cycle <= cycle;
      end else begin
        slow_sent <= slow_sent + 1;
      end
    end
    if (read_valid[1] && read_vc == vc_t'(1)) begin
      fast_sent <= fast_sent + 1;
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  task automatic restart();
    rst_n  = 1'b0;
    lifted = '0;
    slow_length.delete();
    slow_sent = 0;
    slow_tail_cycle = -1;
    fast_sent = 0;
    cycle = 0;
    tick(2);
    rst_n = 1'b1;
    tick(1);
  endtask

  // The owner streams slowly, then a short lift must carry it to its tail
  task automatic run_short_lift();
    int lift_cycle;
    int left;
    int limit;

    restart();
    slow_length.push_back(LongPacket);
    tick(SlowStart);
    left = LongPacket - slow_sent;
    if (left < LongPacket / 2) begin
      $display("ERROR short lift: row 0 sent %0d flits before the lift, expected a slow start",
               slow_sent);
      errors++;
    end
    lift_cycle   = cycle;
    lifted[0][0] = 1'b1;
    tick(LiftCycles);
    lifted[0][0] = 1'b0;
    limit = left + Slack;
    tick(limit + 2);
    if (slow_tail_cycle < lift_cycle || slow_tail_cycle - lift_cycle > limit) begin
      $display("ERROR short lift: %0d flits left at cycle %0d, tail at %0d, expected by %0d", left,
               lift_cycle, slow_tail_cycle, lift_cycle + limit);
      errors++;
    end else begin
      $display("short lift: %0d flits left at cycle %0d, tail at %0d", left, lift_cycle,
               slow_tail_cycle);
    end
  endtask

  // After the lifted packet's tail the next packet of the row gets its class share again
  task automatic run_lift_ends_at_tail();
    int sent_after;

    restart();
    slow_length.push_back(LongPacket);
    slow_length.push_back(LongPacket);
    tick(SlowStart);
    lifted[0][0] = 1'b1;
    tick(LiftCycles);
    lifted[0][0] = 1'b0;
    tick(LongPacket + Slack);
    sent_after = slow_sent;
    tick(SlowStart);
    if (slow_length.size() != 1 || slow_sent - sent_after > SlowStart / 16) begin
      $display("ERROR lift ends at tail: next packet sent %0d flits in %0d cycles",
               slow_sent - sent_after, SlowStart);
      errors++;
    end else begin
      $display("lift ends at tail: next packet sent %0d flits in %0d cycles",
               slow_sent - sent_after, SlowStart);
    end
  endtask

  initial begin
    stamp_clock = '0;
    rst_n = 1'b0;
    run_short_lift();
    run_lift_ends_at_tail();
    if (errors == 0) begin
      $display("PASS tb_output_alloc_lift");
    end else begin
      $display("FAIL tb_output_alloc_lift: %0d errors", errors);
    end
    $finish;
  end

endmodule
