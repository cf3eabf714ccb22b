// Packets from four rows queue for one link VC; once credits flow at one per cycle a head
// must follow every tail on the next cycle
`include "link_fault_helpers.svh"

// The reduced build has two rows, one of them the output's, and buffers that hold a few flits
// per input, so there it takes one input per row and shorter packets
localparam int Dr11Rows = (TILE_ROWS > 4) ? 4 : TILE_ROWS;
localparam int Dr11PacketsPerInput = (TILE_ROWS > 4) ? 4 : 2;
localparam int Dr11MaxLength = (TILE_ROWS > 4) ? 6 : 2;
localparam int Dr11Credits = 64;

int dr11_out_port = -1;
int dr11_cycles[$];
bit dr11_heads[$];
bit dr11_tails[$];

always @(posedge clk) begin
  if (dr11_out_port >= 0 && tx_valid[dr11_out_port]) begin
    dr11_cycles.push_back(int'(tb_cycle));
    dr11_heads.push_back(tx_head[dr11_out_port]);
    dr11_tails.push_back(tx_tail[dr11_out_port]);
  end
end

task automatic test_dr11_back_to_back();
  logic [HEADER_W-1:0] header;
  int output_port;
  int warm_port;
  int input_ports[Dr11Rows];
  int rows[Dr11Rows];
  int id;
  int total;
  int length;
  int handoffs;
  int idle_between;
  int idle_total;
  int waited;

  // Inputs in four different rows, none in the output's row where the build has the rows
  cfg_terminal_fabric();
  output_port = rand_range(0, NUM_PORTS - 1);
  rows[0] = (output_port / TILE_COLS + 1 + rand_range(0, 3)) % TILE_ROWS;
  for (int k = 1; k < Dr11Rows; k++) rows[k] = (rows[k-1] + 1) % TILE_ROWS;
  for (int k = 0; k < Dr11Rows; k++) begin
    if (rows[k] == output_port / TILE_COLS && TILE_ROWS > Dr11Rows) begin
      rows[k] = (rows[k] + Dr11Rows) % TILE_ROWS;
    end
    input_ports[k] = rows[k] * TILE_COLS + rand_range(0, TILE_COLS - 1);
  end
  warm_port = input_ports[0];
  $display("dr11: output %0d, inputs %p", output_port, input_ports);

  // The output starts with no credit, so every packet waits inside the router
  bfm_set_allotment(output_port, 0, 0);
  header =
      hdr_make(terminal_address(output_port), terminal_address(warm_port), DS_ALLOTMENT_RESET, 0);
  id = pkt_create(warm_port, 0, header);
  pkt_send(id);
  tb_drain(20000);

  total = 0;
  for (int n = 0; n < Dr11PacketsPerInput; n++) begin
    for (int k = 0; k < Dr11Rows; k++) begin
      length = (n == 0) ? 1 : rand_range(1, Dr11MaxLength);
      header = hdr_make(terminal_address(output_port), terminal_address(input_ports[k]), length, 0,
                        rand_range(0, NUM_SCLASSES - 1));
      id = pkt_create(input_ports[k], 0, header);
      pkt_send(id);
      total += length;
    end
  end
  waited = 0;
  for (int k = 0; k < Dr11Rows; k++) begin
    while (queued[input_ports[k]] != 0 || |rx_valid) begin
      tb_wait(1);
      if (++waited > 10000) begin
        tb_fail("the packets never all entered the router");
        return;
      end
    end
  end
  tb_wait(100);

  // One credit per cycle from now on
  dr11_out_port = output_port;
  bfm_set_allotment(output_port, 0, Dr11Credits);
  tb_drain(20000);
  dr11_out_port = -1;
  output_wait_owed(output_port, 0);

  // Idle cycles between each tail and the head after it
  if (dr11_cycles.size() != total) begin
    tb_fail($sformatf("%0d flits seen on the output, %0d sent", dr11_cycles.size(), total));
  end
  handoffs   = 0;
  idle_total = 0;
  for (int i = 1; i < dr11_cycles.size(); i++) begin
    if (dr11_tails[i-1] && dr11_heads[i]) begin
      handoffs++;
      idle_between = dr11_cycles[i] - dr11_cycles[i-1] - 1;
      idle_total += idle_between;
      if (idle_between != 0) begin
        $display("dr11: %0d idle cycles before the head at cycle %0d", idle_between,
                 dr11_cycles[i]);
      end
    end
  end
  $display("dr11: %0d flits in %0d cycles, %0d tail-to-head handoffs, %0d idle cycles", total,
           dr11_cycles[$] - dr11_cycles[0] + 1, handoffs, idle_total);
  tb_figure("dr11_idle_cycles_between_packets", real'(idle_total), "==", 0.0);
  tb_figure("dr11_stream_cycles_per_flit",
            real'(dr11_cycles[$] - dr11_cycles[0] + 1) / real'(total), "==", 1.0);
  if (idle_total != 0)
    tb_fail($sformatf("%0d idle cycles between back-to-back packets", idle_total));
  if (dr11_cycles[$] - dr11_cycles[0] + 1 != total) begin
    for (int i = 0; i < dr11_cycles.size() && i < 40; i++) begin
      $display("dr11: flit %0d out at %0d%s%s", i, dr11_cycles[i], dr11_heads[i] ? " head" : "",
               dr11_tails[i] ? " tail" : "");
    end
    tb_fail($sformatf("%0d flits took %0d cycles", total, dr11_cycles[$] - dr11_cycles[0] + 1));
  end
endtask
