// Saturated uniform random 8-flit traffic with ideal downstream credits
bit uniform_stop;

task automatic uniform_refill();
  int id;
  int mclass;
  while (!uniform_stop) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (queued[p] < 6) begin
        mclass = rand_range(0, 1);
        id = pkt_create(p, mclass * NUM_LEVELS,
                        hdr_make(terminal_address(rand_range(0, NUM_PORTS - 1)),
                                 terminal_address(p), 8, mclass));
        sb_queue_packet(id);
      end
    end
    tb_wait(4);
  end
endtask

task automatic test_uniform_random();
  localparam int WarmUp = 1500;
  localparam int Window = 4000;
  longint accepted_start;
  longint accepted_end;
  longint delivered_start;
  longint delivered_end;
  real accepted;
  real delivered;

  cfg_terminal_fabric();

  uniform_stop = 1'b0;
  fork
    uniform_refill();
  join_none

  tb_wait(WarmUp);
  accepted_start = 0;
  delivered_start = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    accepted_start += flits_in[p];
    delivered_start += flits_out[p];
  end
  tb_wait(Window);
  accepted_end = 0;
  delivered_end = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    accepted_end += flits_in[p];
    delivered_end += flits_out[p];
  end
  uniform_stop = 1'b1;

  accepted = real'(accepted_end - accepted_start) / real'(NUM_PORTS * Window);
  delivered = real'(delivered_end - delivered_start) / real'(NUM_PORTS * Window);
  $display("uniform: accepted %0.4f, delivered %0.4f flits per port per cycle", accepted,
           delivered);
  tb_figure("uniform_throughput", accepted, ">=", 0.87);
  tb_drain();
  if (accepted < 0.87) tb_fail($sformatf("uniform throughput %0.4f below 0.87", accepted));
endtask
