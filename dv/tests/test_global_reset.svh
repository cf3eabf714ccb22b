// Global reset in mid-traffic; a flit, a credit and an APB access in the first cycle after it
`include "link_fault_helpers.svh"

localparam int ResetSyncMin = 2;
localparam int ResetSyncMax = 3;
localparam int ResetCreditCheck = 300;

// Values forced onto the link pins for one cycle
logic [NUM_PORTS-1:0] reset_force_valid;
logic [NUM_PORTS-1:0][FLIT_W-1:0] reset_force_data;
logic [NUM_PORTS-1:0][NUM_VCS-1:0] reset_force_credit;

// What the router drives while rst_n is low, sampled on every edge inside the reset
bit reset_watch = 1'b0;
int reset_edges_seen = 0;
always @(posedge clk) begin
  if (reset_watch && !rst_n) begin
    reset_edges_seen++;
    if (ready != '0) sb_error($sformatf("ready 0x%h during global reset", ready));
    if (tx_valid != '0) sb_error("tx_valid during global reset");
    if (rx_credit != '0) sb_error("rx_credit during global reset");
  end
end

// Random traffic between terminal ports
task automatic reset_traffic(input int ports[$], input int packets);
  logic [HEADER_W-1:0] header;
  int id;
  int mclass;
  for (int n = 0; n < packets; n++) begin
    foreach (ports[i]) begin
      mclass = rand_range(0, 1);
      header = hdr_make(terminal_address(rand_range(0, NUM_PORTS - 1)), terminal_address(ports[i]),
                        rand_range(1, MAX_PKT_LEN), mclass, rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(ports[i], mclass * NUM_LEVELS, header);
      pkt_send(id);
    end
  end
endtask

task automatic reset_partners(input int rate);
  @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) bfm_inject_rate[p] = rate;
endtask

task automatic reset_one(input int iteration, input int reset_cycles, input int flit_port,
                         input int credit_port, input int credit_vc);
  logic [HEADER_W-1:0] header;
  int dropped_id;
  int release_cycle;
  int ready_cycle;
  int apb_cycle;
  int waited;
  int id;
  logic [31:0] data;
  logic error;

  // Assert between edges, asynchronously, with packets on the wire
  #0.3;
  rst_n = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) bfm_inject_rate[p] = 0;
  reset_watch = 1'b1;
  reset_edges_seen = 0;
  #0.2;
  if (ready != '0)
    $display("global_reset %0d: ready 0x%h 0.2 ns after rst_n fell", iteration, ready);
  repeat (reset_cycles) @(posedge clk);

  // Testbench state follows the reset: packets inside the router are lost, queued ones are
  // sent again once the fabric is configured
  model_reset();
  sb_clear_counts();
  sb_recount_queued();
  sb_forget_reset_traffic();

  // A packet that must never appear: its head goes onto a pin while ready is still low
  header = hdr_make(terminal_address(flit_port ^ 1), terminal_address(flit_port), 1, 0);
  dropped_id = pkt_create(flit_port, 0, header);
  sb_expect_drop(dropped_id, -1, 0);
  reset_force_valid = '0;
  reset_force_valid[flit_port] = 1'b1;
  reset_force_data = '0;
  reset_force_data[flit_port] = flit_data(dropped_id, 0, pkt_header[dropped_id], 1'b1);
  reset_force_credit = '0;
  reset_force_credit[credit_port][credit_vc] = 1'b1;

  // The APB access is started so that its setup phase is the first cycle after reset
  apb_cycle = 0;
  @(negedge clk);
  fork
    begin
      if (iteration == 0) reg_expect(REG_ID, KLV_ID_VALUE);
      else reg_write(REG_INPUT_TIMEOUT, 32'h0000_0ABC);
      apb_cycle = int'(tb_cycle);
    end
  join_none
  @(posedge clk);
  rst_n <= 1'b1;

  // Flit and credit on the pins in that same first cycle
  #0.5;
  release_cycle = int'(tb_cycle);
  force rx_valid = reset_force_valid;
  force rx_head = reset_force_valid;
  force rx_tail = reset_force_valid;
  force rx_vc = '0;
  force rx_data = reset_force_data;
  force tx_credit = reset_force_credit;
  @(posedge clk);
  #0.5;
  release rx_valid;
  release rx_head;
  release rx_tail;
  release rx_vc;
  release rx_data;
  release tx_credit;
  reset_watch = 1'b0;

  // Ready rises two to three cycles after rst_n
  ready_cycle = -1;
  waited = 0;
  while (ready != '1) begin
    @(negedge clk);
    if (++waited > 20) break;
  end
  ready_cycle = int'(tb_cycle);
  $display("global_reset %0d: %0d cycles in reset, ready %0d cycles after release", iteration,
           reset_cycles, ready_cycle - release_cycle);
  tb_figure("reset_release_to_ready", real'(ready_cycle - release_cycle), "<=",
            real'(ResetSyncMax));
  if (ready_cycle - release_cycle < ResetSyncMin ||
      ready_cycle - release_cycle > ResetSyncMax) begin
    tb_fail($sformatf("ready rose %0d cycles after rst_n", ready_cycle - release_cycle));
  end

  // The early APB access completes, with correct data, only once the block is out of reset
  waited = 0;
  while (apb_cycle == 0 || apb_cycle < release_cycle) begin
    @(negedge clk);
    if (++waited > 100) begin
      tb_fail("the APB access started in the first cycle never completed");
      return;
    end
  end
  if (apb_cycle < ready_cycle) begin
    tb_fail($sformatf("APB access completed in cycle %0d, before ready in cycle %0d", apb_cycle,
                      ready_cycle));
  end
  if (iteration != 0) reg_expect(REG_INPUT_TIMEOUT, 32'h0000_0ABC);

  // The early flit was not taken
  apb_read_raw(16'(REG_IN_COUNTER_BASE + 128 * flit_port + 4 * CNT_IN_FLITS), data, error);
  if (data != 0)
    tb_fail($sformatf("port %0d counted %0d flits from inside the reset", flit_port, data));

  // Configuration is back at reset values; set the fabric up again and let the partners go
  cfg_terminal_fabric();
  sb_reexpect_queued();

  // The early credit was not taken: the output holds exactly what its partner granted
  waited = 0;
  while (bfm_router_holds[credit_port][credit_vc] != bfm_allotment[credit_port][credit_vc]) begin
    @(negedge clk);
    if (++waited > 1000) begin
      tb_fail("partner never granted its allotment");
      return;
    end
  end
  bfm_return_mode[credit_port] = RETURN_STOPPED;
  for (int k = 0; k < 2; k++) begin
    header = hdr_make(terminal_address(credit_port), terminal_address(credit_port ^ 8),
                      DS_ALLOTMENT_RESET / 2 + 4, credit_vc / NUM_LEVELS);
    id = pkt_create(credit_port ^ 8, credit_vc, header);
    pkt_send(id);
  end
  reset_partners(100);
  tb_wait(ResetCreditCheck);
  if (flits_out_vc[credit_port][credit_vc] != bfm_allotment[credit_port][credit_vc]) begin
    tb_fail($sformatf("output %0d vc %0d sent %0d flits on %0d granted credits", credit_port,
                      credit_vc, flits_out_vc[credit_port][credit_vc],
                      bfm_allotment[credit_port][credit_vc]));
  end
  @(negedge clk);
  bfm_return_mode[credit_port] = RETURN_IDEAL;
endtask

task automatic test_global_reset();
  int ports[$];
  int flit_port;
  int credit_port;
  int credit_vc;
  int length_cycles[2] = '{1, 6};

  cfg_terminal_fabric();
  for (int k = 0; k < 16; k++) ports.push_back(rand_range(0, NUM_PORTS - 1));

  for (int iteration = 0; iteration < 2; iteration++) begin
    flit_port   = rand_range(0, NUM_PORTS - 1);
    credit_port = rand_range(0, NUM_PORTS - 1);
    credit_vc   = rand_range(0, 1) * NUM_LEVELS;

    // Traffic is running when the reset hits
    reset_traffic(ports, 4);
    tb_wait(rand_range(60, 400));
    reset_one(iteration, length_cycles[iteration], flit_port, credit_port, credit_vc);

    // Normal traffic afterwards, then everything balances
    reset_traffic(ports, 3);
    tb_drain(40000);
  end
endtask
