// Unit test of escalation behind a row-buffer front, through one switch slice
//
// Column output 0 drains one flit in SlowDrain cycles unless its column VC is
// lifted, as the output does for a lifted owner. A head H queued behind a
// waiting packet in its row-buffer queue, or held at its input behind one,
// must get that packet lifted once H reaches the age threshold, and a young H
// must wait until it does.
module tb_switch_buried_age;
  import klv_pkg::*;

  localparam int Threshold = 300;
  localparam int SlowDrain = 64;
  localparam int LongPacket = 33;
  localparam int LiftBound = 120;

  // W is stamped this much younger than H, so that only H can lift it in time
  localparam int WaiterYounger = 200;
  localparam int CaseLimit = 6000;
  localparam int SharedRowSlots = RBUF_DEPTH - NUM_VCS;
  localparam int SharedColumnSlots = CBUF_DEPTH - NUM_VCS;
  localparam logic [COL_W-1:0] TileCol = '0;

  typedef struct {
    int_flit_t flit;
    stamp_t    stamp;
  } entry_t;

  logic                                                   clk;
  logic                                                   rst_n;
  logic      [TILE_COLS-1:0]                              rowbus_valid;
  int_flit_t [TILE_COLS-1:0]                              rowbus_flit;
  stamp_t    [TILE_COLS-1:0]                              rowbus_stamp;
  logic      [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbus_lift;
  logic      [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_credit;
  logic      [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_blocked;
  logic      [TILE_ROWS-1:0]                              colch_valid;
  int_flit_t [TILE_ROWS-1:0]                              colch_flit;
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colch_lifted;
  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_credit;
  cfg_global_t                                            cfg_global;
  stamp_t                                                 stamp_clock;

  /* verilator lint_off PINCONNECTEMPTY */
  klv_tile_switch u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_row      ('0),
      .tile_col      (TileCol),
      .cfg_global    (cfg_global),
      .rowbus_valid  (rowbus_valid),
      .rowbus_flit   (rowbus_flit),
      .rowbus_stamp  (rowbus_stamp),
      .rowbus_lift   (rowbus_lift),
      .age_cutoff    (stamp_clock - stamp_t'(Threshold)),
      .rowbuf_credit (rowbuf_credit),
      .rowbuf_blocked(rowbuf_blocked),
      .colch_valid   (colch_valid),
      .colch_flit    (colch_flit),
      .colch_stamp   (),
      .colch_reqcount(),
      .colch_lifted  (colch_lifted),
      .colbuf_credit (colbuf_credit),
      .colbuf_blocked('0),
      .switch_busy   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Row input models, one flit queue per row input and VC
  entry_t pending         [TILE_COLS] [NUM_VCS] [$];
  int     row_occupancy   [TILE_COLS] [NUM_VCS];
  bit     input_lift_on   [TILE_COLS] [NUM_VCS];

  // Column buffer models
  int     column_held     [TILE_ROWS] [NUM_VCS];

  // Results
  int     cycle;
  int     errors;
  int     next_id;
  int     lifted_cycles;
  int     head_queued     [int];
  int     head_sent       [int];

  function automatic bit row_credit_ok(int col, int vc);
    int shared;
    shared = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (row_occupancy[col][v] > 1) shared += row_occupancy[col][v] - 1;
    end
    return (row_occupancy[col][vc] == 0)
        || ((shared < SharedRowSlots) && !rowbuf_blocked[col][vc]);
  endfunction

  // Drive the row buses and the input lift requests
  always @(negedge clk) begin
    rowbus_valid = '0;
    rowbus_flit  = '0;
    rowbus_stamp = '0;
    rowbus_lift  = '0;
    if (rst_n) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (pending[col][vc].size() == 0) continue;
          if (row_credit_ok(col, vc)) begin
            rowbus_valid[col] = 1'b1;
            rowbus_flit[col]  = pending[col][vc][0].flit;
            rowbus_stamp[col] = pending[col][vc][0].stamp;
            break;
          end else if (input_lift_on[col][vc] && pending[col][vc][0].flit.head
                       && stamp_reached(stamp_clock - stamp_t'(Threshold),
                                        pending[col][vc][0].stamp)) begin
            rowbus_lift[col][vc] = 1'b1;
          end
        end
      end
    end
  end

  // Column buffers drain slowly unless their column VC is lifted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit <= '0;
    end else begin
      colbuf_credit <= '0;
      for (int row = 0; row < TILE_ROWS; row++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (column_held[row][vc] > 0 && (colch_lifted[row][vc] || row != 0
                                           || cycle % SlowDrain == 0)) begin
            column_held[row][vc]--;
            colbuf_credit[row][vc] <= 1'b1;
            break;
          end
        end
      end
    end
  end

  // Bookkeeping at the clock edge
  always @(posedge clk) begin
    cycle++;
    stamp_clock <= stamp_clock + stamp_t'(1);
    if (colch_lifted[0][0]) lifted_cycles++;
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (rowbuf_credit[col][vc]) row_occupancy[col][vc]--;
      end
      if (rowbus_valid[col]) begin
        int vc;
        vc = int'(rowbus_flit[col].vc);
        row_occupancy[col][vc]++;
        if (rowbus_flit[col].head) head_queued[int'(rowbus_flit[col].data[31:0])] = cycle;
        void'(pending[col][vc].pop_front());
      end
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      if (colch_valid[row]) begin
        int vc;
        vc = int'(colch_flit[row].out_vc);
        column_held[row][vc]++;
        if (column_held[row][vc] > SharedColumnSlots + 1) begin
          $display("ERROR column buffer %0d VC %0d over its share", row, vc);
          errors++;
        end
        if (colch_flit[row].head) head_sent[int'(colch_flit[row].data[31:0])] = cycle;
      end
    end
  end

  // A packet from row input col on VC 0 to column VC (row, 0), stamped age cycles back
  function automatic int queue_packet(int col, int row, int length, int age);
    int id;
    int_flit_t flit;
    entry_t entry;
    id = next_id++;
    for (int index = 0; index < length; index++) begin
      flit = '0;
      flit.head = (index == 0);
      flit.tail = (index == length - 1);
      flit.out_port = port_t'({ROW_W'(row), TileCol});
      flit.data[31:0] = 32'(id);
      flit.data[39:32] = 8'(index);
      entry.flit = flit;
      entry.stamp = stamp_clock - stamp_t'(age);
      pending[col][0].push_back(entry);
    end
    return id;
  endfunction

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_case();
    rst_n = 1'b0;
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        pending[col][vc].delete();
        row_occupancy[col][vc] = 0;
        input_lift_on[col][vc] = 1'b0;
      end
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) column_held[row][vc] = 0;
    end
    head_queued.delete();
    head_sent.delete();
    lifted_cycles = 0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
  endtask

  task automatic wait_head(int id);
    int waited;
    waited = 0;
    while (!head_sent.exists(id) && waited++ < CaseLimit) tick(1);
  endtask

  // H must leave within [earliest, latest] cycles of the reference cycle
  task automatic check_head(string name, int id, int reference, int earliest, int latest);
    int delay;
    if (!head_sent.exists(id)) begin
      $display("ERROR %s: head never left within %0d cycles", name, CaseLimit);
      errors++;
      return;
    end
    delay = head_sent[id] - reference;
    if (delay < earliest || delay > latest) begin
      $display("ERROR %s: head left %0d cycles after the reference, expected %0d to %0d", name,
               delay, earliest, latest);
      errors++;
    end else if (lifted_cycles == 0) begin
      $display("ERROR %s: head left %0d cycles after the reference, but column VC (0, 0) was never lifted",
               name, delay);
      errors++;
    end else begin
      $display("%s: head left %0d cycles after the reference (%0d to %0d), column VC lifted %0d cycles",
               name, delay, earliest, latest, lifted_cycles);
    end
  endtask

  // Owner X streams into column VC (0, 0) from row input 0, and W from row
  // input 1 waits for that VC with few enough flits to leave shared slots for
  // H, which heads for the idle column VC (1, 0) behind it.
  task automatic case_behind_waiting_head(string name, int age);
    int owner;
    int waiter;
    int head;
    int reference;
    reset_case();
    owner = queue_packet(0, 0, LongPacket, 0);
    tick(40);
    waiter = queue_packet(1, 0, 4, -WaiterYounger);
    tick(10);
    head = queue_packet(1, 1, 1, age);
    reference = cycle;
    wait_head(head);
    check_head(name, head, reference, (age >= Threshold) ? 0 : Threshold - age - 2,
               (age >= Threshold) ? LiftBound : Threshold - age + LiftBound);
    if (head_sent.exists(head) && head_queued.exists(head) && head_queued[head] > reference + 4) begin
      $display("ERROR %s: H waited at its input until cycle %0d, not behind W", name,
               head_queued[head]);
      errors++;
    end
    if (head_sent.exists(waiter) && head_sent.exists(owner) && head_sent[waiter] < head_sent[owner]) begin
      $display("ERROR %s: W went before the owner", name);
      errors++;
    end
  endtask

  // W fills its share of the row buffer, so H waits at its input, whose lift
  // request stands in for H there. Queued right behind W, H instead gets a
  // shared slot before W's blocked bit reaches the input.
  task automatic case_input_lift(string name, bit right_behind);
    int head;
    int reference;
    reset_case();
    void'(queue_packet(0, 0, LongPacket, 0));
    tick(40);
    void'(queue_packet(1, 0, SharedRowSlots, -WaiterYounger));
    input_lift_on[1][0] = 1'b1;
    if (!right_behind) tick(30);
    head = queue_packet(1, 1, 1, Threshold + 20);
    reference = cycle;
    wait_head(head);
    check_head(name, head, reference, 0, LiftBound);
    if (head_queued.exists(head)) begin
      $display("%s: H went onto the row bus %0d cycles after it was queued", name,
               head_queued[head] - reference);
    end
  endtask

  // Owner X holds column VC (0, 0) and stalls on column-buffer credit with its
  // body at the row-buffer front, and H waits behind X's tail in the same queue
  task automatic case_behind_body(string name);
    int head;
    int reference;
    reset_case();
    void'(queue_packet(0, 0, SharedColumnSlots + 4, 0));
    head = queue_packet(0, 1, 1, Threshold + 20);
    reference = cycle;
    wait_head(head);
    check_head(name, head, reference, 0, LiftBound);
  endtask

  initial begin
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) cfg_global.class_weight[c] = WEIGHT_W'(1);
    cfg_global.age_threshold = AGE_W'(Threshold);
    stamp_clock = '0;
    cycle = 0;
    errors = 0;
    next_id = 1;
    rst_n = 1'b0;
    case_behind_waiting_head("old head behind a waiting head lifts it", Threshold + 20);
    case_behind_waiting_head("young head behind a waiting head waits for its threshold", 0);
    case_input_lift("old head at its input lifts the waiting head", 1'b0);
    case_input_lift("old head right behind a waiting head lifts it", 1'b1);
    case_behind_body("old head behind a stalled body lifts its packet");
    if (errors == 0) begin
      $display("PASS tb_switch_buried_age");
    end else begin
      $display("FAIL tb_switch_buried_age: %0d errors", errors);
    end
    $finish;
  end

endmodule
