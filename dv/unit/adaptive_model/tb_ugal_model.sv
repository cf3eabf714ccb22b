// UGAL compare of the adaptive decision unit against the decision function of the reference model
module tb_ugal_model;
  import klv_pkg::*;
  import klv_tb_model_pkg::*;

  localparam int RandomVectors = 200_000;
  localparam int BiasCorners[5] = '{0, 1, 7, 64, 255};
  string Seeds[3] = '{"ugal_a", "ugal_b", "ugal_c"};

  adapt_side_t side;
  logic mclass;
  logic [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate;
  logic [NUM_PORTS-1:0][1:0] port_role;
  logic [BIAS_W-1:0] ugal_bias;
  logic take_nonminimal;
  adapt_route_t route;

  int errors = 0;
  int checks = 0;
  int nonminimal_count = 0;

  klv_ugal_decide u_dut (
    .side(side),
    .mclass(mclass),
    .cong_estimate(cong_estimate),
    .ugal_bias(ugal_bias),
    .take_nonminimal(take_nonminimal),
    .route(route)
  );

  // Inputs of one decision as the model sees them
  function automatic decision_in_t model_inputs();
    decision_in_t in;
    in.adaptive_enable = side.kind != ADAPT_NONE;
    in.ordered = 1'b0;
    in.nonminimal = 1'b0;
    in.in_dest_group = 1'b0;
    in.arrival_role = (side.kind == ADAPT_PROGRESSIVE) ? ROLE_LOCAL : ROLE_TERMINAL;
    in.arrival_level = 0;
    in.minimal_ok = 1'b1;
    in.minimal_port = int'(side.min_port);
    in.minimal_role = int'(port_role[side.min_port]);
    in.minimal_level = clamp_level((in.minimal_role == ROLE_GLOBAL ||
                                    side.kind == ADAPT_PROGRESSIVE) ? 1 : 0);
    in.q_minimal = int'(cong_estimate[side.min_port]);
    in.candidate_usable = 1'b1;
    in.candidate_port = int'(side.nm_port);
    in.candidate_role = int'(port_role[side.nm_port]);
    in.candidate_group = int'(side.inter_group);
    in.q_candidate = int'(cong_estimate[side.nm_port]);
    in.bias = int'(ugal_bias);
    return in;
  endfunction

  task automatic check(input string what);
    decision_in_t in;
    decision_out_t expected;
    int expected_vc;
    side.min_global = (port_role[side.min_port] == 2'(ROLE_GLOBAL));
    side.nm_global = (port_role[side.nm_port] == 2'(ROLE_GLOBAL));
    #1;
    checks++;
    in = model_inputs();
    expected = model_decision(in);
    expected_vc = int'(mclass) * NUM_LEVELS + expected.level;
    if (side.kind == ADAPT_NONE) begin
      if (take_nonminimal !== 1'b0) begin
        errors++;
        if (errors <= 10) $display("ERROR %s: kind none, take_nonminimal %b", what, take_nonminimal);
      end
      return;
    end
    nonminimal_count += int'(expected.nonminimal);
    // The route output is the non-minimal route, and it applies only when taken
    if (take_nonminimal !== expected.nonminimal ||
        (expected.nonminimal && (route.nonminimal !== 1'b1 || int'(route.port) != expected.port ||
                                 int'(route.vc) != expected_vc ||
                                 int'(route.inter_group) != expected.inter_group))) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %s: kind %0d min %0d role %0d q %0d, nm %0d role %0d q %0d, group %0d",
                 what, side.kind, in.minimal_port, in.minimal_role, in.q_minimal,
                 in.candidate_port, in.candidate_role, in.q_candidate, in.candidate_group);
        $display("  bias %0d mclass %0d: got take %b port %0d vc %0d nm %b group %0d", in.bias,
                 mclass, take_nonminimal, route.port, route.vc, route.nonminimal,
                 route.inter_group);
        $display("  expected take %b port %0d vc %0d group %0d", expected.nonminimal,
                 expected.port, expected_vc, expected.inter_group);
      end
    end
  endtask

  // Two distinct ports, roles local or global, the rest of the estimates random
  task automatic random_setting(input int kind);
    int min_port;
    int nm_port;
    min_port = rand_range(0, NUM_PORTS - 1);
    do nm_port = rand_range(0, NUM_PORTS - 1); while (nm_port == min_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cong_estimate[p] = CONG_W'(rand32());
      port_role[p] = 2'(rand_range(0, 3));
    end
    port_role[min_port] = (kind == ADAPT_PROGRESSIVE) ? 2'(ROLE_GLOBAL) : 2'(rand_range(2, 3));
    port_role[nm_port] = 2'(rand_range(2, 3));
    side.kind = adapt_kind_e'(kind);
    side.min_port = port_t'(min_port);
    side.nm_port = port_t'(nm_port);
    side.inter_group = GROUP_FIELD_W'(rand32());
    mclass = rand_range(0, 1) == 1;
  endtask

  initial begin
    int kind;
    int unsigned seed;

    // Every pair of estimates with every role pair, at the corner biases
    rand_seed(seed_hash("ugal_sweep"));
    for (int k = 0; k < 2; k++) begin
      kind = (k == 0) ? ADAPT_SOURCE : ADAPT_PROGRESSIVE;
      for (int roles = 0; roles < 4; roles++) begin
        if (kind == ADAPT_PROGRESSIVE && roles[0] == 1'b0) continue;
        foreach (BiasCorners[b]) begin
          random_setting(kind);
          port_role[side.min_port] = roles[0] ? 2'(ROLE_GLOBAL) : 2'(ROLE_LOCAL);
          port_role[side.nm_port] = roles[1] ? 2'(ROLE_GLOBAL) : 2'(ROLE_LOCAL);
          ugal_bias = BIAS_W'(BiasCorners[b]);
          for (int qm = 0; qm < 64; qm++) begin
            for (int qn = 0; qn < 64; qn++) begin
              cong_estimate[side.min_port] = CONG_W'(qm);
              cong_estimate[side.nm_port] = CONG_W'(qn);
              check("sweep");
            end
          end
        end
      end
    end

    // Random vectors on named seeds, with near-ties made common
    foreach (Seeds[s]) begin
      seed = seed_hash(Seeds[s]);
      rand_seed(seed);
      for (int n = 0; n < RandomVectors; n++) begin
        random_setting(rand_range(0, 5) == 0 ? ADAPT_NONE :
                       (rand_range(0, 1) == 0 ? ADAPT_SOURCE : ADAPT_PROGRESSIVE));
        ugal_bias = BIAS_W'(rand_range(0, 3) == 0 ? rand32() : rand_range(0, 8));
        if (rand_range(0, 1) == 0) begin
          cong_estimate[side.nm_port] = CONG_W'(rand_range(0, 31));
          cong_estimate[side.min_port] =
              CONG_W'((int'(cong_estimate[side.nm_port]) * 2 + rand_range(-2, 2)) & 63);
        end
        check(Seeds[s]);
      end
    end

    $display("tb_ugal_model: %0d checks, %0d non-minimal, %0d errors", checks, nonminimal_count,
             errors);
    if (errors == 0) $display("tb_ugal_model PASS");
    else $display("tb_ugal_model FAIL");
    $finish;
  end

endmodule
