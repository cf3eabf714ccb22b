// Output port: downstream credits, the last two pipeline stages and counters
//
// We keep one credit counter per link VC and tell the allocator which VCs may
// send, counting the flit that is between the pick and the decrement. A
// picked flit is read out of its column buffer at edge 12, where the buffer's
// own read register holds it, and sent at edge 13. A flit that sees the link down anywhere on its way out, or that belongs to
// a packet cut off by the link going down, is dropped and counted instead. In
// drain mode every VC may go, every picked flit is discarded, and packets
// left open on the wire are closed with error tails.
module klv_output_port
  import klv_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    link_up,
    input  logic                                    fault_drain,
    input  logic       [  NUM_VCS-1:0]              alloc_port_waiting,
    input  logic                                    buffer_port_busy,
    output logic                                    port_alloc_link_up,
    output logic                                    port_fault_starved,
    output logic                                    port_fault_activity,
    output logic                                    port_fault_busy,
    input  logic       [  NUM_VCS-1:0]              tx_credit,
    input  logic                                    alloc_port_grant_valid_s11,
    input  logic       [    ROW_W-1:0]              alloc_port_grant_row_s11,
    input  vc_t                                     alloc_port_grant_vc_s11,
    input  logic                                    alloc_port_grant_tail_s11,
    input  logic                                    alloc_port_grant_discard_s11,
    input  logic       [TILE_ROWS-1:0][ FLIT_W-1:0] buffer_port_read_data,
    input  logic       [TILE_ROWS-1:0]              buffer_port_read_head,
    input  logic       [TILE_ROWS-1:0]              buffer_port_read_tail,
    input  logic       [TILE_ROWS-1:0]              buffer_port_read_poison,
    output logic       [  NUM_VCS-1:0]              port_alloc_credit_ok,
    output out_event_t                              port_event,
    output logic                                    tx_valid,
    output logic                                    tx_head,
    output logic                                    tx_tail,
    output logic                                    tx_poison,
    output vc_t                                     tx_vc,
    output logic       [   FLIT_W-1:0]              tx_data,
    output logic       [  NUM_VCS-1:0][ALLOT_W-1:0] port_estimator_credit
);

  localparam int MAX_CREDITS = 256;
  localparam int CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam logic [CREDIT_W-1:0] ONE_CREDIT = CREDIT_W'(1);

  logic [NUM_VCS-1:0]               credit_in_q;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_VCS-1:0]               spend;

  assign port_estimator_credit = credit_q;

  logic               flit_valid_s12_q;
  logic               flit_discard_s12_q;
  logic [  ROW_W-1:0] flit_row_s12_q;
  logic               flit_head_s13;
  logic               flit_tail_s13;
  logic               flit_poison_s13;
  vc_t                flit_vc_s12_q;
  logic [ FLIT_W-1:0] flit_data_s13;

  logic               send;
  logic               drop;

  // Drain mode and the packets it cuts
  logic               drain_q;
  logic [NUM_VCS-1:0] pick_open_q;
  logic [NUM_VCS-1:0] cut_open_q;
  logic [NUM_VCS-1:0] cut_open_next;
  logic               drain_pick_s11_q;
  logic [NUM_VCS-1:0] wire_open_q;
  logic               flit_drain_s12_q;
  logic               grant_cut_s11;
  logic               error_tail;
  vc_t                error_tail_vc;
  logic [NUM_VCS-1:0] error_tail_spend;
  logic               tx_error_tail_q;
  logic [NUM_VCS-1:0] drain_discard_q;

  // Credit pulses from the pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_in_q <= '0;
    end else begin
      credit_in_q <= tx_credit & {NUM_VCS{link_up}};
    end
  end

  // Credit counters, decremented at edge 12
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_credit
    logic take;

    assign spend[w] = alloc_port_grant_valid_s11 && !alloc_port_grant_discard_s11
                      && !grant_cut_s11 && (alloc_port_grant_vc_s11 == vc_t'(w));
    assign take = spend[w] || error_tail_spend[w];

    // A VC may go without a credit only when stage 11 will cut what it picks.
    // We look at cut_open_next because a cut ends with the tail in stage 11,
    // and the head picked behind that tail needs a real credit.
    assign port_alloc_credit_ok[w] = drain_q || cut_open_next[w] || (credit_q[w] > ONE_CREDIT)
                                     || ((credit_q[w] == ONE_CREDIT) && !take);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[w] <= '0;
      end else if (!link_up) begin
        credit_q[w] <= '0;
      end else if (credit_in_q[w] != take) begin
        credit_q[w] <= credit_in_q[w] ? credit_q[w] + ONE_CREDIT : credit_q[w] - ONE_CREDIT;
      end
    end
  end

  // Drain mode lasts until the error tails of the packets open on the wire
  // have gone out. A flit sent now without its tail counts as open, because
  // drain mode cuts the rest of its packet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= fault_drain || (drain_q && link_up && ((|wire_open_q) || (send && !flit_tail_s13)));
    end
  end

  assign port_alloc_link_up = link_up || drain_q;

  // Packets open at the pick, and the ones being discarded. A packet picked
  // in drain mode, or open at the pick while drain mode runs, is discarded up
  // to its tail even if drain mode ends first.
  //
  // The grant reaches stage 11 a cycle after its pick, so we keep drain mode
  // of the pick cycle with it. A pick made in the last cycle of drain mode had
  // no credit check and must still be cut, whatever ends drain mode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pick_s11_q <= 1'b0;
    end else begin
      drain_pick_s11_q <= drain_q;
    end
  end

  assign grant_cut_s11 = drain_q || drain_pick_s11_q || cut_open_q[alloc_port_grant_vc_s11];

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_cut
    logic pick_here;
    logic pick_tail;

    assign pick_here = alloc_port_grant_valid_s11 && (alloc_port_grant_vc_s11 == vc_t'(w));
    assign pick_tail = alloc_port_grant_tail_s11;
    assign cut_open_next[w] = pick_here ? (!pick_tail && grant_cut_s11)
                                        : (cut_open_q[w] || (drain_q && pick_open_q[w]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_open_q[w] <= 1'b0;
      end else if (pick_here) begin
        pick_open_q[w] <= !pick_tail;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_open_q[w] <= 1'b0;
      end else begin
        cut_open_q[w] <= cut_open_next[w];
      end
    end
  end

  // Pick controls, edge 12
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_s12_q <= 1'b0;
    end else begin
      flit_valid_s12_q <= alloc_port_grant_valid_s11;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_discard_s12_q <= 1'b0;
      flit_drain_s12_q   <= 1'b0;
      flit_row_s12_q     <= '0;
      flit_vc_s12_q      <= '0;
    end else if (alloc_port_grant_valid_s11) begin
      flit_discard_s12_q <= alloc_port_grant_discard_s11 || !link_up || grant_cut_s11;
      flit_drain_s12_q   <= grant_cut_s11;
      flit_row_s12_q     <= alloc_port_grant_row_s11;
      flit_vc_s12_q      <= alloc_port_grant_vc_s11;
    end
  end

  // The column buffer reads the flit at edge 12 and keeps it in its read
  // register, so the link register takes it from there
  assign flit_head_s13 = buffer_port_read_head[flit_row_s12_q];
  assign flit_tail_s13 = buffer_port_read_tail[flit_row_s12_q];
  assign flit_poison_s13 = buffer_port_read_poison[flit_row_s12_q];
  assign flit_data_s13 = buffer_port_read_data[flit_row_s12_q];

  // Link output register, edge 13
  assign send = flit_valid_s12_q && !flit_discard_s12_q && link_up;
  assign drop = flit_valid_s12_q && !send && !flit_drain_s12_q;

  // Error tails for the packets open on the wire, lowest VC first, in
  // cycles with nothing else to send. One goes out without a credit if the
  // VC has none, because the downstream ends its packet on that as well.
  // The credit is taken while the error tail is on the wire and counts the
  // pulse still in credit_in_q, because the partner sees a credit it granted
  // in the cycle before the flit as held.
  assign error_tail = drain_q && link_up && (|wire_open_q) && !send;

  always_comb begin
    error_tail_vc = '0;
    for (int w = NUM_VCS - 1; w >= 0; w--) begin
      if (wire_open_q[w]) begin
        error_tail_vc = vc_t'(w);
      end
    end
  end

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_wire
    assign error_tail_spend[w] = tx_error_tail_q && (tx_vc == vc_t'(w))
                                 && ((credit_q[w] != '0) || credit_in_q[w]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wire_open_q[w] <= 1'b0;
      end else if (!link_up) begin
        wire_open_q[w] <= 1'b0;
      end else if (send && (flit_vc_s12_q == vc_t'(w))) begin
        wire_open_q[w] <= !flit_tail_s13;
      end else if (error_tail && (error_tail_vc == vc_t'(w))) begin
        wire_open_q[w] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
    end else begin
      tx_valid <= send || error_tail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_head   <= 1'b0;
      tx_tail   <= 1'b0;
      tx_poison <= 1'b0;
      tx_vc     <= '0;
    end else if (send) begin
      tx_head   <= flit_head_s13;
      tx_tail   <= flit_tail_s13;
      tx_poison <= flit_poison_s13;
      tx_vc     <= flit_vc_s12_q;
    end else if (error_tail) begin
      tx_head   <= 1'b0;
      tx_tail   <= 1'b1;
      tx_poison <= 1'b1;
      tx_vc     <= error_tail_vc;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      tx_data <= flit_data_s13;
    end else if (error_tail) begin
      tx_data <= '0;
    end
  end

  // Watchdog inputs, drain discards and busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_fault_starved  <= 1'b0;
      port_fault_activity <= 1'b0;
      port_fault_busy     <= 1'b0;
      drain_discard_q     <= '0;
    end else begin
      port_fault_starved <= 1'b0;
      for (int w = 0; w < NUM_VCS; w++) begin
        if (alloc_port_waiting[w] && (credit_q[w] == '0)) begin
          port_fault_starved <= 1'b1;
        end
      end
      port_fault_activity <= (|credit_in_q) || send || error_tail;
      port_fault_busy <= buffer_port_busy || (|pick_open_q) || alloc_port_grant_valid_s11
                         || flit_valid_s12_q || (drain_q && link_up && (|wire_open_q));
      for (int w = 0; w < NUM_VCS; w++) begin
        drain_discard_q[w] <= flit_valid_s12_q && flit_drain_s12_q && (flit_vc_s12_q == vc_t'(w));
      end
    end
  end

  // Counter events. A VC stalls while a flit waits for it at the front of a
  // column buffer and its credit counter is at zero.
  out_event_t port_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_event_q <= '0;
    end else begin
      for (int w = 0; w < NUM_VCS; w++) begin
        port_event_q.stall[w] <= link_up && alloc_port_waiting[w] && (credit_q[w] == '0);
        port_event_q.link_down_discard[w] <= drop && (flit_vc_s12_q == vc_t'(w));
        port_event_q.drain_discard[w] <= drain_discard_q[w];
      end
    end
  end

  // The flits on the wire are counted at the pins, error tails included,
  // because the link can fall in the cycle a flit sits in the link register.
  // Such a flit never reaches the partner, so it is a link-down discard.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_error_tail_q <= 1'b0;
    end else begin
      tx_error_tail_q <= error_tail;
    end
  end

  always_comb begin
    port_event = port_event_q;
    for (int w = 0; w < NUM_VCS; w++) begin
      port_event.flit[w] = tx_valid && link_up && (tx_vc == vc_t'(w));
      port_event.packet[w] = tx_valid && link_up && tx_head && (tx_vc == vc_t'(w));
      port_event.link_down_discard[w] = port_event_q.link_down_discard[w]
          || (tx_valid && !link_up && !tx_error_tail_q && (tx_vc == vc_t'(w)));
    end
  end

endmodule
