// Unit test of a row input whose VC-0 owner stalls downstream, through one switch slice
//
// Row input 0 sends a 33-flit VC-0 packet into column VC (0, 0), whose column
// buffer returns no credit, and back-to-back VC-1 packets into column VC
// (1, 1), which drains at once. The VC-1 packets must pass at the input's full
// rate, so the stalled owner may keep no more than its reserved row-buffer slot.
module tb_switch_stalled_owner;
  import klv_pkg::*;

  localparam int Threshold = 300;
  localparam int LongPacket = 33;
  localparam int ShortPacket = 8;
  localparam int WarmUp = 200;
  localparam int Window = 2000;
  localparam real FullRate = 0.99;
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

  // Column buffer models
  int     column_held     [TILE_ROWS] [NUM_VCS];

  // Results
  int     cycle;
  int     errors;
  int     next_id;
  int     vc1_flits;

  function automatic bit row_credit_ok(int col, int vc);
    int shared;
    shared = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (row_occupancy[col][v] > 1) shared += row_occupancy[col][v] - 1;
    end
    return (row_occupancy[col][vc] == 0)
        || ((shared < SharedRowSlots) && !rowbuf_blocked[col][vc]);
  endfunction

  // Drive the row buses, with no lift requests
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
          end
        end
      end
    end
  end

  // Column buffers drain at once, except that of the stalled column VC (0, 0)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colbuf_credit <= '0;
    end else begin
      colbuf_credit <= '0;
      for (int row = 0; row < TILE_ROWS; row++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (column_held[row][vc] > 0 && !(row == 0 && vc == 0)) begin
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
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (rowbuf_credit[col][vc]) row_occupancy[col][vc]--;
      end
      if (rowbus_valid[col]) begin
        int vc;
        vc = int'(rowbus_flit[col].vc);
        row_occupancy[col][vc]++;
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
        if (vc == 1) vc1_flits++;
      end
    end
  end

  // A packet from row input 0 on arrival VC vc to column VC (vc, vc)
  task automatic queue_packet(int vc, int length);
    int_flit_t flit;
    entry_t entry;
    for (int index = 0; index < length; index++) begin
      flit = '0;
      flit.head = (index == 0);
      flit.tail = (index == length - 1);
      flit.vc = vc_t'(vc);
      flit.out_vc = vc_t'(vc);
      flit.out_port = port_t'({ROW_W'(vc), TileCol});
      flit.data[31:0] = 32'(next_id);
      flit.data[39:32] = 8'(index);
      entry.flit = flit;
      entry.stamp = stamp_clock;
      pending[0][vc].push_back(entry);
    end
    next_id++;
  endtask

  task automatic tick(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Keep the VC-1 backlog topped up
  always @(posedge clk) begin
    if (rst_n && pending[0][1].size() < 2 * ShortPacket) queue_packet(1, ShortPacket);
  end

  initial begin
    real rate;
    int start;
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) cfg_global.class_weight[c] = WEIGHT_W'(1);
    cfg_global.age_threshold = AGE_W'(Threshold);
    stamp_clock = '0;
    cycle = 0;
    errors = 0;
    next_id = 1;
    vc1_flits = 0;
    rst_n = 1'b0;
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) row_occupancy[col][vc] = 0;
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) column_held[row][vc] = 0;
    end
    tick(3);
    queue_packet(0, LongPacket);
    rst_n = 1'b1;
    tick(WarmUp);
    start = vc1_flits;
    tick(Window);
    rate = real'(vc1_flits - start) / real'(Window);
    $display("VC-1 flits %0.3f per cycle past the stalled VC-0 owner, which holds %0d row-buffer slots",
             rate, row_occupancy[0][0]);
    if (rate < FullRate) begin
      $display("ERROR VC-1 rate %0.3f below %0.2f", rate, FullRate);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_switch_stalled_owner");
    end else begin
      $display("FAIL tb_switch_stalled_owner: %0d errors", errors);
    end
    $finish;
  end

endmodule
