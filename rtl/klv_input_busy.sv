// Input side of the drain check: queued packets per output, and the outputs
// this input still holds packets for
//
// A head counts against its output from its buffer write until it leaves for
// the row bus, and after that as the open packet of its (column, VC) pair
// until its tail is on the row bus. The row bus register is checked too, so a
// packet is seen here on every cycle until the tile has it. The adaptive
// decision is taken before the write, so every head is counted under the one
// port it leaves on. We also keep the flits of each VC and the complete
// packets held in the buffer, so that a port-reset flush can be counted in
// one cycle.
module klv_input_busy
  import klv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         fault_input_flush,
    input  logic                         front_buffer_valid,
    input  logic                         buffer_read_valid,
    input  logic                         arbiter_bypass,
    /* verilator lint_off UNUSEDSIGNAL */  // framing, VC and route only
    input  int_flit_t                    front_buffer_flit,
    input  int_flit_t                    buffer_read_flit,
    input  int_flit_t                    input_rowbus_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         input_rowbus_valid,
    output logic         [NUM_PORTS-1:0] input_busy,
    output logic                         input_quiet,
    output flush_event_t                 input_flush
);

  localparam int QUEUED_W = IBUF_CNT_W;
  localparam int FLUSH_SETTLE = 4;
  localparam int SETTLE_W = $clog2(FLUSH_SETTLE + 1);

  typedef logic [COL_W-1:0] column_t;

  logic  [      NUM_PORTS-1:0][QUEUED_W-1:0] queued_q;
  logic  [NUM_INPUT_PAIRS-1:0]               open_q;
  port_t [NUM_INPUT_PAIRS-1:0]               open_port_q;

  logic                                      head_in;
  logic                                      head_out;
  port_t                                     head_out_port;
  logic  [      NUM_PORTS-1:0]               busy;

  // A head leaves the buffer from the RAM read stage or the bypass, and is in
  // the row bus register one edge later
  assign head_in = front_buffer_valid && front_buffer_flit.head;
  assign head_out = (buffer_read_valid && buffer_read_flit.head)
                    || (arbiter_bypass && front_buffer_flit.head);
  assign head_out_port = buffer_read_valid ? buffer_read_flit.out_port : front_buffer_flit.out_port;

  // Queued packets per output. A head already on its way out when the buffer
  // is flushed still leaves, so the count stops at zero. A head that takes
  // the bypass is written and leaves in the same cycle, so its down must pass
  // the zero check or the count would keep it forever.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic up;
    logic down;

    assign up   = head_in && (front_buffer_flit.out_port == port_t'(p));
    assign down = head_out && (head_out_port == port_t'(p)) && ((queued_q[p] != '0) || up);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[p] <= '0;
      end else if (fault_input_flush) begin
        queued_q[p] <= '0;
      end else if (up != down) begin
        queued_q[p] <= up ? queued_q[p] + QUEUED_W'(1) : queued_q[p] - QUEUED_W'(1);
      end
    end
  end

  // Packets open on the row bus per pair
  logic [INPUT_PAIR_W-1:0] rowbus_pair;

  assign rowbus_pair = {column_t'(input_rowbus_flit.out_port), input_rowbus_flit.vc};

  for (genvar pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin : g_pair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[pair]      <= 1'b0;
        open_port_q[pair] <= '0;
      end else if (input_rowbus_valid && (rowbus_pair == INPUT_PAIR_W'(pair))) begin
        open_q[pair] <= !input_rowbus_flit.tail;
        if (input_rowbus_flit.head) begin
          open_port_q[pair] <= input_rowbus_flit.out_port;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy[p] = (queued_q[p] != '0);
    end
    if (input_rowbus_valid) begin
      busy[input_rowbus_flit.out_port] = 1'b1;
    end
    for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin
      if (open_q[pair]) begin
        busy[open_port_q[pair]] = 1'b1;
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

  // Buffer contents for the flush count. A flit is held from its buffer
  // write until its RAM read. A packet is complete in the buffer while its
  // tail is held with poison clear; a truncated or poisoned packet was
  // counted under its own reason already. By the flush the link has been down
  // for 16 cycles, so every packet held has its tail or its error-tail mark.
  logic                                          store;
  logic                                          complete_up;
  logic                                          complete_down;
  logic         [   NUM_VCS-1:0]                 held_up;
  logic         [   NUM_VCS-1:0]                 held_down;
  logic         [   NUM_VCS-1:0][IBUF_CNT_W-1:0] held_q;
  logic         [IBUF_CNT_W-1:0]                 complete_q;
  logic         [  SETTLE_W-1:0]                 settle_q;
  logic                                          flush_last;
  flush_event_t                                  flush_event_q;

  assign store = front_buffer_valid && !arbiter_bypass;
  assign complete_up = store && front_buffer_flit.tail && !front_buffer_flit.poison;
  assign complete_down = buffer_read_valid && buffer_read_flit.tail && !buffer_read_flit.poison;

  // Reads of flits popped up to the flush cycle still arrive after it, so
  // the count is taken a few cycles later
  assign flush_last = (settle_q == SETTLE_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (fault_input_flush) begin
      settle_q <= SETTLE_W'(FLUSH_SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - SETTLE_W'(1);
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_held
    assign held_up[v]   = store && (front_buffer_flit.vc == vc_t'(v));
    assign held_down[v] = buffer_read_valid && (buffer_read_flit.vc == vc_t'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[v] <= '0;
      end else if (flush_last) begin
        held_q[v] <= IBUF_CNT_W'(held_up[v]);
      end else if (held_up[v] != held_down[v]) begin
        held_q[v] <= held_up[v] ? held_q[v] + IBUF_CNT_W'(1) : held_q[v] - IBUF_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else if (flush_last) begin
      complete_q <= IBUF_CNT_W'(complete_up);
    end else if (complete_up != complete_down) begin
      complete_q <= complete_up ? complete_q + IBUF_CNT_W'(1) : complete_q - IBUF_CNT_W'(1);
    end
  end

  // One count event per flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_event_q.valid <= 1'b0;
    end else begin
      flush_event_q.valid <= flush_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_event_q.packets <= '0;
      flush_event_q.flits   <= '0;
    end else if (flush_last) begin
      flush_event_q.packets <= complete_q - IBUF_CNT_W'(complete_down);
      for (int v = 0; v < NUM_VCS; v++) begin
        flush_event_q.flits[v] <= held_q[v] - IBUF_CNT_W'(held_down[v]);
      end
    end
  end

  assign input_flush = flush_event_q;

endmodule
