// Unit test of whole-path escalation at the output allocator
//
// Row 0 streams a 33-flit packet on link VC 0 and row 1 is chosen as its next
// owner. A head of row 2 then arrives: young, with a stamp past the age
// threshold, or young on a column VC that its subswitch has lifted. An old or
// lifted head must take the next owner's place and follow row 0's tail, and a
// young one must wait behind row 1. A last case checks that escalated heads go
// in the order they escalated, not in round robin.
module tb_output_alloc_age;
  import klv_pkg::*;

  localparam int Threshold = 100;
  localparam int LongPacket = 33;
  localparam int ShortPacket = 8;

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
  stamp_t  [TILE_ROWS-1:0][NUM_VCS-1:0]                 second_stamp;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] reqcount;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                 lifted;
  logic    [TILE_ROWS-1:0]                              read_valid;
  vc_t                                                  read_vc;
  logic                                                 grant_valid;
  logic    [    ROW_W-1:0]                              grant_row;
  vc_t                                                  grant_vc;
  logic                                                 grant_discard;
  logic                                                 grant_tail;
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
      .buffer_alloc_second_class   ('0),
      .buffer_alloc_second_stamp   (second_stamp),
      .buffer_alloc_queued         ('0),
      .colch_alloc_reqcount        (reqcount),
      .colch_alloc_lifted          (lifted),
      .cfg_class_weight            ({NUM_SCLASSES{WEIGHT_W'(1)}}),
      .cfg_age_threshold           (AGE_W'(Threshold)),
      .age_cutoff                  (stamp_clock - stamp_t'(Threshold)),
      .port_alloc_credit_ok        ({NUM_VCS{1'b1}}),
      .alloc_buffer_read_valid     (read_valid),
      .alloc_buffer_read_vc        (read_vc),
      .alloc_port_grant_valid_s11  (grant_valid),
      .alloc_port_grant_row_s11    (grant_row),
      .alloc_port_grant_vc_s11     (grant_vc),
      .alloc_port_grant_tail_s11   (grant_tail),
      .alloc_port_grant_discard_s11(grant_discard),
      .alloc_colbuf_credit         (),
      .alloc_colbuf_blocked        (blocked)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Column buffer model: queued packets of link VC 0 per row, with the flit
  // behind the front for the cycle between a pick and its read
  int     length     [TILE_ROWS] [$];
  stamp_t stamp      [TILE_ROWS] [$];
  int     sent       [TILE_ROWS];
  int     head_order [        $];
  int     errors = 0;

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
    second_stamp = '0;
    reqcount    = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      if (length[k].size() > 0) begin
        front_valid[k][0] = 1'b1;
        front_head[k][0]  = sent[k] == 0;
        front_tail[k][0]  = sent[k] == length[k][0] - 1;
        front_stamp[k][0] = stamp[k][0];
        occupancy[k][0]   = CBUF_CNT_W'(1);
        reqcount[k][0]    = REQCOUNT_W'(1);
        if (sent[k] + 1 < length[k][0]) begin
          second_valid[k][0] = 1'b1;
          second_tail[k][0]  = sent[k] + 2 == length[k][0];
          second_stamp[k][0] = stamp[k][0];
        end else if (length[k].size() > 1) begin
          second_valid[k][0] = 1'b1;
          second_head[k][0]  = 1'b1;
          second_tail[k][0]  = length[k][1] == 1;
          second_stamp[k][0] = stamp[k][1];
        end
      end
    end
  end

  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    for (int k = 0; k < TILE_ROWS; k++) begin
      if (read_valid[k] && read_vc == '0 && length[k].size() > 0) begin
        if (sent[k] == 0) head_order.push_back(k);
        if (sent[k] == length[k][0] - 1) begin
          void'(length[k].pop_front());
          void'(stamp[k].pop_front());
          sent[k] <= 0;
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
    rst_n  = 1'b0;
    lifted = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      length[k].delete();
      stamp[k].delete();
      sent[k] = 0;
    end
    head_order.delete();
    tick(2);
    rst_n = 1'b1;
    tick(1);
  endtask

  task automatic arrive(int row, int packet_length, int age);
    length[row].push_back(packet_length);
    stamp[row].push_back(stamp_clock - stamp_t'(age));
  endtask

  function automatic void check_order(string name, int expected[$]);
    if (head_order != expected) begin
      $display("ERROR %s: heads went in row order %p, expected %p", name, head_order, expected);
      errors++;
    end else begin
      $display("%s: heads in row order %p", name, head_order);
    end
  endfunction

  // One case: row 2 arrives old, lifted or young; the expected head order follows
  task automatic run_case(string name, int age, bit lift, int expected[$]);
    restart();
    length[0].push_back(LongPacket);
    stamp[0].push_back(stamp_clock);
    tick(3);
    length[1].push_back(ShortPacket);
    stamp[1].push_back(stamp_clock);
    tick(4);
    length[2].push_back(ShortPacket);
    stamp[2].push_back(stamp_clock - stamp_t'(age));
    lifted[2][0] = lift;
    tick(LongPacket + 2 * ShortPacket + 20);
    check_order(name, expected);
  endtask

  // Row 4 escalates first and becomes the next owner, then rows 3 and 2 escalate
  // in that order. Round robin after row 4 would take row 2 first.
  task automatic run_order_case();
    restart();
    arrive(0, LongPacket, 0);
    tick(3);
    arrive(1, ShortPacket, 0);
    tick(4);
    arrive(4, ShortPacket, Threshold + 50);
    tick(3);
    arrive(3, ShortPacket, Threshold + 50);
    tick(3);
    arrive(2, ShortPacket, Threshold + 50);
    tick(LongPacket + 4 * ShortPacket + 20);
    check_order("escalated heads go in the order they escalated", '{0, 4, 3, 2, 1});
  endtask

  initial begin
    stamp_clock = '0;
    rst_n = 1'b0;
    run_case("young head waits behind the chosen next owner", 0, 1'b0, '{0, 1, 2});
    run_case("old head takes the next owner's place", Threshold + 50, 1'b0, '{0, 2, 1});
    run_case("head on a lifted column VC takes the next owner's place", 0, 1'b1, '{0, 2, 1});
    run_case("head short of the threshold waits", Threshold - 60, 1'b0, '{0, 1, 2});
    run_order_case();
    if (errors == 0) begin
      $display("PASS tb_output_alloc_age");
    end else begin
      $display("FAIL tb_output_alloc_age: %0d errors", errors);
    end
    $finish;
  end

endmodule
