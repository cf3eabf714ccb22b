// One flow of back-to-back packets of 1, 2, 8 and 33 flits from one input to a free output
// must leave at one flit per cycle with no idle cycle between packets

// Every length follows every other one at least once
localparam int Dr17Lengths[24] = '{1, 1, 2, 2, 8, 8, MAX_PKT_LEN, MAX_PKT_LEN, 1, 8, 2, MAX_PKT_LEN,
                                   1, MAX_PKT_LEN, 2, 8, 1, 2, MAX_PKT_LEN, 8, MAX_PKT_LEN, 2, 1,
                                   8};

int dr17_in_port = -1;
int dr17_out_port = -1;
int dr17_out_cycles[$];
bit dr17_out_heads[$];
bit dr17_out_tails[$];
int dr17_in_cycles[$];

always @(posedge clk) begin
  if (dr17_out_port >= 0 && tx_valid[dr17_out_port]) begin
    dr17_out_cycles.push_back(int'(tb_cycle));
    dr17_out_heads.push_back(tx_head[dr17_out_port]);
    dr17_out_tails.push_back(tx_tail[dr17_out_port]);
  end
  if (dr17_in_port >= 0 && rx_valid[dr17_in_port]) dr17_in_cycles.push_back(int'(tb_cycle));
end

task automatic test_dr17_one_flow();
  logic [HEADER_W-1:0] header;
  int input_port;
  int output_port;
  int total;
  int handoffs;
  int idle;
  int idle_total;
  int worst;
  int out_span;
  int in_span;

  cfg_terminal_fabric();
  input_port = rand_range(0, NUM_PORTS - 1);
  do output_port = rand_range(0, NUM_PORTS - 1); while (output_port == input_port);
  $display("dr17: input %0d, output %0d", input_port, output_port);

  dr17_in_port = input_port;
  dr17_out_port = output_port;
  total = 0;
  for (int n = 0; n < $size(Dr17Lengths); n++) begin
    header = hdr_make(terminal_address(output_port), terminal_address(input_port),
                      Dr17Lengths[n], 0, 0);
    pkt_send(pkt_create(input_port, 0, header));
    total += Dr17Lengths[n];
  end
  tb_drain(20000);
  dr17_in_port = -1;
  dr17_out_port = -1;

  if (dr17_out_cycles.size() != total || dr17_in_cycles.size() != total) begin
    tb_fail($sformatf("%0d flits sent and %0d seen on the output, %0d expected",
                      dr17_in_cycles.size(), dr17_out_cycles.size(), total));
    return;
  end

  // Idle cycles between each tail and the next head on the output
  handoffs = 0;
  idle_total = 0;
  worst = 0;
  for (int i = 1; i < dr17_out_cycles.size(); i++) begin
    if (dr17_out_tails[i-1] && dr17_out_heads[i]) begin
      handoffs++;
      idle = dr17_out_cycles[i] - dr17_out_cycles[i-1] - 1;
      idle_total += idle;
      if (idle > worst) worst = idle;
      if (idle != 0) begin
        $display("dr17: %0d idle cycles before the head at cycle %0d", idle, dr17_out_cycles[i]);
      end
    end
  end
  out_span = dr17_out_cycles[$] - dr17_out_cycles[0] + 1;
  in_span = dr17_in_cycles[$] - dr17_in_cycles[0] + 1;
  $display("%s", $sformatf({"dr17: %0d flits of %0d packets, %0d cycles on the input link and ",
                            "%0d on the output, %0d idle cycles over %0d handoffs (worst %0d)"},
                           total, $size(Dr17Lengths), in_span, out_span, idle_total, handoffs,
                           worst));
  tb_figure("dr17_output_cycles_per_flit", real'(out_span) / real'(total), "==", 1.0);
  tb_figure("dr17_idle_cycles_between_packets", real'(idle_total), "==", 0.0);
  if (in_span != total) begin
    tb_fail($sformatf("the partner took %0d cycles to send %0d flits", in_span, total));
  end else if (idle_total != 0 || out_span != total) begin
    tb_fail($sformatf("%0d flits left in %0d cycles, %0d idle cycles between packets", total,
                      out_span, idle_total));
  end
endtask
