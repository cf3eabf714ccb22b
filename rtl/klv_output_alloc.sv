// Output allocator of one port: link VC ownership and the per-flit pick
//
// A head at the front of column buffer k, queue w, asks for link VC w, and
// the winner owns that VC until its tail has been picked. While a packet
// streams we already choose the next owner, so a head from another row goes
// out on the cycle after the tail, and with nobody waiting the last owner
// stays parked on the VC for its own next head. Every cycle one flit is
// picked, round robin over the link VCs whose owner has a flit and a
// downstream credit. When the link drops with a packet open on the wire, the
// owner keeps its VC until the rest of that packet has been thrown away.
module klv_output_alloc
  import klv_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              link_up,
    input  logic [TILE_ROWS-1:0][NUM_VCS-1:0] buffer_alloc_front_valid,
    input  logic [TILE_ROWS-1:0][NUM_VCS-1:0] buffer_alloc_front_head,
    input  logic [TILE_ROWS-1:0][NUM_VCS-1:0] buffer_alloc_front_tail,
    input  logic [  NUM_VCS-1:0]              port_alloc_credit_ok,
    output logic [TILE_ROWS-1:0]              alloc_buffer_read_valid,
    output vc_t                               alloc_buffer_read_vc,
    output logic                              alloc_port_grant_valid_s12,
    output logic [    ROW_W-1:0]              alloc_port_grant_row_s12,
    output vc_t                               alloc_port_grant_vc_s12,
    output logic                              alloc_port_grant_discard_s12,
    output logic [TILE_ROWS-1:0][NUM_VCS-1:0] alloc_colbuf_blocked
);

  typedef logic [ROW_W-1:0] row_t;

  typedef enum logic [1:0] {
    VC_FREE    = 2'd0,
    VC_OWNED   = 2'd1,
    VC_OPEN    = 2'd2,
    VC_DISCARD = 2'd3
  } vc_state_e;

  // Per link VC: state, owner row and the owner chosen to follow it
  typedef struct packed {
    vc_state_e state;
    row_t      owner;
    logic      next_valid;
    row_t      next_owner;
  } link_vc_t;

  link_vc_t [NUM_VCS-1:0] link_vc_q;

  logic     [NUM_VCS-1:0] held;
  row_t     [NUM_VCS-1:0] owner;
  logic     [NUM_VCS-1:0] next_valid;
  row_t     [NUM_VCS-1:0] next_owner;
  logic     [NUM_VCS-1:0] owner_front_valid;
  logic     [NUM_VCS-1:0] owner_front_tail;
  logic     [NUM_VCS-1:0] send_request;
  logic     [NUM_VCS-1:0] discard_request;

  logic     [NUM_VCS-1:0] switch_grant;
  logic                   switch_valid;
  vc_t                    switch_vc;
  row_t                   switch_row;
  logic                   switch_discard;

  // Owner requests
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_request
    assign held[w] = (link_vc_q[w].state == VC_OWNED) || (link_vc_q[w].state == VC_OPEN);
    assign owner[w] = link_vc_q[w].owner;
    assign next_valid[w] = link_vc_q[w].next_valid;
    assign next_owner[w] = link_vc_q[w].next_owner;
    assign owner_front_valid[w] = buffer_alloc_front_valid[owner[w]][w];
    assign owner_front_tail[w] = buffer_alloc_front_tail[owner[w]][w];

    assign send_request[w] = link_up && held[w] && owner_front_valid[w] && port_alloc_credit_ok[w];
    assign discard_request[w] = (link_vc_q[w].state == VC_DISCARD) && owner_front_valid[w];
  end

  // Switch pick over the link VCs
  klv_rr_arbiter #(
      .N(NUM_VCS)
  ) u_switch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (send_request | discard_request),
      .advance    (1'b1),
      .grant      (switch_grant),
      .grant_valid(switch_valid),
      .grant_index(switch_vc)
  );

  assign switch_row     = owner[switch_vc];
  assign switch_discard = discard_request[switch_vc];

  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_read
    assign alloc_buffer_read_valid[k] = switch_valid && (switch_row == row_t'(k));
  end

  assign alloc_buffer_read_vc = switch_vc;

  // Link VC allocation and ownership
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
    logic     [TILE_ROWS-1:0] head_request;
    logic                     pick_enable;
    logic                     pick_valid;
    row_t                     pick_row;
    logic                     granted_tail;
    logic                     update;
    link_vc_t                 link_vc_next;

    // The owner and the chosen next owner no longer compete
    for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
      logic is_owner;
      logic is_next;

      assign is_owner = held[w] && (owner[w] == row_t'(k));
      assign is_next = next_valid[w] && (next_owner[w] == row_t'(k));
      assign head_request[k] = buffer_alloc_front_valid[k][w] && buffer_alloc_front_head[k][w]
                               && !is_owner && !is_next;
    end

    assign pick_enable = link_up
                         && ((link_vc_q[w].state == VC_FREE) || (held[w] && !next_valid[w]));

    /* verilator lint_off PINCONNECTEMPTY */  // the winner is taken by index
    klv_rr_arbiter #(
        .N(TILE_ROWS)
    ) u_vc_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (head_request & {TILE_ROWS{pick_enable}}),
        .advance    (1'b1),
        .grant      (),
        .grant_valid(pick_valid),
        .grant_index(pick_row)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign granted_tail = switch_grant[w] && owner_front_tail[w];
    assign update = !link_up || switch_grant[w] || pick_valid || next_valid[w];

    // A tail hands the VC to the chosen next owner, else to this cycle's
    // winner, else parks it on its own row. An owner whose head has not left
    // yet can still be replaced, so a parked owner with nothing queued gives
    // the VC straight to a waiting row.
    always_comb begin
      link_vc_next = link_vc_q[w];
      if (!link_up) begin
        link_vc_next.next_valid = 1'b0;
        unique case (link_vc_q[w].state)
          VC_OPEN:    link_vc_next.state = VC_DISCARD;
          VC_OWNED:   link_vc_next.state = VC_FREE;
          VC_DISCARD: link_vc_next.state = granted_tail ? VC_FREE : VC_DISCARD;
          VC_FREE:    link_vc_next.state = VC_FREE;
        endcase
      end else begin
        unique case (link_vc_q[w].state)
          VC_FREE: begin
            if (pick_valid) begin
              link_vc_next.state = VC_OWNED;
              link_vc_next.owner = pick_row;
            end
          end
          VC_OWNED, VC_OPEN: begin
            if (granted_tail) begin
              link_vc_next.state      = VC_OWNED;
              link_vc_next.next_valid = 1'b0;
              if (next_valid[w]) begin
                link_vc_next.owner = next_owner[w];
              end else if (pick_valid) begin
                link_vc_next.owner = pick_row;
              end
            end else if (link_vc_q[w].state == VC_OWNED && !owner_front_valid[w]) begin
              link_vc_next.next_valid = 1'b0;
              if (next_valid[w]) begin
                link_vc_next.owner = next_owner[w];
              end else if (pick_valid) begin
                link_vc_next.owner = pick_row;
              end
            end else begin
              if (switch_grant[w]) begin
                link_vc_next.state = VC_OPEN;
              end
              if (pick_valid) begin
                link_vc_next.next_valid = 1'b1;
                link_vc_next.next_owner = pick_row;
              end
            end
          end
          VC_DISCARD: begin
            if (granted_tail) begin
              link_vc_next.state = VC_FREE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_vc_q[w] <= '{state: VC_FREE, owner: '0, next_valid: 1'b0, next_owner: '0};
      end else if (update) begin
        link_vc_q[w] <= link_vc_next;
      end
    end
  end

  // Blocked heads, back to the subswitches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_colbuf_blocked <= '0;
    end else begin
      for (int k = 0; k < TILE_ROWS; k++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          alloc_colbuf_blocked[k][w] <= buffer_alloc_front_valid[k][w]
                                        && buffer_alloc_front_head[k][w]
                                        && !(held[w] && (owner[w] == row_t'(k)));
        end
      end
    end
  end

  // Grant register, edge 12
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_port_grant_valid_s12 <= 1'b0;
    end else begin
      alloc_port_grant_valid_s12 <= switch_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_port_grant_row_s12     <= '0;
      alloc_port_grant_vc_s12      <= '0;
      alloc_port_grant_discard_s12 <= 1'b0;
    end else if (switch_valid) begin
      alloc_port_grant_row_s12     <= switch_row;
      alloc_port_grant_vc_s12      <= switch_vc;
      alloc_port_grant_discard_s12 <= switch_discard;
    end
  end

endmodule
