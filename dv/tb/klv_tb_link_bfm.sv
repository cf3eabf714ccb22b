// Link partner of one router port: injects queued packets on held credits, grants credits
// to the router output by the programmed return mode and hands every output flit to the
// scoreboard. Everything is sampled and driven on the rising edge. Packets wait in one
// queue per VC and service class, and the next packet of a VC is taken by the router's
// class weights.
module klv_tb_link_bfm
  import klv_pkg::*;
  import klv_tb_model_pkg::*;
  import klv_tb_sb_pkg::*;
(
  input logic clk,
  input int port_number,
  input logic rst_n,
  input logic [31:0] tb_cycle,

  output logic rx_valid,
  output logic rx_head,
  output logic rx_tail,
  output logic rx_poison,
  output vc_t rx_vc,
  output logic [FLIT_W-1:0] rx_data,
  input logic [NUM_VCS-1:0] rx_credit,
  input logic ready,
  output logic partner_ready,

  input logic tx_valid,
  input logic tx_head,
  input logic tx_tail,
  input logic tx_poison,
  input vc_t tx_vc,
  input logic [FLIT_W-1:0] tx_data,
  output logic [NUM_VCS-1:0] tx_credit
);

  // One model for all 64 instances keeps the build small
  /* verilator no_inline_module */

  int port;
  int open_id[NUM_VCS];
  int open_index[NUM_VCS];
  int open_count;
  int send_pointer;
  int grant_pointer;
  int quarter_wait;
  int last_sent_id;
  bit link_up_q;
  int unsigned rate_state;
  int unsigned return_slot[DELAY_SLOTS][NUM_VCS];
  int deficit[NUM_VCS][NUM_SCLASSES];
  int class_pointer[NUM_VCS];
  int next_class[NUM_VCS];
  int open_class[NUM_VCS];

  initial begin
    link_up_q = 1'b0;
    last_sent_id = 0;
    open_count = 0;
    for (int v = 0; v < NUM_VCS; v++) open_id[v] = 0;
    clear_class_state();
  end

  // Link went down: the router drops our open packets and we restart from zero credits
  function automatic void link_down();
    if (last_sent_id != 0) begin
      flits_in[port]--;
      sb_packet_cut(last_sent_id);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (open_id[v] != 0) sb_packet_cut(open_id[v]);
      open_id[v] = 0;
      open_index[v] = 0;
    end
    open_count = 0;
    sb_out_link_down(port);
  endfunction

  function automatic void clear_link_state();
    for (int v = 0; v < NUM_VCS; v++) begin
      bfm_credits_held[port][v] = 0;
      bfm_router_holds[port][v] = 0;
      bfm_owed[port][v] = 0;
      bfm_reclaim[port][v] = 0;
      bfm_grants_since_cfg[port][v] = 0;
    end
    if (bfm_in_flight[port] != 0) begin
      for (int s = 0; s < DELAY_SLOTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) return_slot[s][v] = 0;
      end
    end
    bfm_in_flight[port] = 0;
    quarter_wait = 0;
    clear_class_state();
  endfunction

  function automatic void clear_class_state();
    for (int v = 0; v < NUM_VCS; v++) begin
      class_pointer[v] = 0;
      open_class[v] = 0;
      for (int c = 0; c < NUM_SCLASSES; c++) deficit[v][c] = 0;
    end
  endfunction

  // Deficit rule of the router, with a deficit per VC and class: a class whose deficit is
  // above zero goes first, round robin among equals, and every flit takes 1 off. When no
  // waiting class has deficit left each waiting class gains its weight (0 counts as 1) and
  // an idle class loses any surplus.
  function automatic int class_pick(int vc);
    int sclass;
    bit waiting[NUM_SCLASSES];
    bit any_waiting;
    int weight[NUM_SCLASSES];
    any_waiting = 1'b0;
    for (int c = 0; c < NUM_SCLASSES; c++) begin
      waiting[c] = sb_queue_front(port, vc, c) != 0;
      any_waiting |= waiting[c];
      weight[c] = (m_class_weight[8*c+:8] == 0) ? 1 : int'(m_class_weight[8*c+:8]);
    end
    if (!any_waiting) return -1;

    // A deficit never falls below -MAX_PKT_LEN, so this many refills always find a class.
    // The loop stays rolled because unrolled it gave every one of the 64 instances
    // megabytes of C++.
    /* verilator unroll_disable */
    for (int refill = 0; refill <= MAX_PKT_LEN + 1; refill++) begin
      for (int k = 0; k < NUM_SCLASSES; k++) begin
        sclass = (class_pointer[vc] + k) % NUM_SCLASSES;
        if (waiting[sclass] && deficit[vc][sclass] > 0) return sclass;
      end
      for (int c = 0; c < NUM_SCLASSES; c++) begin
        if (waiting[c]) deficit[vc][c] += weight[c];
        else if (deficit[vc][c] > 0) deficit[vc][c] = 0;
      end
    end
    sb_error($sformatf("port %0d vc %0d: no service class found by the weights", port, vc));
    return -1;
  endfunction

  function automatic bit rate_allows();
    if (bfm_inject_rate[port] >= 100) return 1'b1;
    rate_state ^= rate_state << 13;
    rate_state ^= rate_state >> 17;
    rate_state ^= rate_state << 5;
    return int'(rate_state % 100) < bfm_inject_rate[port];
  endfunction

  always @(posedge clk) begin
    logic link_up;
    logic [NUM_VCS-1:0] credit_next;
    int chosen;
    int id;
    int index;
    int slot;
    bit head;
    bit last;
    bit tail;

    rx_valid <= 1'b0;
    tx_credit <= '0;
    credit_next = '0;
    port = port_number;
    link_up = rst_n && ready && partner_ready;

    if (!rst_n) begin
      if (link_up_q) link_down();
      rx_head <= 1'b0;
      rx_tail <= 1'b0;
      rx_poison <= 1'b0;
      rx_vc <= '0;
      rx_data <= '0;
      partner_ready <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        open_id[v] = 0;
        open_index[v] = 0;
      end
      open_count = 0;
      send_pointer = 0;
      grant_pointer = 0;
      last_sent_id = 0;
      link_up_q = 1'b0;
      rate_state = 32'h9E37_79B9 ^ (32'(port) * 32'h85EB_CA6B);
      bfm_in_flight[port] = 1;
      clear_link_state();
      bfm_link_up[port] = 1'b0;
    end else begin
      partner_ready <= bfm_partner_ready[port];
      bfm_link_up[port] = link_up;

      if (!link_up) begin
        if (link_up_q) link_down();
        clear_link_state();
        last_sent_id = 0;
      end else begin
        // Link came up, grant the whole allotment
        if (!link_up_q) begin
          for (int v = 0; v < NUM_VCS; v++) bfm_owed[port][v] = bfm_allotment[port][v];
        end

        // Credits from the router input
        for (int v = 0; v < NUM_VCS; v++) begin
          if (rx_credit[v]) begin
            bfm_credits_held[port][v]++;
            bfm_grants_since_cfg[port][v]++;
            if (bfm_check_grant_limit && bfm_credits_held[port][v] > m_allotment[port][v]) begin
              sb_error($sformatf("port %0d vc %0d: router granted %0d credits, allotment %0d",
                                 port, v, bfm_credits_held[port][v], m_allotment[port][v]));
            end
          end
        end

        // Pick the next flit to inject
        chosen = -1;
        id = 0;
        last_sent_id = 0;
        if (rate_allows()) begin
          for (int k = 0; k < NUM_VCS; k++) begin
            int v;
            int candidate;
            v = (send_pointer + k) % NUM_VCS;
            candidate = open_id[v];
            if (candidate == 0 && (bfm_interleave[port] || open_count == 0)) begin
              next_class[v] = class_pick(v);
              if (next_class[v] >= 0) candidate = sb_queue_front(port, v, next_class[v]);
            end
            if (candidate != 0 &&
                (bfm_credits_held[port][v] > 0 || pkt_ignore_credit[candidate])) begin
              chosen = v;
              id = candidate;
              break;
            end
          end
        end

        // Send it
        if (chosen >= 0) begin
          if (open_id[chosen] == 0) begin
            sb_queue_pop(port, chosen, next_class[chosen]);
            open_class[chosen] = next_class[chosen];
            class_pointer[chosen] = (next_class[chosen] + 1) % NUM_SCLASSES;
            open_id[chosen] = id;
            open_index[chosen] = 0;
            open_count++;
          end
          index = open_index[chosen];
          head = index == 0 && !pkt_no_head[id];
          last = index == pkt_flits[id] - 1;
          tail = last && !pkt_no_tail[id];
          rx_valid <= 1'b1;
          rx_head <= head;
          rx_tail <= tail;
          rx_poison <= (tail && pkt_tail_poison[id]) || index == pkt_poison_index[id];
          rx_vc <= vc_t'(chosen);
          rx_data <= flit_data(id, index, pkt_header[id], head);
          if (bfm_credits_held[port][chosen] > 0) bfm_credits_held[port][chosen]--;
          deficit[chosen][open_class[chosen]]--;
          sb_flit_in(port, id, index, head, chosen);
          last_sent_id = id;
          if (last) begin
            open_id[chosen] = 0;
            open_count--;
          end else begin
            open_index[chosen] = index + 1;
          end
          send_pointer = (chosen + 1) % NUM_VCS;
        end

        // Delayed credits fall due
        slot = int'(tb_cycle % DELAY_SLOTS);
        if (bfm_in_flight[port] != 0) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (return_slot[slot][v] != 0) begin
              bfm_owed[port][v] += int'(return_slot[slot][v]);
              bfm_in_flight[port] -= int'(return_slot[slot][v]);
              return_slot[slot][v] = 0;
            end
          end
        end

        // Flit from the router output
        // A drained output may send an error tail without a credit; we drop it as no credit,
        // so it takes none and earns none back
        if (tx_valid && bfm_router_holds[port][tx_vc] <= 0 && tx_tail && tx_poison && !tx_head &&
            tx_data == '0) begin
          sb_flit_out(port, int'(tx_vc), tx_head, tx_tail, tx_poison, tx_data);
        end else if (tx_valid) begin
          if (bfm_router_holds[port][tx_vc] <= 0) begin
            sb_error($sformatf("port %0d vc %0d: router sent a flit without a credit", port,
                               tx_vc));
          end
          bfm_router_holds[port][tx_vc]--;
          sb_flit_out(port, int'(tx_vc), tx_head, tx_tail, tx_poison, tx_data);
          if (bfm_reclaim[port][tx_vc] > 0) begin
            bfm_reclaim[port][tx_vc]--;
          end else if (bfm_return_mode[port] == RETURN_DELAYED && bfm_return_delay[port] > 0) begin
            slot = int'((tb_cycle + 32'(bfm_return_delay[port])) % DELAY_SLOTS);
            return_slot[slot][tx_vc]++;
            bfm_in_flight[port]++;
          end else begin
            bfm_owed[port][tx_vc]++;
          end
        end

        // Credit grants to the router output
        case (bfm_return_mode[port])
          RETURN_STOPPED: ;
          RETURN_QUARTER: begin
            if (quarter_wait > 0) begin
              quarter_wait--;
            end else begin
              for (int k = 0; k < NUM_VCS; k++) begin
                int v;
                v = (grant_pointer + k) % NUM_VCS;
                if (bfm_owed[port][v] > 0) begin
                  credit_next[v] = 1'b1;
                  grant_pointer = (v + 1) % NUM_VCS;
                  quarter_wait = 3;
                  break;
                end
              end
            end
          end
          default: begin
            for (int v = 0; v < NUM_VCS; v++) credit_next[v] = bfm_owed[port][v] > 0;
          end
        endcase
        for (int v = 0; v < NUM_VCS; v++) begin
          if (credit_next[v]) begin
            bfm_owed[port][v]--;
            bfm_router_holds[port][v]++;
          end
        end
        tx_credit <= credit_next;
      end
      link_up_q = link_up;
    end

    // Stray flit and credit, sent even while the link is down
    if (bfm_stray_flit_id[port] != 0) begin
      id = bfm_stray_flit_id[port];
      rx_valid <= 1'b1;
      rx_head <= 1'b1;
      rx_tail <= 1'b1;
      rx_poison <= 1'b0;
      rx_vc <= vc_t'(bfm_stray_flit_vc[port]);
      rx_data <= flit_data(id, 0, pkt_header[id], 1'b1);
      bfm_stray_flit_id[port] = 0;
    end
    if (bfm_stray_credit[port] != '0) begin
      tx_credit <= bfm_stray_credit[port];
      bfm_stray_credit[port] = '0;
    end
  end

endmodule
