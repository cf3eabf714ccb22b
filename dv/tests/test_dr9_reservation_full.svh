// A reservation raised while one VC fills the input buffer: the total check must hold
// every grant until the buffer has room
`include "link_fault_helpers.svh"

localparam int Dr9FullVc = 0;
localparam int Dr9RaisedVc = 1;
localparam int Dr9Small = 2;
localparam int Dr9FullAllotment = IBUF_DEPTH - (NUM_VCS - 1) * Dr9Small;
localparam int Dr9LoweredAllotment = IBUF_DEPTH - 7 * 8;
localparam int Dr9RaisedReservation = 8;
localparam int Dr9Watch = 300;

// One service class per VC, so that the check stays on credits; +DR9_MIXED_CLASSES mixes
// the classes on a VC, which also exercises arrival order across classes
int dr9_sclass[NUM_VCS];
bit dr9_mixed_classes = 1'b0;

task automatic dr9_send_on(input int port, input int vc, input int output_port, input int length,
                           output int id);
  logic [HEADER_W-1:0] header;
  int sclass;
  sclass = dr9_mixed_classes ? rand_range(0, NUM_SCLASSES - 1) : dr9_sclass[vc];
  header = hdr_make(terminal_address(output_port), terminal_address(port), length, vc / NUM_LEVELS,
                    sclass);
  id = pkt_create(port, vc, header);
  pkt_send(id);
endtask

task automatic test_dr9_reservation_full();
  int input_port;
  int full_output;
  int raised_output;
  int spare_output;
  int id;
  int raised_id;
  int calm;
  int waited;
  int most_held;
  int others_held;

  dr9_mixed_classes = $test$plusargs("DR9_MIXED_CLASSES");
  for (int v = 0; v < NUM_VCS; v++) dr9_sclass[v] = rand_range(0, NUM_SCLASSES - 1);

  // A local input takes every VC; terminal outputs eject at the arrival level
  input_port = rand_range(0, NUM_PORTS - 1);
  do full_output = rand_range(0, NUM_PORTS - 1); while (full_output == input_port);
  do
    raised_output = rand_range(0, NUM_PORTS - 1);
  while (raised_output == input_port || raised_output == full_output);
  do
    spare_output = rand_range(0, NUM_PORTS - 1);
  while (spare_output == input_port || spare_output == full_output ||
         spare_output == raised_output);
  cfg_terminal_fabric();
  cfg_role(input_port, ROLE_LOCAL);
  $display("dr9: input %0d, full vc to %0d, raised vc to %0d", input_port, full_output,
           raised_output);

  // No reservations; one VC may take everything the others leave
  for (int v = 0; v < NUM_VCS; v++) cfg_reservation(input_port, v, 0);
  for (int v = 0; v < NUM_VCS; v++) begin
    if (v != Dr9FullVc) cfg_allotment(input_port, v, Dr9Small);
  end
  cfg_allotment(input_port, Dr9FullVc, Dr9FullAllotment);

  // The partner spends the credits it still holds above the new allotments
  for (int v = 0; v < NUM_VCS; v++) begin
    if (v != Dr9FullVc) dr9_send_on(input_port, v, spare_output, ALLOTMENT_RESET - Dr9Small, id);
  end
  tb_drain(20000);
  partner_wait_credits(input_port, Dr9FullVc, Dr9FullAllotment);

  // Stop the output and fill the buffer with the full VC until its partner runs dry
  @(negedge clk);
  bfm_return_mode[full_output] = RETURN_STOPPED;
  bfm_interleave[input_port] = 1'b0;
  calm = 0;
  waited = 0;
  while (calm < 64) begin
    if (queued[input_port] == 0) dr9_send_on(input_port, Dr9FullVc, full_output, MAX_PKT_LEN, id);
    @(negedge clk);
    waited++;
    if (bfm_credits_held[input_port][Dr9FullVc] == 0 && rx_credit[input_port] == '0) calm++;
    else calm = 0;
    if (waited > 20000) begin
      tb_fail("the full VC never ran dry");
      return;
    end
  end

  // Every slot is now held or promised: lower the full VC, raise another and its reservation
  cfg_allotment(input_port, Dr9FullVc, Dr9LoweredAllotment);
  cfg_allotment(input_port, Dr9RaisedVc, IBUF_DEPTH - Dr9LoweredAllotment - 6 * Dr9Small);
  cfg_reservation(input_port, Dr9RaisedVc, Dr9RaisedReservation);
  for (int cycle = 0; cycle < Dr9Watch; cycle++) begin
    @(negedge clk);
    if (rx_credit[input_port] != '0) begin
      tb_fail($sformatf("grant 0x%h with a full input buffer", rx_credit[input_port]));
      return;
    end
  end

  // Traffic on the raised VC may only trickle through the two slots it already has
  dr9_send_on(input_port, Dr9RaisedVc, raised_output, 16, raised_id);
  @(negedge clk);
  bfm_interleave[input_port] = 1'b1;
  most_held = 0;
  waited = 0;
  while (!pkt_done[raised_id]) begin
    @(negedge clk);
    waited++;
    others_held = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (v != Dr9RaisedVc) others_held += bfm_credits_held[input_port][v];
    end
    if (bfm_credits_held[input_port][Dr9RaisedVc] > most_held) begin
      most_held = bfm_credits_held[input_port][Dr9RaisedVc];
    end
    if (bfm_credits_held[input_port][Dr9RaisedVc] > Dr9Small ||
        others_held > (NUM_VCS - 2) * Dr9Small) begin
      tb_fail($sformatf("partner holds %0d on vc %0d and %0d elsewhere beside %0d full slots",
                        bfm_credits_held[input_port][Dr9RaisedVc], Dr9RaisedVc, others_held,
                        Dr9FullAllotment));
      return;
    end
    if (waited > 20000) begin
      tb_fail("the raised VC never delivered its packet");
      return;
    end
  end
  $display("dr9: raised vc held at most %0d credits while the buffer was full", most_held);

  // Resume; everything drains and each VC ends at its new allotment
  @(negedge clk);
  bfm_return_mode[full_output] = RETURN_IDEAL;
  tb_drain(40000);
endtask
