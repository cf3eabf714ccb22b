// Per-port bit, role and virtual-time scale register words against the model, in either build

task automatic port_words_check(input logic [15:0] addr, input logic [31:0] data);
  logic [31:0] value;
  reg_read(addr, value);
  reg_write(addr, data);
  reg_read(addr, value);
endtask

task automatic test_port_words();
  logic [31:0] roles;
  logic [31:0] value;
  logic [63:0] valid;
  int packets;

  cfg_terminal_fabric();
  valid = 64'(m_port_valid);
  port_words_check(REG_PORT_VALID_LO, valid[31:0]);
  port_words_check(REG_PORT_VALID_HI, valid[63:32]);
  port_words_check(REG_PORT_RESET_LO, 32'h0);
  port_words_check(REG_PORT_RESET_HI, 32'h0);
  port_words_check(REG_LINK_DEAD_LO, 32'h0);
  port_words_check(REG_LINK_DEAD_HI, 32'h0);
  for (int k = 0; k < 4; k++) begin
    roles = '0;
    for (int i = 0; i < 16 && 16 * k + i < NUM_PORTS; i++) roles[2*i+:2] = m_role[16*k+i];
    port_words_check(16'(REG_PORT_ROLE_BASE + 4 * k), roles);
  end

  // Virtual-time scale: reset value, both ends of its range, and a refused zero that leaves
  // the last value in place
  reg_expect(REG_VTIME_SCALE, 32'(VTIME_SCALE_RESET));
  port_words_check(REG_VTIME_SCALE, 32'd1);
  port_words_check(REG_VTIME_SCALE, 32'(2 ** VTIME_SCALE_W - 1));
  reg_write(REG_VTIME_SCALE, 32'd0);
  reg_expect(REG_VTIME_SCALE, 32'(2 ** VTIME_SCALE_W - 1));
  reg_write(REG_VTIME_SCALE, 32'(VTIME_SCALE_RESET));
  reg_expect(REG_VTIME_SCALE, 32'(VTIME_SCALE_RESET));

  // Read-only words answer reads by the same rule
  reg_read(REG_DRAIN_DONE_LO, value);
  reg_read(REG_DRAIN_DONE_HI, value);
  reg_read(REG_RESET_DONE_LO, value);
  reg_read(REG_RESET_DONE_HI, value);

  // Traffic still flows on every port
  packets = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    pkt_send(pkt_create(p, 0, hdr_make(terminal_address((p + 1) % NUM_PORTS),
                                       terminal_address(p), 4, 0)));
    packets++;
  end
  tb_drain();
  $display("port_words: %0d packets after the register checks", packets);
endtask
