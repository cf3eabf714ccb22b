// rst_n low from time zero with no falling edge, then one packet from every input

// While rst_n is low, every edge after the first must see the router's outputs quiet
bit reset_zero_watch = 1'b0;
int reset_zero_edges = 0;
always @(posedge clk) begin
  if (reset_zero_watch && !rst_n) begin
    reset_zero_edges++;
    if (reset_zero_edges > 1) begin
      if (ready != '0) sb_error($sformatf("ready 0x%h while rst_n is low from time zero", ready));
      if (tx_valid != '0) sb_error("tx_valid while rst_n is low from time zero");
      if (rx_credit != '0) sb_error("rx_credit while rst_n is low from time zero");
    end
  end
end

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && name == "reset_from_time_zero") begin
    reset_zero_watch = 1'b1;
  end
end

task automatic test_reset_from_time_zero();
  int id;
  int mclass;

  if (reset_zero_edges < 2) begin
    tb_fail($sformatf("rst_n was low for %0d edges from time zero", reset_zero_edges));
  end
  reset_zero_watch = 1'b0;

  cfg_terminal_fabric();
  for (int p = 0; p < NUM_PORTS; p++) begin
    mclass = rand_range(0, 1);
    id = pkt_create(p, mclass * NUM_LEVELS,
                    hdr_make(terminal_address(rand_range(0, NUM_PORTS - 1)), terminal_address(p),
                             rand_range(1, MAX_PKT_LEN), mclass, rand_range(0, NUM_SCLASSES - 1)));
    pkt_send(id);
  end
  tb_drain();
endtask
