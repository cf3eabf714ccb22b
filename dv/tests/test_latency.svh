// Zero-load latency of unordered packets from every terminal port of the mixed
// fabric to the single-link groups, one packet at a time. With +ADAPTIVE these
// heads are the ones the adaptive unit may decide, and at zero load they stay
// minimal, so the model's exact ports still hold.
task automatic test_latency_groups();
  int id;
  int mclass;
  int groups;

  cfg_mixed_fabric();
  groups = 0;
  for (int g = 0; g < MIXED_GROUPS; g += 2) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(m_role[p]) != ROLE_TERMINAL) continue;
      mclass = rand_range(0, 1);
      id = pkt_create(p, mclass * NUM_LEVELS,
                      hdr_make(int'(make_address(g, 0, 0)), terminal_address(p), 4, mclass,
                               rand_range(0, 3)));
      pkt_send(id);
      // The estimate of the last packet's output has to decay to zero, or the
      // next head may fairly go non-minimal
      tb_drain(2000, 64);
    end
    groups++;
  end

  $display("latency_groups: %0d packets to %0d groups, mean %0.2f, worst %0d", latency_count,
           groups, real'(latency_sum) / real'(latency_count), latency_max);
  tb_figure("max_zero_load_latency_groups", real'(latency_max), "<=", 16.0);
  if (latency_max > 16) tb_fail($sformatf("zero-load latency %0d above 16", latency_max));
endtask

// Zero-load head latency over every port pair, one permutation per round
task automatic test_latency();
  int id;
  int mclass;
  int round_max;
  int worst_in;
  int worst_out;

  if ($test$plusargs("LATENCY_GROUPS")) begin
    test_latency_groups();
    return;
  end

  cfg_terminal_fabric();

  // Input p sends to p + round, so no two packets meet in a subswitch or output
  for (int round = 0; round < NUM_PORTS; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      mclass = rand_range(0, 1);
      id = pkt_create(p, mclass * NUM_LEVELS,
                      hdr_make(terminal_address((p + round) % NUM_PORTS), terminal_address(p),
                               4, mclass, rand_range(0, 3)));
      pkt_send(id);
    end
    tb_drain(2000, 8);
  end

  worst_in = pkt_src[latency_worst_id];
  worst_out = pkt_out_port[latency_worst_id];
  $display("latency: %0d packets, mean %0.2f, worst %0d from %0d to %0d", latency_count,
           real'(latency_sum) / real'(latency_count), latency_max, worst_in, worst_out);
  tb_figure("max_zero_load_latency", real'(latency_max), "<=", 16.0);
  if (latency_count != NUM_PORTS * NUM_PORTS) begin
    tb_fail($sformatf("latency measured on %0d packets", latency_count));
  end
  if (latency_max > 16) tb_fail($sformatf("zero-load latency %0d above 16", latency_max));
endtask
