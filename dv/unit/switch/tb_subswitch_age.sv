// Unit test of whole-path escalation at the subswitch
//
// Row input 0 streams a 33-flit packet into column VC 0 of column output 0,
// and row input 1 gets the reservation as its next owner. A head of row input
// 2 then reaches its row-buffer front, young or with a stamp past the age
// threshold. An old head must take the reservation, follow input 0's tail and
// lift the column VC toward the output while it waits, and a young one must
// wait behind input 1. A young head whose input asks to lift it, because an
// escalated head there waits for its row-buffer slots, must go like an old one.
module tb_subswitch_age;
  import klv_pkg::*;

  localparam int Threshold = 100;
  localparam int LongPacket = 33;
  localparam int ShortPacket = 8;

  logic                                                     clk;
  logic                                                     rst_n;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0]                     front_valid;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0]                     front_head;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0]                     front_tail;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0][         ROW_W-1:0] front_row;
  vc_t     [TILE_COLS-1:0][NUM_VCS-1:0]                     front_out_vc;
  sclass_t [TILE_COLS-1:0][NUM_VCS-1:0]                     front_class;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0][    RBUF_CNT_W-1:0] front_count;
  stamp_t  [TILE_COLS-1:0][NUM_VCS-1:0]                     front_stamp;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0]                     front_lift;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                     colbuf_credit;
  logic    [TILE_COLS-1:0]                                  read_valid;
  vc_t     [TILE_COLS-1:0]                                  read_vc;
  logic    [TILE_ROWS-1:0]                                  column_valid;
  logic    [TILE_ROWS-1:0][         COL_W-1:0]              column_source;
  logic    [TILE_COLS-1:0][NUM_VCS-1:0]                     queue_blocked;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0][    REQCOUNT_W-1:0] column_reqcount;
  logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                     column_lifted;
  stamp_t                                                   stamp_clock;

  klv_subswitch_alloc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_valid      (front_valid),
      .front_head       (front_head),
      .front_tail       (front_tail),
      .front_row        (front_row),
      .front_out_vc     (front_out_vc),
      .front_class      (front_class),
      .front_count      (front_count),
      .front_stamp      (front_stamp),
      .front_lift       (front_lift),
      .second_valid     ('0),
      .second_head      ('0),
      .second_row       ('0),
      .second_out_vc    ('0),
      .second_class     ('0),
      .cfg_class_weight ({NUM_SCLASSES{WEIGHT_W'(1)}}),
      .cfg_age_threshold(AGE_W'(Threshold)),
      .age_cutoff       (stamp_clock - stamp_t'(Threshold)),
      .colbuf_credit    (colbuf_credit),
      .colbuf_blocked   ('0),
      .read_valid       (read_valid),
      .read_vc          (read_vc),
      .column_valid     (column_valid),
      .column_source    (column_source),
      .queue_blocked    (queue_blocked),
      .column_reqcount  (column_reqcount),
      .column_lifted    (column_lifted)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Row buffer model: queued packets of arrival VC 0 per row input, all for
  // column VC 0 of column output 0. The column buffer drains at once.
  int     length     [TILE_COLS] [$];
  stamp_t stamp      [TILE_COLS] [$];
  int     sent       [TILE_COLS];
  int     head_order [$];
  int     lifted_cycles;
  int     errors = 0;

  always_comb begin
    front_valid  = '0;
    front_head   = '0;
    front_tail   = '0;
    front_row    = '0;
    front_out_vc = '0;
    front_class  = '0;
    front_count  = '0;
    front_stamp  = '0;
    for (int col = 0; col < TILE_COLS; col++) begin
      if (length[col].size() > 0) begin
        front_valid[col][0] = 1'b1;
        front_head[col][0]  = sent[col] == 0;
        front_tail[col][0]  = sent[col] == length[col][0] - 1;
        front_stamp[col][0] = stamp[col][0];
        front_count[col][0] = RBUF_CNT_W'(1);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit <= '0;
    end else begin
      colbuf_credit <= '0;
      colbuf_credit[0][0] <= column_valid[0];
    end
  end

  always @(posedge clk) begin
    stamp_clock <= stamp_clock + stamp_t'(1);
    if (column_lifted[0][0]) lifted_cycles++;
    for (int col = 0; col < TILE_COLS; col++) begin
      if (read_valid[col] && read_vc[col] == '0 && length[col].size() > 0) begin
        if (sent[col] == 0) head_order.push_back(col);
        if (sent[col] == length[col][0] - 1) begin
          void'(length[col].pop_front());
          void'(stamp[col].pop_front());
          sent[col] <= 0;
        end else begin
          sent[col] <= sent[col] + 1;
        end
      end
    end
  end

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  // One case: input 2 arrives with the given age; the expected head order follows
  task automatic run_case(string name, int age, bit lift_request, bit lifts, int expected[3]);
    rst_n = 1'b0;
    front_lift = '0;
    for (int col = 0; col < TILE_COLS; col++) begin
      length[col].delete();
      stamp[col].delete();
      sent[col] = 0;
    end
    head_order.delete();
    tick(2);
    rst_n = 1'b1;
    tick(1);

    length[0].push_back(LongPacket);
    stamp[0].push_back(stamp_clock);
    tick(3);
    length[1].push_back(ShortPacket);
    stamp[1].push_back(stamp_clock);
    tick(4);
    lifted_cycles = 0;
    length[2].push_back(ShortPacket);
    stamp[2].push_back(stamp_clock - stamp_t'(age));
    front_lift[2][0] = lift_request;
    tick(LongPacket + 2 * ShortPacket + 20);

    if (head_order.size() != 3 || head_order[0] != expected[0] || head_order[1] != expected[1]
        || head_order[2] != expected[2]) begin
      $display("ERROR %s: heads went in input order %p, expected %p", name, head_order, expected);
      errors++;
    end else if ((lifted_cycles > 0) != lifts) begin
      $display("ERROR %s: column VC lifted for %0d cycles", name, lifted_cycles);
      errors++;
    end else begin
      $display("%s: heads in input order %p, column VC lifted for %0d cycles", name, head_order,
               lifted_cycles);
    end
  endtask

  initial begin
    stamp_clock = '0;
    rst_n = 1'b0;
    run_case("young head waits behind the reserved next owner", 0, 1'b0, 1'b0, '{0, 1, 2});
    run_case("old head takes the reservation and lifts the column VC", Threshold + 50, 1'b0, 1'b1,
             '{0, 2, 1});
    run_case("head short of the threshold waits", Threshold - 60, 1'b0, 1'b0, '{0, 1, 2});
    run_case("head lifted by its input takes the reservation", 0, 1'b1, 1'b1, '{0, 2, 1});
    if (errors == 0) begin
      $display("PASS tb_subswitch_age");
    end else begin
      $display("FAIL tb_subswitch_age: %0d errors", errors);
    end
    $finish;
  end

endmodule
