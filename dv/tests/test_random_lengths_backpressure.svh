// Lengths 1 to 33 on every VC and class, with slow and late downstream credits
task automatic test_random_lengths_backpressure();
  localparam int PacketsPerPort = 30;
  int id;

  cfg_mixed_fabric();

  // Downstream credit return and injection pattern per port
  for (int p = 0; p < NUM_PORTS; p++) begin
    case (p % 8)
      1: begin
        bfm_return_mode[p] = RETURN_DELAYED;
        bfm_return_delay[p] = 24;
      end
      5: bfm_return_mode[p] = RETURN_QUARTER;
      6: begin
        bfm_return_mode[p] = RETURN_DELAYED;
        bfm_return_delay[p] = 3;
      end
      default: bfm_return_mode[p] = RETURN_IDEAL;
    endcase
    bfm_inject_rate[p] = rand_range(60, 100);
    bfm_interleave[p] = p % 3 != 0;
  end

  for (int n = 0; n < PacketsPerPort; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = mixed_packet(p, rand_range(1, MAX_PKT_LEN));
      pkt_send(id);
    end
  end
endtask
