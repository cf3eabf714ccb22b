// Every input sends one packet to every output, in a random order per input
task automatic test_all_pairs();
  int order[NUM_PORTS];
  int id;
  int mclass;

  cfg_terminal_fabric();

  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int q = 0; q < NUM_PORTS; q++) order[q] = q;
    for (int q = NUM_PORTS - 1; q > 0; q--) begin
      int pick;
      int swap;
      pick = rand_range(0, q);
      swap = order[q];
      order[q] = order[pick];
      order[pick] = swap;
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      mclass = rand_range(0, 1);
      id = pkt_create(p, mclass * NUM_LEVELS,
                      hdr_make(terminal_address(order[q]), terminal_address(p),
                               rand_range(1, 12), mclass, rand_range(0, 3)));
      if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != order[q]) begin
        tb_fail($sformatf("model does not deliver %0d to %0d", p, order[q]));
      end
      pkt_send(id);
    end
  end
  tb_drain();

  // Every pair seen once
  for (int id = 1; id < next_id; id++) begin
    if (pkt_out_port[id] != pkt_exp_port[id]) begin
      tb_fail($sformatf("pair %0d to %0d not delivered", pkt_src[id], pkt_exp_port[id]));
    end
  end
endtask
