// Hotspot on a terminal port with adaptive routing on: packets for this group stay minimal,
// while packets for a remote group behind a stalled link still go non-minimal

localparam int Dr3Hotspot = 6;
localparam int Dr3LocalExit = AdFirstLocal + 4;
localparam int Dr3Rounds = 12;

task automatic test_dr3_terminal_hotspot();
  int id;
  int mclass;
  int router;
  int intra_ids[$];
  int remote_ids[$];
  int intra_nonminimal;
  int remote_nonminimal;
  logic [HEADER_W-1:0] header;

  ad_fabric();
  cfg_ugal_bias(0);
  cfg_adaptive(1'b1);

  // The hotspot terminal and one in-group exit drain at a quarter rate; the minimal link of
  // the remote group is stalled for the control traffic
  bfm_return_mode[Dr3Hotspot] = RETURN_QUARTER;
  bfm_return_mode[Dr3LocalExit] = RETURN_QUARTER;
  bfm_return_mode[AdMinLink] = RETURN_STOPPED;
  router = Dr3LocalExit - AdFirstLocal;

  for (int round = 0; round < Dr3Rounds; round++) begin
    // Same-router packets from terminals and from local ports at levels 0 and 3
    for (int p = 0; p < AdTerminals; p++) begin
      if (p == Dr3Hotspot) continue;
      mclass = rand_range(0, 1);
      header = hdr_make(terminal_address(Dr3Hotspot), terminal_address(p), rand_range(4, 16),
                        mclass, rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(p, mclass * NUM_LEVELS, header);
      intra_ids.push_back(id);
      pkt_send(id);
    end
    for (int k = 0; k < 8; k++) begin
      mclass = rand_range(0, 1);
      header = hdr_make(terminal_address(Dr3Hotspot),
                        int'(make_address(AdGroup, rand_range(0, 31), rand_range(0, 31))),
                        rand_range(4, 16), mclass, rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(AdFirstLocal + 3 * k, mclass * NUM_LEVELS + clamp_level(3 * (k % 2)),
                      header);
      intra_ids.push_back(id);
      pkt_send(id);
    end

    // Intra-group packets from terminals to another router of this group
    for (int p = 0; p < AdTerminals; p += 3) begin
      mclass = rand_range(0, 1);
      header = hdr_make(int'(make_address(AdGroup, router, rand_range(0, 31))),
                        terminal_address(p), rand_range(4, 16), mclass,
                        rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(p, mclass * NUM_LEVELS, header);
      intra_ids.push_back(id);
      pkt_send(id);
    end

    // Control: remote packets behind the stalled link
    if (round % 3 == 0) begin
      for (int p = 1; p < AdTerminals; p += 4) begin
        id = ad_packet(p, AdDest, 4);
        remote_ids.push_back(id);
        pkt_send(id);
      end
    end
    tb_wait(40);
  end

  tb_wait(2000);
  bfm_return_mode[AdMinLink] = RETURN_IDEAL;
  tb_drain(100_000);

  intra_nonminimal = 0;
  remote_nonminimal = 0;
  foreach (intra_ids[i]) intra_nonminimal += int'(pkt_nonminimal_out[intra_ids[i]]);
  foreach (remote_ids[i]) remote_nonminimal += int'(pkt_nonminimal_out[remote_ids[i]]);
  $display("dr3: %0d of %0d intra-group packets non-minimal, %0d of %0d remote packets",
           intra_nonminimal, intra_ids.size(), remote_nonminimal, remote_ids.size());
  tb_figure("dr3_intragroup_nonminimal", real'(intra_nonminimal), "==", 0.0);
  if (intra_nonminimal != 0) tb_fail("intra-group packets left non-minimally");
  if (remote_nonminimal == 0) tb_fail("no remote packet went non-minimal, so the test shows nothing");
endtask
