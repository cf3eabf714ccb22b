// Interrupt, port control and port status of the register block
//
// We register the port status at the block edge and raise an interrupt cause
// for any drop reason counted on any port and for each rising status bit. A
// new cause wins over a write-one clear in the same cycle. Port reset and the
// clear of a dead bit are written at commit and leave as port_ctrl.
module klv_regs_status
  import klv_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Register writes, at the commit of the register block
    input  logic                                               write_valid,
    input  logic                                               write_int_status,
    input  logic                                               write_int_enable,
    input  logic                                               write_port_reset,
    input  logic                                               write_link_dead,
    input  logic                                               write_word,
    input  logic         [    APB_DATA_W-1:0]                  write_data,
    // From and to the tiles
    input  logic         [     NUM_PORTS-1:0][NUM_REASONS-1:0] reason_event,
    input  port_status_t [     NUM_PORTS-1:0]                  port_status,
    output port_ctrl_t   [     NUM_PORTS-1:0]                  port_ctrl,
    // Register values
    output logic         [NUM_INT_CAUSES-1:0]                  int_status,
    output logic         [NUM_INT_CAUSES-1:0]                  int_enable,
    output logic         [     NUM_PORTS-1:0]                  port_reset,
    output logic         [     NUM_PORTS-1:0]                  link_dead,
    output logic         [     NUM_PORTS-1:0]                  drain_done,
    output logic         [     NUM_PORTS-1:0]                  reset_done,
    output logic                                               irq
);

  localparam int PORT_WORD_BITS = 32;
  localparam int NUM_STATUS_CAUSES = NUM_INT_CAUSES - NUM_REASONS;

  logic         [   NUM_INT_CAUSES-1:0] int_status_q;
  logic         [   NUM_INT_CAUSES-1:0] int_enable_q;
  logic         [      NUM_REASONS-1:0] event_any_q;
  port_status_t [        NUM_PORTS-1:0] status_q;
  port_status_t [        NUM_PORTS-1:0] status_prev_q;
  logic         [NUM_STATUS_CAUSES-1:0] rise_any_q;
  logic         [        NUM_PORTS-1:0] port_reset_q;
  logic         [        NUM_PORTS-1:0] dead_clear_q;

  // Port bits of the written word
  logic         [        NUM_PORTS-1:0] write_port_bits;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_port_bits[port] = (int'(write_word) == port / PORT_WORD_BITS) &&
          write_data[port%PORT_WORD_BITS];
    end
  end

  // Port reset and re-enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reset_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_valid && write_port_reset && int'(write_word) == port / PORT_WORD_BITS) begin
          port_reset_q[port] <= write_data[port%PORT_WORD_BITS];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_clear_q <= '0;
    end else begin
      dead_clear_q <= (write_valid && write_link_dead) ? write_port_bits : '0;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_ctrl[port].reset_hold = port_reset_q[port];
      port_ctrl[port].dead_clear = dead_clear_q[port];
    end
  end

  // Port status, registered at the block edge and again for the rising edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= '0;
      status_prev_q <= '0;
    end else begin
      status_q      <= port_status;
      status_prev_q <= status_q;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_dead[port]  = status_q[port].link_dead;
      drain_done[port] = status_q[port].drain_done;
      reset_done[port] = status_q[port].reset_done;
    end
  end

  // Causes of any port
  logic [NUM_REASONS-1:0] event_any;
  logic [NUM_STATUS_CAUSES-1:0] rise_any;

  always_comb begin
    event_any = '0;
    rise_any  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      event_any = event_any | reason_event[port];
      rise_any[INT_LINK_DEAD-NUM_REASONS] |= status_q[port].link_dead &&
          !status_prev_q[port].link_dead;
      rise_any[INT_DRAIN_DONE-NUM_REASONS] |= status_q[port].drain_done &&
          !status_prev_q[port].drain_done;
      rise_any[INT_RESET_DONE-NUM_REASONS] |= status_q[port].reset_done &&
          !status_prev_q[port].reset_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_any_q <= '0;
      rise_any_q  <= '0;
    end else begin
      event_any_q <= event_any;
      rise_any_q  <= rise_any;
    end
  end

  // Interrupt status, where a new cause wins over a clear in the same cycle
  logic [NUM_INT_CAUSES-1:0] int_set;
  logic [NUM_INT_CAUSES-1:0] int_clear;

  assign int_set   = {rise_any_q, event_any_q};
  assign int_clear = (write_valid && write_int_status) ? write_data[NUM_INT_CAUSES-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else if ((|int_set) || (|int_clear)) begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (write_valid && write_int_enable) begin
      int_enable_q <= write_data[NUM_INT_CAUSES-1:0];
    end
  end

  assign int_status = int_status_q;
  assign int_enable = int_enable_q;
  assign port_reset = port_reset_q;
  assign irq = |(int_status_q & int_enable_q);

endmodule
