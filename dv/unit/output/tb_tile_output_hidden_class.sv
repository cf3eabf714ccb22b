// Class shares at one output when a class waits behind another in a column buffer
module tb_tile_output_hidden_class;
  import klv_pkg::*;

  localparam int R = TILE_ROWS;
  localparam int V = NUM_VCS;
  localparam int WarmUp = 300;
  localparam int Window = 18000;
  localparam real Tolerance = 0.05;
  localparam int Allotment = 64;

  // Row 6 carries classes 0 and 3 on link VC 0 in this order, row 7 class 0
  localparam int MixedRow = 6 % R;
  localparam int PlainRow = 7 % R;
  localparam int MixedPattern[4] = '{0, 0, 0, 3};

  logic                                            clk;
  logic                                            rst_n;
  cfg_global_t                                     cfg_global;
  cfg_port_t                                       cfg_port;
  logic        [     R-1:0]                        colch_valid;
  int_flit_t   [     R-1:0]                        colch_flit;
  logic        [     R-1:0][V-1:0][REQCOUNT_W-1:0] colch_reqcount;
  logic        [     R-1:0][V-1:0]                 colbuf_credit;
  logic        [     R-1:0][V-1:0]                 colbuf_blocked;
  logic                                            tx_valid;
  logic                                            tx_head;
  logic                                            tx_tail;
  logic                                            tx_poison;
  vc_t                                             tx_vc;
  logic        [FLIT_W-1:0]                        tx_data;
  logic        [     V-1:0]                        tx_credit;
  stamp_t                                          stamp_clock;

  klv_tile_output u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_up              (rst_n),
      .fault_drain          (1'b0),
      .output_fault_starved (),
      .output_fault_activity(),
      .output_fault_busy    (),
      .cfg_global           (cfg_global),
      .cfg_port             (cfg_port),
      .output_event         (),
      .colch_valid          (colch_valid),
      .colch_flit           (colch_flit),
      .colch_stamp          ({R{stamp_clock}}),
      .colch_reqcount       (colch_reqcount),
      .colch_lifted         ('0),
      .age_cutoff           (stamp_clock - stamp_t'(cfg_global.age_threshold)),
      .colbuf_credit        (colbuf_credit),
      .colbuf_blocked       (colbuf_blocked),
      .tx_valid             (tx_valid),
      .tx_head              (tx_head),
      .tx_tail              (tx_tail),
      .tx_poison            (tx_poison),
      .tx_vc                (tx_vc),
      .tx_data              (tx_data),
      .tx_credit            (tx_credit),
      .cong_estimate        ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) stamp_clock <= stamp_clock + stamp_t'(1);

  int packet_length;
  int flits_sent    [           R];
  int occupancy     [           R];
  int granted       [           V];
  int class_flits   [NUM_SCLASSES];
  int errors;

  function automatic int class_of(int row, int flit);
    if (row == MixedRow) begin
      return MixedPattern[(flit/packet_length)%4];
    end
    return 0;
  endfunction

  // Column channel senders on link VC 0 under the reserved-slot rule, and a
  // partner that returns every credit at once
  task automatic step();
    tx_credit = '0;
    if (tx_valid) begin
      class_flits[int'(tx_data[7:0])]++;
      if (granted[tx_vc] == 0) begin
        $display("ERROR flit on VC %0d without credit", tx_vc);
        errors++;
      end else begin
        granted[tx_vc]--;
      end
    end
    for (int w = 0; w < V; w++) begin
      if (rst_n && granted[w] < Allotment) begin
        tx_credit[w] = 1'b1;
        granted[w]++;
      end
    end

    colch_valid = '0;
    for (int k = 0; k < R; k++) begin
      bit room;
      occupancy[k] -= int'(colbuf_credit[k][0]);
      room = (occupancy[k] == 0) || (occupancy[k] - 1 < CBUF_DEPTH - V && !colbuf_blocked[k][0]);
      if (rst_n && (k == MixedRow || k == PlainRow) && room) begin
        int sclass;
        sclass = class_of(k, flits_sent[k]);
        colch_valid[k] = 1'b1;
        colch_flit[k] = '0;
        colch_flit[k].head = (flits_sent[k] % packet_length == 0);
        colch_flit[k].tail = (flits_sent[k] % packet_length == packet_length - 1);
        colch_flit[k].out_vc = '0;
        colch_flit[k].sclass = sclass_t'(sclass);
        colch_flit[k].data = FLIT_W'(sclass);
        occupancy[k]++;
        flits_sent[k]++;
      end
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  function automatic real weight_of(int sclass);
    return (cfg_global.class_weight[sclass] == '0) ? 1.0 : real'(cfg_global.class_weight[sclass]);
  endfunction

  task automatic run_case(string name, int length);
    int  counted  [NUM_SCLASSES];
    int  total;
    real expected;
    real ratio;

    @(negedge clk);
    rst_n = 1'b0;
    colch_valid = '0;
    tx_credit = '0;
    packet_length = length;
    for (int k = 0; k < R; k++) begin
      flits_sent[k] = 0;
      occupancy[k]  = 0;
    end
    for (int w = 0; w < V; w++) begin
      granted[w] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();
    run_cycles(WarmUp);

    for (int c = 0; c < NUM_SCLASSES; c++) begin
      counted[c] = -class_flits[c];
    end
    run_cycles(Window);
    total = 0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      counted[c] += class_flits[c];
      total += counted[c];
    end

    if (total < Window - Window / 100) begin
      $display("ERROR %s: link carried %0d flits in %0d cycles", name, total, Window);
      errors++;
    end
    for (int c = 0; c < NUM_SCLASSES; c += 3) begin
      expected = weight_of(c) / (weight_of(0) + weight_of(3));
      ratio = real'(counted[c]) / (expected * real'(total));
      $display("%s: class %0d %0d flits, %.3f of its weight share", name, c, counted[c], ratio);
      if (ratio < 1.0 - Tolerance || ratio > 1.0 + Tolerance) begin
        $display("ERROR %s: class %0d outside %.2f of its weight share", name, c, Tolerance);
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    stamp_clock = '0;
    cfg_global = '0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      cfg_global.class_weight[c] = WEIGHT_W'(CLASS_WEIGHT_RESET[c]);
      class_flits[c] = 0;
    end
    cfg_global.age_threshold = AGE_W'(AGE_THRESHOLD_RESET);
    cfg_port = '0;
    colch_valid = '0;
    colch_flit = '0;
    tx_credit = '0;
    packet_length = 1;

    // Two inputs behind the mixed row, one behind the other
    colch_reqcount = '0;
    colch_reqcount[MixedRow][0] = REQCOUNT_W'(2);
    colch_reqcount[PlainRow][0] = REQCOUNT_W'(1);

    rst_n = 1'b0;
    run_case("1-flit packets", 1);
    run_case("4-flit packets", 4);

    if (errors == 0) begin
      $display("PASS tb_tile_output_hidden_class");
    end else begin
      $display("FAIL tb_tile_output_hidden_class: %0d errors", errors);
    end
    $finish;
  end

endmodule
