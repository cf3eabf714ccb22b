// Input side of the drain check: outputs this input still holds packets for
//
// A packet counts against its output from the buffer write of its head until
// its head is on the row bus, and after that as the open packet of its VC
// until its tail is on the row bus. The row bus register itself is checked
// too, so a packet is seen here on every cycle until the tile has it. Heads
// are counted by the port the route unit gave them, both at the write and
// when they leave the buffer, because the adaptive decision may send a head
// elsewhere on its way to the row bus.
module klv_input_busy
  import klv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      fault_input_flush,
    input  logic                      front_buffer_valid,
    input  logic                      buffer_read_valid,
    input  logic                      arbiter_bypass,
    /* verilator lint_off UNUSEDSIGNAL */  // head and route only
    input  int_flit_t                 front_buffer_flit,
    input  int_flit_t                 buffer_read_flit,
    input  int_flit_t                 input_rowbus_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      input_rowbus_valid,
    output logic      [NUM_PORTS-1:0] input_busy,
    output logic                      input_quiet
);

  localparam int HEADS_W = IBUF_CNT_W + 1;

  logic  [NUM_PORTS-1:0][HEADS_W-1:0] heads_q;
  logic  [  NUM_VCS-1:0]              open_q;
  port_t [  NUM_VCS-1:0]              open_port_q;

  logic                               head_in;
  logic                               head_out;
  port_t                              head_out_port;
  logic  [NUM_PORTS-1:0]              busy;

  // A head leaves the buffer from the RAM read stage or the bypass, and is
  // in the row bus register one edge later
  assign head_in = front_buffer_valid && front_buffer_flit.head;
  assign head_out = (buffer_read_valid && buffer_read_flit.head)
                    || (arbiter_bypass && front_buffer_flit.head);
  assign head_out_port = buffer_read_valid ? buffer_read_flit.out_port : front_buffer_flit.out_port;

  // Heads held per output. A head already on its way out when the buffer is
  // flushed still leaves, so the count stops at zero. A head that takes the
  // bypass is written and leaves in the same cycle, so its down must pass the
  // zero check or the count would keep it forever.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic up;
    logic down;

    assign up   = head_in && (front_buffer_flit.out_port == port_t'(p));
    assign down = head_out && (head_out_port == port_t'(p)) && ((heads_q[p] != '0) || up);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        heads_q[p] <= '0;
      end else if (fault_input_flush) begin
        heads_q[p] <= '0;
      end else if (up != down) begin
        heads_q[p] <= up ? heads_q[p] + HEADS_W'(1) : heads_q[p] - HEADS_W'(1);
      end
    end
  end

  // Packets open on the row bus per VC
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[v]      <= 1'b0;
        open_port_q[v] <= '0;
      end else if (input_rowbus_valid && (input_rowbus_flit.vc == vc_t'(v))) begin
        open_q[v] <= !input_rowbus_flit.tail;
        if (input_rowbus_flit.head) begin
          open_port_q[v] <= input_rowbus_flit.out_port;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy[p] = (heads_q[p] != '0)
                || (input_rowbus_valid && (input_rowbus_flit.out_port == port_t'(p)));
      for (int v = 0; v < NUM_VCS; v++) begin
        busy[p] = busy[p] || (open_q[v] && (open_port_q[v] == port_t'(p)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_busy  <= '0;
      input_quiet <= 1'b0;
    end else begin
      input_busy  <= busy;
      input_quiet <= !(|busy) && !head_in;
    end
  end

endmodule
