// Two credits per VC on every input and output link, 33-flit packets at full load
task automatic test_two_flit_allotments();
  localparam int PacketsPerPort = 8;
  int id;

  cfg_mixed_fabric();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_allotment(p, v, 2);
      bfm_set_allotment(p, v, 2);
    end
  end

  for (int n = 0; n < PacketsPerPort; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = mixed_packet(p, MAX_PKT_LEN);
      pkt_send(id);
    end
  end
endtask
