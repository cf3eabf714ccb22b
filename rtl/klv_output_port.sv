// Output port: downstream credits, the last two pipeline stages and counters
//
// We keep one credit counter per link VC and tell the allocator which VCs may
// send, counting the flit that is between the pick and the decrement. A
// picked flit is read out of its column buffer in stage 13 and sent in stage
// 14. A flit that sees the link down anywhere on its way out, or that belongs to
// a packet cut off by the link going down, is dropped and counted instead.
module klv_output_port
  import klv_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              link_up,
    input  logic [  NUM_VCS-1:0]              tx_credit,
    input  logic                              alloc_port_grant_valid_s12,
    input  logic [    ROW_W-1:0]              alloc_port_grant_row_s12,
    input  vc_t                               alloc_port_grant_vc_s12,
    input  logic                              alloc_port_grant_discard_s12,
    input  logic [TILE_ROWS-1:0][ FLIT_W-1:0] buffer_port_read_data,
    input  logic [TILE_ROWS-1:0]              buffer_port_read_head,
    input  logic [TILE_ROWS-1:0]              buffer_port_read_tail,
    input  logic [TILE_ROWS-1:0]              buffer_port_read_poison,
    output logic [  NUM_VCS-1:0]              port_alloc_credit_ok,
    input  logic [CNT_SEL_W-1:0]              counter_select,
    output logic [COUNTER_W-1:0]              counter_value,
    output logic                              tx_valid,
    output logic                              tx_head,
    output logic                              tx_tail,
    output logic                              tx_poison,
    output vc_t                               tx_vc,
    output logic [   FLIT_W-1:0]              tx_data,
    output logic [  NUM_VCS-1:0][ALLOT_W-1:0] port_estimator_credit
);

  localparam int MAX_CREDITS = 256;
  localparam int CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam logic [CREDIT_W-1:0] ONE_CREDIT = CREDIT_W'(1);

  logic [NUM_VCS-1:0]               credit_in_q;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_VCS-1:0]               spend;

  assign port_estimator_credit = credit_q;

  logic                 flit_valid_s13_q;
  logic                 flit_discard_s13_q;
  logic                 flit_head_s13_q;
  logic                 flit_tail_s13_q;
  logic                 flit_poison_s13_q;
  vc_t                  flit_vc_s13_q;
  logic [   FLIT_W-1:0] flit_data_s13_q;

  logic                 send;
  logic                 drop;

  logic [COUNTER_W-1:0] flits_sent_q;
  logic [COUNTER_W-1:0] packets_sent_q;
  logic [COUNTER_W-1:0] link_down_drops_q;

  // Credit pulses from the pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_in_q <= '0;
    end else begin
      credit_in_q <= tx_credit & {NUM_VCS{link_up}};
    end
  end

  // Credit counters, decremented at edge 13
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_credit
    assign spend[w] = alloc_port_grant_valid_s12 && !alloc_port_grant_discard_s12
                      && (alloc_port_grant_vc_s12 == vc_t'(w));

    assign port_alloc_credit_ok[w] = (credit_q[w] > ONE_CREDIT)
                                     || ((credit_q[w] == ONE_CREDIT) && !spend[w]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[w] <= '0;
      end else if (!link_up) begin
        credit_q[w] <= '0;
      end else if (credit_in_q[w] != spend[w]) begin
        credit_q[w] <= credit_in_q[w] ? credit_q[w] + ONE_CREDIT : credit_q[w] - ONE_CREDIT;
      end
    end
  end

  // Column buffer read-out, edge 13
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_s13_q <= 1'b0;
    end else begin
      flit_valid_s13_q <= alloc_port_grant_valid_s12;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_discard_s13_q <= 1'b0;
      flit_head_s13_q    <= 1'b0;
      flit_tail_s13_q    <= 1'b0;
      flit_poison_s13_q  <= 1'b0;
      flit_vc_s13_q      <= '0;
    end else if (alloc_port_grant_valid_s12) begin
      flit_discard_s13_q <= alloc_port_grant_discard_s12 || !link_up;
      flit_head_s13_q    <= buffer_port_read_head[alloc_port_grant_row_s12];
      flit_tail_s13_q    <= buffer_port_read_tail[alloc_port_grant_row_s12];
      flit_poison_s13_q  <= buffer_port_read_poison[alloc_port_grant_row_s12];
      flit_vc_s13_q      <= alloc_port_grant_vc_s12;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_port_grant_valid_s12) begin
      flit_data_s13_q <= buffer_port_read_data[alloc_port_grant_row_s12];
    end
  end

  // Link output register, edge 14
  assign send = flit_valid_s13_q && !flit_discard_s13_q && link_up;
  assign drop = flit_valid_s13_q && !send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
    end else begin
      tx_valid <= send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_head   <= 1'b0;
      tx_tail   <= 1'b0;
      tx_poison <= 1'b0;
      tx_vc     <= '0;
    end else if (send) begin
      tx_head   <= flit_head_s13_q;
      tx_tail   <= flit_tail_s13_q;
      tx_poison <= flit_poison_s13_q;
      tx_vc     <= flit_vc_s13_q;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      tx_data <= flit_data_s13_q;
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flits_sent_q <= '0;
    end else if (send) begin
      flits_sent_q <= flits_sent_q + COUNTER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_sent_q <= '0;
    end else if (send && flit_head_s13_q) begin
      packets_sent_q <= packets_sent_q + COUNTER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_down_drops_q <= '0;
    end else if (drop) begin
      link_down_drops_q <= link_down_drops_q + COUNTER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_value <= '0;
    end else begin
      unique case (int'(counter_select))
        CNT_OUT_FLITS:     counter_value <= flits_sent_q;
        CNT_OUT_PACKETS:   counter_value <= packets_sent_q;
        CNT_OUT_LINK_DOWN: counter_value <= link_down_drops_q;
        default:           counter_value <= '0;
      endcase
    end
  end

endmodule
