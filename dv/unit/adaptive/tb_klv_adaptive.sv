// Unit testbench: UGAL compare and congestion estimator against models written from the specification
module tb_klv_adaptive;
  import klv_pkg::*;

  localparam int DECIDE_TRIALS = 20000;
  localparam int FILTER_CYCLES = 20000;
  localparam int FILTER_FRAC = 15;
  localparam int SEED_DECIDE = 7001;
  localparam int SEED_FILTER = 7002;

  logic clk;
  logic rst_n;
  int   errors = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // UGAL compare
  adapt_side_t                              side;
  logic                                     mclass;
  logic         [NUM_PORTS-1:0][CONG_W-1:0] estimates;
  logic         [NUM_PORTS-1:0][      1:0]  roles;
  logic         [   BIAS_W-1:0]             bias;
  logic                                     take_nonminimal;
  adapt_route_t                             route;

  klv_ugal_decide u_decide (
      .side           (side),
      .mclass         (mclass),
      .cong_estimate  (estimates),
      .ugal_bias      (bias),
      .take_nonminimal(take_nonminimal),
      .route          (route)
  );

  // Estimator
  logic [NUM_VCS-1:0][ALLOT_W-1:0]                   ds_allotment;
  logic [NUM_VCS-1:0][ALLOT_W-1:0]                   credit;
  logic [TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy;
  logic [CONG_SHIFT_W-1:0]                           filter_shift;
  logic [CONG_SHIFT_W-1:0]                           scale;
  logic [CONG_W-1:0]                                 estimate;

  klv_congestion_est u_estimator (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ds_allotment              (ds_allotment),
      .port_estimator_credit     (credit),
      .buffer_estimator_occupancy(occupancy),
      .filter_shift              (filter_shift),
      .scale                     (scale),
      .estimate                  (estimate)
  );

  // Decision function of the specification
  function automatic bit model_take(input int kind, input int q_min, input int q_nm,
                                    input bit min_global, input bit nm_global, input int ugal_bias);
    int hops_min;
    int hops_nm;
    if (kind == 0) return 0;
    hops_min = min_global ? 2 : 3;
    hops_nm  = nm_global ? 4 : 5;
    return q_min * hops_min > q_nm * hops_nm + ugal_bias;
  endfunction

  function automatic int model_level(input int kind, input bit nm_global);
    int level;
    level = (kind == 1 && !nm_global) ? 0 : 1;
    return (level > NUM_LEVELS - 1) ? NUM_LEVELS - 1 : level;
  endfunction

  task automatic check_decisions();
    int seed;
    int taken;
    seed = SEED_DECIDE;
    taken = 0;
    void'($urandom(seed));
    for (int trial = 0; trial < DECIDE_TRIALS; trial++) begin
      int kind;
      int expected_vc;
      bit expected_take;
      bit min_global;
      bit nm_global;

      kind = $urandom_range(2);
      side = '{
          kind: adapt_kind_e'(kind),
          min_port: port_t'($urandom),
          min_global: 1'b0,
          nm_port: port_t'($urandom),
          nm_global: 1'b0,
          inter_group: GROUP_FIELD_W'($urandom)
      };
      mclass = 1'($urandom);
      for (int port = 0; port < NUM_PORTS; port++) begin
        // Mostly small loads, with saturated ones mixed in
        estimates[port] = ($urandom_range(3) == 0) ? CONG_W'(63) : CONG_W'($urandom_range(40));
        roles[port] = 2'($urandom_range(3, 2));
      end
      side.min_global = (roles[side.min_port] == 2'(ROLE_GLOBAL));
      side.nm_global = (roles[side.nm_port] == 2'(ROLE_GLOBAL));
      bias = ($urandom_range(1) == 0) ? '0 : BIAS_W'($urandom);
      #1;

      min_global = (roles[side.min_port] == 2'(ROLE_GLOBAL));
      nm_global = (roles[side.nm_port] == 2'(ROLE_GLOBAL));
      expected_take = model_take(kind, int'(estimates[side.min_port]), int'(estimates[side.nm_port]),
                                 min_global, nm_global, int'(bias));
      expected_vc = int'(mclass) * NUM_LEVELS + model_level(kind, nm_global);

      if (take_nonminimal !== expected_take) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL decide trial %0d: kind %0d q_min %0d q_nm %0d bias %0d take %b expected %b",
                   trial, kind, estimates[side.min_port], estimates[side.nm_port], bias,
                   take_nonminimal, expected_take);
        end
      end
      if (expected_take && ((int'(route.vc) != expected_vc) || (route.port != side.nm_port) ||
                            !route.nonminimal || (route.inter_group != side.inter_group))) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL decide trial %0d: route port %0d vc %0d, expected port %0d vc %0d", trial,
                   route.port, route.vc, side.nm_port, expected_vc);
        end
      end
      taken += int'(take_nonminimal);
    end
    $display("decide: %0d trials, %0d non-minimal", DECIDE_TRIALS, taken);
    if (taken == 0 || taken == DECIDE_TRIALS) begin
      errors++;
      $display("FAIL decide: random trials never exercised both outcomes");
    end
  endtask

  // Estimator model: raw load of cycle t enters F at the update that ends
  // cycle t + 4, and the estimate output in cycle t + 1 comes from F of cycle t
  longint raw_history[$];
  longint filtered;
  int     compared;

  function automatic longint raw_load();
    longint load;
    load = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (ds_allotment[vc] > credit[vc]) load += longint'(ds_allotment[vc]) - longint'(credit[vc]);
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) load += longint'(occupancy[row][vc]);
    end
    return load;
  endfunction

  function automatic int model_estimate(input longint value, input int scale_now);
    longint load;
    load = (value >> FILTER_FRAC) >> scale_now;
    return (load > 63) ? 63 : int'(load);
  endfunction

  task automatic drive_load(input int phase);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if ($urandom_range(15) == 0) ds_allotment[vc] = ALLOT_W'($urandom_range(256));
      case (phase)
        0: credit[vc] = ALLOT_W'($urandom_range(256));
        1: credit[vc] = ds_allotment[vc];
        default: begin
          if (credit[vc] > 0 && $urandom_range(1)) credit[vc] = credit[vc] - 1;
          else if (credit[vc] < 256) credit[vc] = credit[vc] + 1;
        end
      endcase
    end
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        occupancy[row][vc] = (phase == 1) ? '0 : CBUF_CNT_W'($urandom_range(CBUF_DEPTH / NUM_VCS));
      end
    end
  endtask

  task automatic check_estimator();
    int seed;
    int expected;
    int nonzero;
    seed = SEED_FILTER;
    void'($urandom(seed));
    filtered = 0;
    compared = 0;
    nonzero = 0;
    expected = 0;
    raw_history.delete();
    for (int cycle = 0; cycle < FILTER_CYCLES; cycle++) begin
      longint term;
      // Inputs change away from the clock edge, where the last edge's
      // estimate is compared
      @(negedge clk);
      if (cycle > 8) begin
        if (int'(estimate) != expected) begin
          errors++;
          if (errors < 10) begin
            $display("FAIL estimate cycle %0d: %0d expected %0d", cycle, estimate, expected);
          end
        end
        compared++;
        nonzero += int'(estimate != '0);
      end
      if (cycle % 2000 == 0) begin
        filter_shift = CONG_SHIFT_W'($urandom_range(6));
        scale = CONG_SHIFT_W'($urandom_range(3));
      end
      drive_load((cycle / 500) % 3);
      raw_history.push_back(raw_load());

      // The estimate registered at this edge comes from F before its update
      @(posedge clk);
      expected = model_estimate(filtered, int'(scale));
      if (raw_history.size() > 4) begin
        term = (raw_history[raw_history.size()-5] << FILTER_FRAC) >> int'(filter_shift);
      end else begin
        term = 0;
      end
      filtered = filtered - (filtered >> int'(filter_shift)) + term;
    end
    $display("estimate: %0d cycles compared, %0d nonzero", compared, nonzero);
    if (nonzero == 0) begin
      errors++;
      $display("FAIL estimate: never rose above zero");
    end
  endtask

  initial begin
    rst_n = 1'b0;
    ds_allotment = '0;
    credit = '0;
    occupancy = '0;
    filter_shift = '0;
    scale = '0;
    side = '0;
    mclass = 1'b0;
    estimates = '0;
    roles = '0;
    bias = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    check_decisions();
    check_estimator();

    if (errors == 0) begin
      $display("PASS tb_klv_adaptive");
    end else begin
      $display("FAIL tb_klv_adaptive: %0d errors", errors);
    end
    $finish;
  end

endmodule
