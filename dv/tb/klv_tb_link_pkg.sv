// Link partner state and per-cycle step, shared by the 64 partner instances
package klv_tb_link_pkg;
  import klv_pkg::*;
  import klv_tb_model_pkg::*;
  import klv_tb_sb_pkg::*;

  // What a partner drives on the next edge. The flit fields hold their value unless
  // flit_drive is set.
  typedef struct packed {
    logic rx_valid;
    logic flit_drive;
    logic rx_head;
    logic rx_tail;
    logic rx_poison;
    vc_t rx_vc;
    logic [FLIT_W-1:0] rx_data;
    logic partner_ready;
    logic [NUM_VCS-1:0] tx_credit;
  } link_drive_t;

  // Partner state, by port. A partner sees its first edge in reset, which sets the rest; the
  // link state starts down so that this edge cuts no packet.
  int link_open_id[NUM_PORTS][NUM_VCS] = '{default: 0};
  int link_open_index[NUM_PORTS][NUM_VCS];
  int link_open_count[NUM_PORTS] = '{default: 0};
  int link_send_pointer[NUM_PORTS];
  int link_grant_pointer[NUM_PORTS];
  int link_quarter_wait[NUM_PORTS];
  int link_last_sent_id[NUM_PORTS] = '{default: 0};
  bit link_up_q[NUM_PORTS] = '{default: 1'b0};
  int unsigned link_rate_state[NUM_PORTS];
  int unsigned link_return_slot[NUM_PORTS][DELAY_SLOTS][NUM_VCS];
  logic [31:0] link_last_grant[NUM_PORTS][NUM_VCS] = '{default: '0};
  int link_deficit[NUM_PORTS][NUM_VCS][NUM_SCLASSES] = '{default: 0};
  int link_class_pointer[NUM_PORTS][NUM_VCS] = '{default: 0};
  int link_next_class[NUM_PORTS][NUM_VCS];
  int link_open_class[NUM_PORTS][NUM_VCS] = '{default: 0};

  // The step runs 64 times a cycle. As a class method it is compiled once for all ports,
  // where a module body is compiled per instance with every loop unrolled.
  class link_core;

    // Link went down: the router drops our open packets and we restart from zero credits
    static function void link_down(int port);
      if (link_last_sent_id[port] != 0) begin
        flits_in[port]--;
        sb_packet_cut(link_last_sent_id[port]);
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (link_open_id[port][v] != 0) sb_packet_cut(link_open_id[port][v]);
        link_open_id[port][v] = 0;
        link_open_index[port][v] = 0;
      end
      link_open_count[port] = 0;
      sb_out_link_down(port);
    endfunction

    static function void clear_link_state(int port);
      for (int v = 0; v < NUM_VCS; v++) begin
        bfm_credits_held[port][v] = 0;
        bfm_router_holds[port][v] = 0;
        bfm_owed[port][v] = 0;
        bfm_reclaim[port][v] = 0;
        bfm_grants_since_cfg[port][v] = 0;
      end
      if (bfm_in_flight[port] != 0) begin
        for (int s = 0; s < DELAY_SLOTS; s++) begin
          for (int v = 0; v < NUM_VCS; v++) link_return_slot[port][s][v] = 0;
        end
      end
      bfm_in_flight[port] = 0;
      link_quarter_wait[port] = 0;
      clear_class_state(port);
    endfunction

    static function void clear_class_state(int port);
      for (int v = 0; v < NUM_VCS; v++) begin
        link_class_pointer[port][v] = 0;
        link_open_class[port][v] = 0;
        for (int c = 0; c < NUM_SCLASSES; c++) link_deficit[port][v][c] = 0;
      end
    endfunction

    // Deficit rule of the router, with a deficit per VC and class: a class whose deficit is
    // above zero goes first, round robin among equals, and every flit takes 1 off. When no
    // waiting class has deficit left each waiting class gains its weight (0 counts as 1) and
    // an idle class loses any surplus.
    static function int class_pick(int port, int vc);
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

      // A deficit never falls below -MAX_PKT_LEN, so this many refills always find a class
      for (int refill = 0; refill <= MAX_PKT_LEN + 1; refill++) begin
        for (int k = 0; k < NUM_SCLASSES; k++) begin
          sclass = (link_class_pointer[port][vc] + k) % NUM_SCLASSES;
          if (waiting[sclass] && link_deficit[port][vc][sclass] > 0) return sclass;
        end
        for (int c = 0; c < NUM_SCLASSES; c++) begin
          if (waiting[c]) link_deficit[port][vc][c] += weight[c];
          else if (link_deficit[port][vc][c] > 0) link_deficit[port][vc][c] = 0;
        end
      end
      sb_error($sformatf("port %0d vc %0d: no service class found by the weights", port, vc));
      return -1;
    endfunction

    static function bit rate_allows(int port);
      int unsigned state;
      if (bfm_inject_rate[port] >= 100) return 1'b1;
      state = link_rate_state[port];
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      link_rate_state[port] = state;
      return int'(state % 100) < bfm_inject_rate[port];
    endfunction

    // One rising edge of the partner of a port
    static function link_drive_t step(int port, logic rst_n, logic ready, logic partner_ready,
                                      logic [NUM_VCS-1:0] rx_credit, logic tx_valid,
                                      logic tx_head, logic tx_tail, logic tx_poison,
                                      vc_t tx_vc, logic [FLIT_W-1:0] tx_data,
                                      logic [31:0] tb_cycle);
      link_drive_t drive;
      logic link_up;
      logic [NUM_VCS-1:0] credit_next;
      int chosen;
      int id;
      int index;
      int slot;
      int out_vc;
      bit head;
      bit last;
      bit tail;

      drive = '0;
      credit_next = '0;
      out_vc = int'(tx_vc);
      link_up = rst_n && ready && partner_ready;

      if (!rst_n) begin
        if (link_up_q[port]) link_down(port);
        drive.flit_drive = 1'b1;
        drive.partner_ready = 1'b0;
        for (int v = 0; v < NUM_VCS; v++) begin
          link_open_id[port][v] = 0;
          link_open_index[port][v] = 0;
        end
        link_open_count[port] = 0;
        link_send_pointer[port] = 0;
        link_grant_pointer[port] = 0;
        link_last_sent_id[port] = 0;
        link_up_q[port] = 1'b0;
        link_rate_state[port] = 32'h9E37_79B9 ^ (32'(port) * 32'h85EB_CA6B);
        bfm_in_flight[port] = 1;
        clear_link_state(port);
        bfm_link_up[port] = 1'b0;
      end else begin
        drive.partner_ready = bfm_partner_ready[port];
        bfm_link_up[port] = link_up;

        if (!link_up) begin
          if (link_up_q[port]) link_down(port);
          clear_link_state(port);
          link_last_sent_id[port] = 0;
        end else begin
          // Link came up, grant the whole allotment
          if (!link_up_q[port]) begin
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

          // Pick the next flit to inject; a VC with nothing queued has no class to pick
          chosen = -1;
          id = 0;
          link_last_sent_id[port] = 0;
          if (rate_allows(port) && (queued[port] != 0 || link_open_count[port] != 0)) begin
            for (int k = 0; k < NUM_VCS; k++) begin
              int v;
              int candidate;
              v = (link_send_pointer[port] + k) % NUM_VCS;
              candidate = link_open_id[port][v];
              if (candidate == 0 && queue_count[port][v] != 0 &&
                  (bfm_interleave[port] || link_open_count[port] == 0)) begin
                link_next_class[port][v] = class_pick(port, v);
                if (link_next_class[port][v] >= 0) begin
                  candidate = sb_queue_front(port, v, link_next_class[port][v]);
                end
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
            if (link_open_id[port][chosen] == 0) begin
              sb_queue_pop(port, chosen, link_next_class[port][chosen]);
              link_open_class[port][chosen] = link_next_class[port][chosen];
              link_class_pointer[port][chosen] = (link_next_class[port][chosen] + 1) %
                  NUM_SCLASSES;
              link_open_id[port][chosen] = id;
              link_open_index[port][chosen] = 0;
              link_open_count[port]++;
            end
            index = link_open_index[port][chosen];
            head = index == 0 && !pkt_no_head[id];
            last = index == pkt_flits[id] - 1;
            tail = last && !pkt_no_tail[id];
            drive.rx_valid = 1'b1;
            drive.rx_head = head;
            drive.rx_tail = tail;
            drive.rx_poison = (tail && pkt_tail_poison[id]) || index == pkt_poison_index[id];
            drive.rx_vc = vc_t'(chosen);
            drive.rx_data = flit_data(id, index, pkt_header[id], head);
            drive.flit_drive = 1'b1;
            if (bfm_credits_held[port][chosen] > 0) bfm_credits_held[port][chosen]--;
            link_deficit[port][chosen][link_open_class[port][chosen]]--;
            sb_flit_in(port, id, index, head, chosen);
            link_last_sent_id[port] = id;
            if (last) begin
              link_open_id[port][chosen] = 0;
              link_open_count[port]--;
            end else begin
              link_open_index[port][chosen] = index + 1;
            end
            link_send_pointer[port] = (chosen + 1) % NUM_VCS;
          end

          // Delayed credits fall due
          slot = int'(tb_cycle % DELAY_SLOTS);
          if (bfm_in_flight[port] != 0) begin
            for (int v = 0; v < NUM_VCS; v++) begin
              if (link_return_slot[port][slot][v] != 0) begin
                bfm_owed[port][v] += int'(link_return_slot[port][slot][v]);
                bfm_in_flight[port] -= int'(link_return_slot[port][slot][v]);
                link_return_slot[port][slot][v] = 0;
              end
            end
          end

          // Flit from the router output
          // A drained output may send an error tail without a credit; we drop it as no credit,
          // so it takes none and earns none back
          if (tx_valid && bfm_router_holds[port][out_vc] <= 0 && tx_tail && tx_poison &&
              !tx_head && tx_data == '0) begin
            sb_flit_out(port, out_vc, tx_head, tx_tail, tx_poison, tx_data);
          end else if (tx_valid) begin
            if (bfm_router_holds[port][out_vc] <= 0) begin
              sb_error($sformatf("port %0d vc %0d: router sent a flit without a credit", port,
                                 out_vc));
            end
            bfm_router_holds[port][out_vc]--;
            sb_flit_out(port, out_vc, tx_head, tx_tail, tx_poison, tx_data);
            if (bfm_reclaim[port][out_vc] > 0) begin
              bfm_reclaim[port][out_vc]--;
            end else if (bfm_return_mode[port] == RETURN_DELAYED &&
                         bfm_return_delay[port] > 0) begin
              slot = int'((tb_cycle + 32'(bfm_return_delay[port])) % DELAY_SLOTS);
              link_return_slot[port][slot][out_vc]++;
              bfm_in_flight[port]++;
            end else begin
              bfm_owed[port][out_vc]++;
            end
          end

          // Credit grants to the router output
          case (bfm_return_mode[port])
            RETURN_STOPPED: ;
            RETURN_QUARTER: begin
              if (link_quarter_wait[port] > 0) begin
                link_quarter_wait[port]--;
              end else begin
                for (int k = 0; k < NUM_VCS; k++) begin
                  int v;
                  v = (link_grant_pointer[port] + k) % NUM_VCS;
                  if (bfm_owed[port][v] > 0) begin
                    credit_next[v] = 1'b1;
                    link_grant_pointer[port] = (v + 1) % NUM_VCS;
                    link_quarter_wait[port] = 3;
                    break;
                  end
                end
              end
            end
            // A VC with a grant period gets at most one credit per period
            default: begin
              for (int v = 0; v < NUM_VCS; v++) begin
                credit_next[v] = bfm_owed[port][v] > 0 &&
                    (bfm_grant_period[port][v] == 0 ||
                     tb_cycle - link_last_grant[port][v] >= 32'(bfm_grant_period[port][v]));
              end
            end
          endcase
          for (int v = 0; v < NUM_VCS; v++) begin
            if (credit_next[v]) begin
              link_last_grant[port][v] = tb_cycle;
              bfm_owed[port][v]--;
              bfm_router_holds[port][v]++;
            end
          end
          drive.tx_credit = credit_next;
        end
        link_up_q[port] = link_up;
      end

      // Stray flit and credit, sent even while the link is down
      if (bfm_stray_flit_id[port] != 0) begin
        id = bfm_stray_flit_id[port];
        drive.rx_valid = 1'b1;
        drive.rx_head = 1'b1;
        drive.rx_tail = 1'b1;
        drive.rx_poison = 1'b0;
        drive.rx_vc = vc_t'(bfm_stray_flit_vc[port]);
        drive.rx_data = flit_data(id, 0, pkt_header[id], 1'b1);
        drive.flit_drive = 1'b1;
        bfm_stray_flit_id[port] = 0;
      end
      if (bfm_stray_credit[port] != '0) begin
        drive.tx_credit = bfm_stray_credit[port];
        bfm_stray_credit[port] = '0;
      end
      return drive;
    endfunction
  endclass

endpackage
