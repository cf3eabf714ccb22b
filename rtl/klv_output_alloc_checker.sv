// Link VC ownership and pick checks for the output allocator
module klv_output_alloc_checker
  import klv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              link_up,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_valid,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_head,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_tail,
    input logic [  NUM_VCS-1:0]              credit_ok,
    input logic [TILE_ROWS-1:0]              read_valid,
    input vc_t                               read_vc,
    input logic                              read_discard,
    input logic [  NUM_VCS-1:0]              held,
    input logic [  NUM_VCS-1:0][  ROW_W-1:0] owner,
    input logic [  NUM_VCS-1:0]              next_valid,
    input logic [  NUM_VCS-1:0][  ROW_W-1:0] next_owner,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] escalated,
    input logic [  NUM_VCS-1:0]              lifted
);

  typedef logic [ROW_W-1:0] row_t;

  logic               in_reset;
  logic               pick;
  row_t               pick_row;
  logic               pick_head;
  logic               pick_tail;
  logic               pick_send;
  logic               pick_drop;

  // Reference owner per link VC, built from the picks alone
  logic [NUM_VCS-1:0] open_q;
  logic [NUM_VCS-1:0] discard_q;
  row_t [NUM_VCS-1:0] row_q;

  assign in_reset = !rst_n;
  assign pick     = |read_valid;

  always_comb begin
    pick_row = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      if (read_valid[k]) begin
        pick_row = row_t'(k);
      end
    end
  end

  assign pick_head = front_head[pick_row][read_vc];
  assign pick_tail = front_tail[pick_row][read_vc];
  assign pick_send = pick && !read_discard;
  assign pick_drop = pick && read_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      discard_q <= '0;
      row_q     <= '0;
    end else begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (pick_send && read_vc == vc_t'(w)) begin
          if (pick_head) begin
            open_q[w] <= !pick_tail;
            row_q[w]  <= pick_row;
          end else if (pick_tail) begin
            open_q[w] <= 1'b0;
          end
        end
        if (pick_drop && read_vc == vc_t'(w) && pick_tail) begin
          discard_q[w] <= 1'b0;
        end
        if (!link_up && open_q[w]) begin
          open_q[w]    <= 1'b0;
          discard_q[w] <= 1'b1;
        end
      end
    end
  end

  // Picks
  one_read_per_cycle :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(read_valid))
  else $error("output allocator reads %b column buffers in one cycle", read_valid);

  read_of_front :
  assert property (@(posedge clk) disable iff (in_reset) pick |-> front_valid[pick_row][read_vc])
  else $error("output allocator reads empty queue %0d of row %0d", read_vc, pick_row);

  send_with_credit :
  assert property (@(posedge clk) disable iff (in_reset)
      pick_send |-> link_up && credit_ok[read_vc])
  else $error("output allocator sends on VC %0d without credit or link", read_vc);

  // One owner per link VC from head to tail
  head_on_free_vc :
  assert property (@(posedge clk) disable iff (in_reset)
      pick_send && pick_head |-> !open_q[read_vc] && !discard_q[read_vc])
  else
    $error(
        "head from row %0d on link VC %0d still held by row %0d", pick_row, read_vc, row_q[read_vc]
    );

  body_from_owner :
  assert property (@(posedge clk) disable iff (in_reset)
      pick_send && !pick_head |-> open_q[read_vc] && row_q[read_vc] == pick_row)
  else $error("body flit from row %0d on link VC %0d not owned by it", pick_row, read_vc);

  drop_only_cut_packet :
  assert property (@(posedge clk) disable iff (in_reset)
      pick_drop |-> discard_q[read_vc] && row_q[read_vc] == pick_row && !pick_head)
  else
    $error(
        "output allocator drops a flit of row %0d VC %0d outside a cut packet", pick_row, read_vc
    );

  // Next owner waits behind another row only
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
    next_behind_owner :
    assert property (@(posedge clk) disable iff (in_reset) next_valid[w] |-> held[w])
    else $error("link VC %0d has a next owner but no owner", w);

    next_is_other_row :
    assert property (@(posedge clk) disable iff (in_reset)
        next_valid[w] |-> next_owner[w] != owner[w])
    else $error("link VC %0d: row %0d is owner and next owner", w, owner[w]);
  end

  // Corner cases reached
  logic [NUM_VCS-1:0] head_waiting_on_vc;

  always_comb begin
    head_waiting_on_vc = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      head_waiting_on_vc |= front_valid[k] & front_head[k];
    end
  end

  link_drops_mid_packet_with_heads_waiting :
  cover property (@(posedge clk) disable iff (in_reset) $fell(
      link_up
  ) && ((open_q & head_waiting_on_vc) != '0));

  head_escalated :
  cover property (@(posedge clk) disable iff (in_reset) $rose(|escalated));

  escalation_lifts_owner :
  cover property (@(posedge clk) disable iff (in_reset) (lifted & held) != '0);

  queued_flit_discarded :
  cover property (@(posedge clk) disable iff (in_reset) pick_drop);

  // The owner to follow a packet is chosen from another row while it streams
  logic [NUM_VCS-1:0] next_from_other_row;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_next_cover
    assign next_from_other_row[vc] = held[vc] && next_valid[vc] && (next_owner[vc] != owner[vc]);
  end

  next_owner_chosen_while_streaming :
  cover property (@(posedge clk) disable iff (in_reset) next_from_other_row != '0);

endmodule

bind klv_output_alloc klv_output_alloc_checker u_output_alloc_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_up     (link_up),
    .front_valid (front_valid),
    .front_head  (front_head),
    .front_tail  (front_tail),
    .credit_ok   (port_alloc_credit_ok),
    .read_valid  (pick_read),
    .read_vc     (switch_vc),
    .read_discard(switch_discard),
    .held        (held),
    .owner       (owner),
    .next_valid  (next_valid),
    .next_owner  (next_owner),
    .escalated   (escalated),
    .lifted      (lifted)
);
