// Zero-load head latency with adaptive routing on, over every pair in which the input takes a
// UGAL decision: terminal inputs to every local and global output, and local inputs at level
// 0 to every global output. Each output is the one link of its own remote group.

localparam int AdLatencyGroupBase = 100;
localparam int AdLatencyLimit = 16;

function automatic bit ad_latency_pair(input int in_port, input int out_port);
  if (out_port < AdFirstLocal || out_port > AdLastGlobal) return 1'b0;
  if (in_port < AdTerminals) return 1'b1;
  return in_port < AdFirstGlobal && out_port >= AdFirstGlobal;
endfunction

task automatic test_adaptive_latency();
  int id;
  int mclass;
  int out_port;
  int pairs;
  int worst_in;
  int worst_out;
  logic [HEADER_W-1:0] header;

  ad_fabric();
  for (int bank = 0; bank < 2; bank++) begin
    for (int o = AdFirstLocal; o <= AdLastGlobal; o++) begin
      cfg_group_entry(AdLatencyGroupBase + o, 1'b1, o, 1);
    end
    if (bank == 0) cfg_swap();
  end
  cfg_ugal_bias(0);
  cfg_adaptive(1'b1);

  // Round r sends input p to output p + r, a permutation, so no two heads meet
  pairs = 0;
  for (int round = 0; round < NUM_PORTS; round++) begin
    for (int p = 0; p < AdFirstGlobal; p++) begin
      out_port = (p + round) % NUM_PORTS;
      if (!ad_latency_pair(p, out_port)) continue;
      mclass = rand_range(0, 1);
      header = hdr_make(int'(make_address(AdLatencyGroupBase + out_port, rand_range(0, 31),
                                          rand_range(0, 31))),
                        int'(make_address(AdGroup, AdRouter, p % 32)), rand_range(1, 4), mclass,
                        rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(p, mclass * NUM_LEVELS, header);
      pkt_send(id);
      pairs++;
    end
    tb_drain(2000, 16);
  end

  worst_in = pkt_src[latency_worst_id];
  worst_out = pkt_out_port[latency_worst_id];
  $display("adaptive_latency: %0d pairs, mean %0.2f, worst %0d from %0d to %0d, %0d non-minimal",
           latency_count, real'(latency_sum) / real'(latency_count), latency_max, worst_in,
           worst_out, ad_nonminimal_total());
  tb_figure("adaptive_max_zero_load_latency", real'(latency_max), "<=", real'(AdLatencyLimit));
  if (latency_count != pairs) tb_fail($sformatf("latency measured on %0d of %0d heads",
                                                latency_count, pairs));
  if (ad_nonminimal_total() != 0) tb_fail("packets went non-minimal at zero load");
  if (latency_max > AdLatencyLimit) begin
    tb_fail($sformatf("zero-load latency %0d above %0d", latency_max, AdLatencyLimit));
  end
endtask
