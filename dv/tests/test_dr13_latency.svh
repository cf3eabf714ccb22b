// Zero-load head latency over every port pair, single-flit and 33-flit packets, both
// message classes

localparam int Dr13Limit = 16;

task automatic test_dr13_latency();
  logic [HEADER_W-1:0] header;
  int id;
  int mclass;
  int length;
  int output_port;
  int worst_in;
  int worst_out;
  int short_max;
  int long_max;
  int round_max;

  cfg_terminal_fabric();
  short_max = 0;
  long_max  = 0;

  // Round r sends p to p ^ r, a permutation, so no two heads meet anywhere
  for (int round = 0; round < NUM_PORTS; round++) begin
    length = (round % 2 == 0) ? 1 : MAX_PKT_LEN;
    latency_max = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      output_port = p ^ round;
      mclass = rand_range(0, 1);
      header = hdr_make(terminal_address(output_port), terminal_address(p), length, mclass,
                        rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(p, mclass * NUM_LEVELS, header);
      pkt_send(id);
    end
    tb_drain(4000);
    tb_wait(16);
    round_max = latency_max;
    if (length == 1 && round_max > short_max) short_max = round_max;
    if (length != 1 && round_max > long_max) long_max = round_max;
    if (round_max > Dr13Limit) begin
      worst_in  = pkt_src[latency_worst_id];
      worst_out = pkt_out_port[latency_worst_id];
      $display("dr13: round %0d, %0d cycles from %0d to %0d", round, round_max, worst_in,
               worst_out);
    end
  end

  $display("dr13: %0d heads, mean %0.2f cycles, worst %0d (1 flit) and %0d (33 flits)",
           latency_count, real'(latency_sum) / real'(latency_count), short_max, long_max);
  tb_figure("dr13_max_latency_single_flit", real'(short_max), "<=", real'(Dr13Limit));
  tb_figure("dr13_max_latency_33_flits", real'(long_max), "<=", real'(Dr13Limit));
  if (latency_count != NUM_PORTS * NUM_PORTS) begin
    tb_fail($sformatf("latency measured on %0d heads", latency_count));
  end
  if (short_max > Dr13Limit || long_max > Dr13Limit) begin
    tb_fail($sformatf("zero-load latency %0d above %0d",
                      (short_max > long_max) ? short_max : long_max, Dr13Limit));
  end
endtask
