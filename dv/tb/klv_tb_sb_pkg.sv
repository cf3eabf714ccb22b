// Packet database, link partner controls and scoreboard checks
package klv_tb_sb_pkg;
  import klv_pkg::*;
  import klv_tb_model_pkg::*;

  localparam int PKT_MAX = 1 << 18;

  // Non-minimal flag and intermediate group of a header
  localparam int ROUTING_STATE_LSB = 50;
  localparam int ROUTING_STATE_W = 1 + GROUP_FIELD_W;
  localparam int QUEUE_DEPTH = 512;
  localparam int DELAY_SLOTS = 512;

  // Expected outcome of a packet
  localparam int EXP_DELIVER = 0;
  localparam int EXP_DROP = 1;
  localparam int EXP_POISON = 2;
  localparam int EXP_ANY = 3;

  // A packet in the router when the port it was queued to went down. Its output was fixed at
  // enqueue, so it is discarded there whole. One whose exits include other ports may have been
  // sent to one of them instead.
  localparam int EXP_DISCARD = 4;
  localparam int EXP_DISCARD_OR_EXIT = 5;

  // Packet state
  localparam int PKT_CREATED = 0;
  localparam int PKT_QUEUED = 1;
  localparam int PKT_SENDING = 2;
  localparam int PKT_SENT = 3;

  // Downstream credit return modes
  localparam int RETURN_IDEAL = 0;
  localparam int RETURN_DELAYED = 1;
  localparam int RETURN_QUARTER = 2;
  localparam int RETURN_STOPPED = 3;

  // Run state
  string test_name = "";
  string seed_name = "";
  int error_count = 0;
  int max_errors = 1;
  int unsigned cycle = 0;

  // Packet database
  int next_id = 1;
  int pkt_src[PKT_MAX];
  int pkt_in_vc[PKT_MAX];
  logic [HEADER_W-1:0] pkt_header[PKT_MAX];
  int pkt_flits[PKT_MAX];
  bit pkt_no_head[PKT_MAX];
  bit pkt_no_tail[PKT_MAX];
  bit pkt_tail_poison[PKT_MAX];
  bit pkt_ignore_credit[PKT_MAX];
  int pkt_poison_index[PKT_MAX];
  int pkt_seq[PKT_MAX];
  int pkt_state[PKT_MAX];
  int pkt_flits_sent[PKT_MAX];
  int pkt_head_cycle[PKT_MAX];
  int pkt_exp_kind[PKT_MAX];
  int pkt_exp_port[PKT_MAX];
  int pkt_exp_vc[PKT_MAX];
  int pkt_alt_port[PKT_MAX];
  int pkt_alt_vc[PKT_MAX];
  bit pkt_bank[PKT_MAX];
  logic [NUM_PORTS-1:0] pkt_legal[PKT_MAX];
  int pkt_role_vc[PKT_MAX][4];
  bit pkt_adaptive[PKT_MAX];
  bit pkt_nonminimal_out[PKT_MAX];
  int pkt_exp_reason[PKT_MAX];
  int pkt_exp_reason_count[PKT_MAX];
  int pkt_exp_flits[PKT_MAX];
  int pkt_down_port[PKT_MAX];
  int pkt_out_end_cycle[PKT_MAX];
  int pkt_out_port[PKT_MAX];
  int pkt_out_vc[PKT_MAX];
  int pkt_flits_out[PKT_MAX];
  int pkt_out_head_cycle[PKT_MAX];
  bit pkt_out_poison[PKT_MAX];
  bit pkt_out_done[PKT_MAX];
  bit pkt_done[PKT_MAX];
  int outstanding = 0;

  // Injection queues, one per port, VC and service class
  int queue_id[NUM_PORTS][NUM_VCS][NUM_SCLASSES][QUEUE_DEPTH];
  int queue_rd[NUM_PORTS][NUM_VCS][NUM_SCLASSES];
  int queue_wr[NUM_PORTS][NUM_VCS][NUM_SCLASSES];
  int queue_count[NUM_PORTS][NUM_VCS];
  int queued[NUM_PORTS];
  int vc_seq[NUM_PORTS][NUM_VCS];

  // Link partner controls
  bit bfm_partner_ready[NUM_PORTS];
  int bfm_inject_rate[NUM_PORTS];
  bit bfm_interleave[NUM_PORTS];
  int bfm_return_mode[NUM_PORTS];
  int bfm_return_delay[NUM_PORTS];
  int bfm_allotment[NUM_PORTS][NUM_VCS];
  int bfm_grant_period[NUM_PORTS][NUM_VCS];
  bit bfm_check_grant_limit = 1'b1;

  // One-shot stimulus that a partner drives on its next edge whatever its link state, for
  // stale flits and credits around a port reset; the test keeps the books for it
  int bfm_stray_flit_id[NUM_PORTS];
  int bfm_stray_flit_vc[NUM_PORTS];
  logic [NUM_VCS-1:0] bfm_stray_credit[NUM_PORTS];

  // Link partner state seen by checks
  bit bfm_link_up[NUM_PORTS];
  int bfm_credits_held[NUM_PORTS][NUM_VCS];
  int bfm_router_holds[NUM_PORTS][NUM_VCS];
  int bfm_owed[NUM_PORTS][NUM_VCS];
  int bfm_in_flight[NUM_PORTS];
  int bfm_reclaim[NUM_PORTS][NUM_VCS];
  int bfm_grants_since_cfg[NUM_PORTS][NUM_VCS];

  // Output monitor state
  int open_out_id[NUM_PORTS][NUM_VCS];
  int last_id[NUM_PORTS][NUM_VCS][NUM_SCLASSES][NUM_PORTS][NUM_VCS];
  bit order_per_class = 1'b1;

  // Flit and packet counts since the last global reset
  int flits_in[NUM_PORTS];
  int flits_out[NUM_PORTS];
  int packets_out[NUM_PORTS];
  int flits_out_vc[NUM_PORTS][NUM_VCS];
  int exp_in_count[NUM_PORTS][NUM_REASONS + 2];
  bit skip_in_count[NUM_PORTS][NUM_REASONS + 2];
  int exp_out_discard[NUM_PORTS];
  bit skip_out_count[NUM_PORTS];
  int nonminimal_out[NUM_PORTS];

  // Latency record
  int latency_max = 0;
  int latency_sum = 0;
  int latency_count = 0;
  int latency_worst_id = 0;

  // Head waits from the input-queue front, taken by the age probe while age_wait_on is set
  bit age_wait_on = 1'b0;
  int age_wait_threshold = 0;
  int age_wait_heads = 0;
  int age_wait_max = 0;
  int age_wait_max_id = 0;
  longint age_wait_sum = 0;
  int age_wait_reached = 0;
  int age_head_wait[int];

  // Reporting
  // A fatal end skips the coverage write of a normal finish, so the coverage
  // build writes its points before it stops
  function automatic void coverage_write();
`ifdef KLV_COVERAGE
    $c("Verilated::threadContextp()->coveragep()->write();");
`endif
  endfunction

  function automatic void sb_error(string message);
    error_count++;
    if (error_count <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    if (error_count >= max_errors) begin
      $display("TEST %s SEED %s FAIL %s", test_name, seed_name, message);
      coverage_write();
      $fatal(1, "test failed");
    end
  endfunction

  // Link partner defaults, also what a global reset leaves
  function automatic void bfm_defaults();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bfm_partner_ready[p] = 1'b1;
      bfm_inject_rate[p] = 100;
      bfm_interleave[p] = 1'b1;
      bfm_return_mode[p] = RETURN_IDEAL;
      bfm_return_delay[p] = 1;
      bfm_stray_flit_id[p] = 0;
      bfm_stray_flit_vc[p] = 0;
      bfm_stray_credit[p] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        bfm_allotment[p][v] = DS_ALLOTMENT_RESET;
        bfm_grant_period[p][v] = 0;
      end
    end
  endfunction

  // New downstream allotment on a live link; a cut is taken back from returning credits
  function automatic void bfm_set_allotment(int port, int vc, int credits);
    int change;
    change = credits - bfm_allotment[port][vc];
    bfm_allotment[port][vc] = credits;
    if (!bfm_link_up[port]) return;
    if (change >= 0) begin
      bfm_owed[port][vc] += change;
    end else if (bfm_owed[port][vc] >= -change) begin
      bfm_owed[port][vc] += change;
    end else begin
      bfm_reclaim[port][vc] += -change - bfm_owed[port][vc];
      bfm_owed[port][vc] = 0;
    end
  endfunction

  // Counts that a global reset clears
  function automatic void sb_clear_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      flits_in[p] = 0;
      flits_out[p] = 0;
      packets_out[p] = 0;
      exp_out_discard[p] = 0;
      skip_out_count[p] = 1'b0;
      nonminimal_out[p] = 0;
      for (int v = 0; v < NUM_VCS; v++) flits_out_vc[p][v] = 0;
      for (int s = 0; s < NUM_REASONS + 2; s++) begin
        exp_in_count[p][s] = 0;
        skip_in_count[p][s] = 1'b0;
      end
    end
  endfunction

  // Heads that leave from now on are measured; reached counts those that waited the
  // threshold or longer
  function automatic void age_wait_start(int threshold);
    age_wait_threshold = threshold;
    age_wait_heads = 0;
    age_wait_max = 0;
    age_wait_max_id = 0;
    age_wait_sum = 0;
    age_wait_reached = 0;
    age_head_wait.delete();
    age_wait_on = 1'b1;
  endfunction

  function automatic void age_wait_record(int id, int waited);
    if (!age_wait_on) return;
    age_wait_heads++;
    age_wait_sum += waited;
    age_head_wait[id] = waited;
    if (waited > age_wait_max) begin
      age_wait_max = waited;
      age_wait_max_id = id;
    end
    if (age_wait_threshold > 0 && waited >= age_wait_threshold) age_wait_reached++;
  endfunction

  function automatic void sb_init();
    next_id = 1;
    outstanding = 0;
    error_count = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      queued[p] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_SCLASSES; c++) begin
          queue_rd[p][v][c] = 0;
          queue_wr[p][v][c] = 0;
        end
        queue_count[p][v] = 0;
        vc_seq[p][v] = 0;
        open_out_id[p][v] = 0;
        for (int c = 0; c < NUM_SCLASSES; c++) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            for (int w = 0; w < NUM_VCS; w++) last_id[p][v][c][q][w] = 0;
          end
        end
      end
    end
    bfm_defaults();
    sb_clear_counts();
  endfunction

  // Bodies of the heavy functions; class methods are compiled once, not inlined per call
  class sb_core;

    // Expected counter events of a packet, at its input
    static function void count_expected(int id, int sign = 1);
      int port;
      port = pkt_src[id];
      if (pkt_exp_kind[id] == EXP_ANY) return;
      if (pkt_exp_reason[id] >= 0) begin
        exp_in_count[port][pkt_exp_reason[id]] += sign * pkt_exp_reason_count[id];
      end
      if (!pkt_no_head[id] && pkt_exp_kind[id] != EXP_DROP) begin
        exp_in_count[port][CNT_IN_PACKETS] += sign;
      end
    endfunction

    // Expectation of a new packet from the model and its framing
    static function void expect_from_model(int id);
      route_t route;
      header_t header;
      int length;
      header = header_t'(pkt_header[id]);
      length = int'(header.length);
      route = model_head(header, pkt_src[id], pkt_in_vc[id], m_bank);
      pkt_exp_port[id] = route.port;
      pkt_exp_vc[id] = route.vc;
      pkt_bank[id] = m_bank;
      pkt_legal[id] = route.legal;
      pkt_role_vc[id] = route.role_vc;
      pkt_adaptive[id] = route.adaptive;
      pkt_alt_port[id] = -1;
      pkt_alt_vc[id] = -1;
      pkt_exp_reason[id] = -1;
      pkt_exp_reason_count[id] = 1;
      pkt_exp_flits[id] = pkt_flits[id];
      pkt_down_port[id] = -1;
      if (pkt_no_head[id]) begin
        pkt_exp_kind[id] = EXP_DROP;
        pkt_exp_reason[id] = REASON_ORPHAN_FLIT;
        pkt_exp_reason_count[id] = pkt_flits[id];
      end else if (route.kind == ROUTE_UNDEFINED) begin
        pkt_exp_kind[id] = EXP_ANY;
      end else if (route.kind == ROUTE_DROP) begin
        pkt_exp_kind[id] = EXP_DROP;
        pkt_exp_reason[id] = route.reason;
      end else if (pkt_no_tail[id] && pkt_flits[id] < length) begin
        pkt_exp_kind[id] = EXP_POISON;
        pkt_exp_reason[id] = REASON_HEAD_IN_PACKET;
        pkt_exp_flits[id] = -1;
      end else if (pkt_flits[id] > length || (pkt_no_tail[id] && pkt_flits[id] == length)) begin
        pkt_exp_kind[id] = EXP_POISON;
        pkt_exp_reason[id] = REASON_LONG_PACKET;
        pkt_exp_flits[id] = length;
      end else if (pkt_flits[id] < length) begin
        pkt_exp_kind[id] = EXP_POISON;
        pkt_exp_reason[id] = REASON_SHORT_PACKET;
      end else if (pkt_tail_poison[id]) begin
        pkt_exp_kind[id] = EXP_POISON;
        pkt_exp_reason[id] = REASON_POISON_IN;
      end else begin
        pkt_exp_kind[id] = EXP_DELIVER;
      end
    endfunction

    // New packet; the expectation follows the model with the active bank
    static function int sb_new_packet(int port, int vc, logic [HEADER_W-1:0] header,
                                         int num_flits);
      int id;
      if (next_id >= PKT_MAX) begin
        sb_error("packet database full");
        return 0;
      end
      id = next_id++;
      pkt_src[id] = port;
      pkt_in_vc[id] = vc;
      pkt_header[id] = header;
      pkt_flits[id] = (num_flits > 0) ? num_flits : int'(header[45:40]);
      if (pkt_flits[id] <= 0) begin
        sb_error($sformatf("packet %0d from port %0d has no flit to send", id, port));
      end
      pkt_no_head[id] = 1'b0;
      pkt_no_tail[id] = 1'b0;
      pkt_tail_poison[id] = 1'b0;
      pkt_ignore_credit[id] = 1'b0;
      pkt_poison_index[id] = -1;
      pkt_state[id] = PKT_CREATED;
      pkt_flits_sent[id] = 0;
      pkt_head_cycle[id] = -1;
      pkt_out_port[id] = -1;
      pkt_out_vc[id] = -1;
      pkt_flits_out[id] = 0;
      pkt_out_head_cycle[id] = -1;
      pkt_out_end_cycle[id] = -1;
      pkt_out_poison[id] = 1'b0;
      pkt_out_done[id] = 1'b0;
      pkt_done[id] = 1'b0;
      pkt_nonminimal_out[id] = 1'b0;
      pkt_seq[id] = -1;
      expect_from_model(id);
      return id;
    endfunction

    // Hooks of the link partner, input side
    static function void sb_flit_in(int port, int id, int index, bit head, int vc);
      flits_in[port]++;
      if (head) begin
        pkt_head_cycle[id] = int'(cycle) + 1;
        pkt_state[id] = PKT_SENDING;
      end
      if (index == 0 && !head) pkt_state[id] = PKT_SENDING;
      pkt_flits_sent[id] = index + 1;
      if (index + 1 == pkt_flits[id]) begin
        pkt_state[id] = PKT_SENT;
        if (pkt_exp_kind[id] inside {EXP_DROP, EXP_ANY, EXP_DISCARD, EXP_DISCARD_OR_EXIT}) begin
          packet_finished(id);
        end else if (pkt_out_done[id]) begin
          packet_finished(id);
        end
      end
    endfunction

    // Hooks of the link partner, output side. A head may carry the routing state that the
    // adaptive decision rewrites, which is checked apart.
    static function bit pattern_ok(logic [FLIT_W-1:0] data, int id, int index, bit head);
      logic [FLIT_W-1:0] expected;
      expected = flit_data(id, index, pkt_header[id], head);
      if (head) expected[ROUTING_STATE_LSB+:ROUTING_STATE_W] = data[ROUTING_STATE_LSB+:ROUTING_STATE_W];
      return data == expected;
    endfunction

    static function bit head_rewritten(int id, logic [FLIT_W-1:0] data);
      if (pkt_no_head[id]) return 1'b0;
      return data[ROUTING_STATE_LSB+:ROUTING_STATE_W] !=
          pkt_header[id][ROUTING_STATE_LSB+:ROUTING_STATE_W];
    endfunction

    static function string pkt_text(int id);
      header_t header;
      header = header_t'(pkt_header[id]);
      return $sformatf({"pkt %0d (in %0d vc %0d seq %0d, dst 0x%05h, sclass %0d, len %0d, ",
                        "flits %0d, expected %0d port %0d vc %0d)"},
                       id, pkt_src[id], pkt_in_vc[id], pkt_seq[id], header.dst, header.sclass,
                       header.length, pkt_flits[id], pkt_exp_kind[id], pkt_exp_port[id],
                       pkt_exp_vc[id]);
    endfunction

    static function void out_packet_end(int port, int vc, int id, bit poison);
      open_out_id[port][vc] = 0;
      pkt_out_done[id] = 1'b1;
      pkt_out_poison[id] = poison;
      pkt_out_end_cycle[id] = int'(cycle);
      case (pkt_exp_kind[id])
        EXP_DELIVER, EXP_DISCARD_OR_EXIT: begin
          if (poison != pkt_tail_poison[id]) begin
            sb_error($sformatf("port %0d vc %0d: unexpected poison %0d on tail of %s", port, vc,
                               poison, pkt_text(id)));
          end
          if (pkt_flits_out[id] != pkt_flits[id]) begin
            sb_error($sformatf("port %0d vc %0d: %0d flits out of %s", port, vc,
                               pkt_flits_out[id], pkt_text(id)));
          end
        end
        EXP_POISON: begin
          if (!poison) begin
            sb_error($sformatf("port %0d vc %0d: tail without poison on %s", port, vc,
                               pkt_text(id)));
          end
          if (pkt_exp_flits[id] >= 0 && pkt_flits_out[id] != pkt_exp_flits[id]) begin
            sb_error($sformatf("port %0d vc %0d: %0d flits out, %0d expected, of %s", port, vc,
                               pkt_flits_out[id], pkt_exp_flits[id], pkt_text(id)));
          end
        end
        default: ;
      endcase
      if (pkt_state[id] == PKT_SENT) packet_finished(id);
    endfunction

    static function void sb_flit_out(int port, int vc, bit head, bit tail, bit poison,
                                        logic [FLIT_W-1:0] data);
      int id;
      int index;
      int open_id;
      int sclass;
      int previous;
      bit error_tail;
      flits_out[port]++;
      flits_out_vc[port][vc]++;
      open_id = open_out_id[port][vc];
      error_tail = tail && poison && !head && data == '0;
      id = error_tail ? open_id : flit_id(data);
      index = flit_index(data);

      // Ownership of the link VC
      if (head) begin
        packets_out[port]++;
        if (open_id != 0) begin
          sb_error($sformatf("port %0d vc %0d: head of pkt %0d while %s owns the VC", port, vc,
                             id, pkt_text(open_id)));
          return;
        end
      end else if (open_id == 0) begin
        sb_error($sformatf("port %0d vc %0d: body flit with no open packet (id %0d index %0d)",
                           port, vc, id, index));
        return;
      end else if (id != open_id) begin
        sb_error($sformatf("port %0d vc %0d: flit of pkt %0d inside %s", port, vc, id,
                           pkt_text(open_id)));
        return;
      end
      if (id <= 0 || id >= next_id) begin
        sb_error($sformatf("port %0d vc %0d: flit with unknown packet id %0d", port, vc, id));
        return;
      end
      if (error_tail) begin
        if (pkt_exp_kind[id] == EXP_DELIVER) begin
          sb_error($sformatf("port %0d vc %0d: error tail on %s", port, vc, pkt_text(id)));
        end
        out_packet_end(port, vc, id, 1'b1);
        return;
      end

      // Route, order and integrity
      if (head) begin
        if (pkt_out_port[id] >= 0) begin
          sb_error($sformatf("port %0d vc %0d: second copy of %s", port, vc, pkt_text(id)));
          return;
        end
        if (pkt_exp_kind[id] == EXP_DROP) begin
          sb_error($sformatf("port %0d vc %0d: dropped packet delivered, %s reason %0d", port, vc,
                             pkt_text(id), pkt_exp_reason[id]));
          return;
        end
        if (pkt_exp_kind[id] == EXP_DISCARD || pkt_down_port[id] == port) begin
          sb_error($sformatf("port %0d vc %0d: %s was queued to port %0d when it went down", port,
                             vc, pkt_text(id), pkt_down_port[id]));
          return;
        end
        if (head_rewritten(id, data)) begin
          string problem;
          problem = model_nonminimal_exit(header_t'(pkt_header[id]), pkt_src[id], pkt_in_vc[id],
                                          pkt_bank[id], int'(flit_header(data).inter_group),
                                          port, vc);
          if (pkt_exp_kind[id] != EXP_ANY && !pkt_adaptive[id]) begin
            problem = "it may not leave the minimal path";
          end else if (!flit_header(data).nonminimal) begin
            problem = "header rewritten without the non-minimal bit";
          end
          // The packet is still tracked after a bad exit, so that one fault gives one error
          if (problem != "") begin
            sb_error($sformatf("port %0d vc %0d: non-minimal exit via group %0d of %s: %s", port,
                               vc, flit_header(data).inter_group, pkt_text(id), problem));
          end
          pkt_nonminimal_out[id] = 1'b1;
          nonminimal_out[pkt_src[id]]++;
        end else if (pkt_exp_kind[id] != EXP_ANY &&
                     !((port == pkt_exp_port[id] && vc == pkt_exp_vc[id]) ||
                       (port == pkt_alt_port[id] && vc == pkt_alt_vc[id]) ||
                       (pkt_legal[id][port] && vc == pkt_role_vc[id][int'(m_role[port])]))) begin
          sb_error($sformatf("port %0d vc %0d: misrouted %s", port, vc, pkt_text(id)));
          return;
        end
        // Arrival order per input, VC, output and output VC, and per class if relaxed
        sclass = order_per_class ? int'(pkt_header[id][48:47]) : 0;
        previous = last_id[pkt_src[id]][pkt_in_vc[id]][sclass][port][vc];
        if (previous != 0 && pkt_seq[id] <= pkt_seq[previous]) begin
          sb_error($sformatf("port %0d vc %0d: %s out of order after %s", port, vc,
                             pkt_text(id), pkt_text(previous)));
        end
        last_id[pkt_src[id]][pkt_in_vc[id]][sclass][port][vc] = id;
        pkt_out_port[id] = port;
        pkt_out_vc[id] = vc;
        pkt_out_head_cycle[id] = int'(cycle);
        if (pkt_head_cycle[id] >= 0) begin
          int latency;
          latency = int'(cycle) - pkt_head_cycle[id];
          latency_sum += latency;
          latency_count++;
          if (latency > latency_max) begin
            latency_max = latency;
            latency_worst_id = id;
          end
        end
        open_out_id[port][vc] = id;
      end
      if (index != pkt_flits_out[id]) begin
        sb_error($sformatf("port %0d vc %0d: flit index %0d, %0d expected, of %s", port, vc, index,
                           pkt_flits_out[id], pkt_text(id)));
        return;
      end
      if (!pattern_ok(data, id, index, head && !pkt_no_head[id])) begin
        sb_error($sformatf("port %0d vc %0d: corrupt data in flit %0d of %s", port, vc, index,
                           pkt_text(id)));
        return;
      end
      if (!tail && poison != (index == pkt_poison_index[id])) begin
        sb_error($sformatf("port %0d vc %0d: poison %0d on non-tail flit %0d of %s", port, vc,
                           poison, index, pkt_text(id)));
      end
      pkt_flits_out[id]++;
      if (tail) out_packet_end(port, vc, id, poison);
    endfunction
  endclass

  // Expected counter events of a packet, at its input
  function automatic void count_expected(int id, int sign = 1);
    sb_core::count_expected(id, sign);
  endfunction

  // Expectation of a new packet from the model and its framing
  function automatic void expect_from_model(int id);
    sb_core::expect_from_model(id);
  endfunction

  // New packet; the expectation follows the model with the active bank
  function automatic int sb_new_packet(int port, int vc, logic [HEADER_W-1:0] header,
                                       int num_flits);
    return sb_core::sb_new_packet(port, vc, header, num_flits);
  endfunction

  function automatic bit sb_queue_full(int port, int vc);
    return queue_count[port][vc] >= QUEUE_DEPTH;
  endfunction

  // Queue a packet at its port, behind the packets of its VC and service class; the caller
  // checks for room first
  function automatic void sb_queue_packet(int id);
    int port;
    int vc;
    int sclass;
    port = pkt_src[id];
    vc = pkt_in_vc[id];
    sclass = int'(pkt_header[id][48:47]);
    if (sb_queue_full(port, vc)) begin
      sb_error($sformatf("injection queue full at port %0d vc %0d", port, vc));
      return;
    end
    queue_id[port][vc][sclass][queue_wr[port][vc][sclass] % QUEUE_DEPTH] = id;
    queue_wr[port][vc][sclass]++;
    queue_count[port][vc]++;
    queued[port]++;
    pkt_seq[id] = vc_seq[port][vc]++;
    pkt_state[id] = PKT_QUEUED;
    count_expected(id);
    outstanding++;
  endfunction

  function automatic int sb_queue_front(int port, int vc, int sclass);
    if (queue_wr[port][vc][sclass] == queue_rd[port][vc][sclass]) return 0;
    return queue_id[port][vc][sclass][queue_rd[port][vc][sclass] % QUEUE_DEPTH];
  endfunction

  function automatic void sb_queue_pop(int port, int vc, int sclass);
    queue_rd[port][vc][sclass]++;
    queue_count[port][vc]--;
    queued[port]--;
  endfunction

  // Take back every packet of a port that its partner has not started, as if never queued
  function automatic void sb_withdraw_queued(int port);
    int id;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_SCLASSES; c++) begin
        while (queue_wr[port][v][c] != queue_rd[port][v][c]) begin
          queue_wr[port][v][c]--;
          id = queue_id[port][v][c][queue_wr[port][v][c] % QUEUE_DEPTH];
          count_expected(id, -1);
          pkt_state[id] = PKT_CREATED;
          queue_count[port][v]--;
          queued[port]--;
          outstanding--;
        end
      end
    end
  endfunction

  function automatic void packet_finished(int id);
    if (pkt_done[id]) return;
    pkt_done[id] = 1'b1;
    outstanding--;
  endfunction

  // Hooks of the link partner, input side
  function automatic void sb_flit_in(int port, int id, int index, bit head, int vc);
    sb_core::sb_flit_in(port, id, index, head, vc);
  endfunction

  // The partner abandoned an open packet when the link went down
  function automatic void sb_packet_cut(int id);
    pkt_state[id] = PKT_SENT;
    pkt_exp_kind[id] = EXP_ANY;
    if (!pkt_out_done[id]) packet_finished(id);
  endfunction

  // Hooks of the link partner, output side
  function automatic bit pattern_ok(logic [FLIT_W-1:0] data, int id, int index, bit head);
    return sb_core::pattern_ok(data, id, index, head);
  endfunction

  function automatic string pkt_text(int id);
    return sb_core::pkt_text(id);
  endfunction

  function automatic void out_packet_end(int port, int vc, int id, bit poison);
    sb_core::out_packet_end(port, vc, id, poison);
  endfunction

  function automatic void sb_flit_out(int port, int vc, bit head, bit tail, bit poison,
                                      logic [FLIT_W-1:0] data);
    sb_core::sb_flit_out(port, vc, head, tail, poison, data);
  endfunction

  // The output link went down with packets open on it
  function automatic void sb_out_link_down(int port);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (open_out_id[port][v] != 0) begin
        int id;
        id = open_out_id[port][v];
        open_out_id[port][v] = 0;
        pkt_out_done[id] = 1'b1;
        if (pkt_exp_kind[id] != EXP_ANY) pkt_exp_kind[id] = EXP_ANY;
        packet_finished(id);
      end
    end
  endfunction

  // Ports a packet in the router may leave on, and the only one it may leave on
  function automatic bit sb_may_exit(int id, int port);
    if (pkt_exp_port[id] == port || pkt_alt_port[id] == port || pkt_legal[id][port]) return 1'b1;
    return pkt_adaptive[id] && (m_role[port] == 2'(ROLE_LOCAL) || m_role[port] == 2'(ROLE_GLOBAL));
  endfunction

  function automatic bit sb_only_exit(int id, int port);
    logic [NUM_PORTS-1:0] one;
    one = '0;
    one[port] = 1'b1;
    if (pkt_adaptive[id] || (pkt_alt_port[id] >= 0 && pkt_alt_port[id] != port)) return 1'b0;
    return pkt_exp_port[id] == port && (pkt_legal[id] == one || pkt_legal[id] == '0);
  endfunction

  // Output VC a packet would have taken on a port, minimal or through an intermediate group
  function automatic int sb_exit_vc(int id, int port);
    if (pkt_exp_port[id] == port && pkt_exp_vc[id] >= 0) return pkt_exp_vc[id];
    if (pkt_legal[id][port]) return pkt_role_vc[id][int'(m_role[port])];
    return model_nonminimal_vc(header_t'(pkt_header[id]), pkt_src[id], port);
  endfunction

  // A port went down, by a death or a port reset, at some cycle from since on. Packets whose
  // head is in the router and that may leave on it take the discard outcomes above, and a
  // packet open on its wire ends with a poisoned tail. Call once the port reads as down; heads
  // looked up after that are the model's.
  function automatic void sb_port_down(int port, int since);
    int kind;
    for (int id = 1; id < next_id; id++) begin
      kind = pkt_exp_kind[id];
      if (pkt_state[id] < PKT_SENDING || pkt_head_cycle[id] < 0 || pkt_no_head[id]) continue;
      if (!(kind inside {EXP_DELIVER, EXP_POISON, EXP_DISCARD_OR_EXIT})) continue;
      if (pkt_out_port[id] >= 0) begin
        if (pkt_out_port[id] == port &&
            (!pkt_out_done[id] || (pkt_out_poison[id] && pkt_out_end_cycle[id] >= since))) begin
          pkt_exp_kind[id] = EXP_POISON;
          pkt_exp_flits[id] = -1;
          pkt_down_port[id] = port;
        end
        continue;
      end
      if (pkt_down_port[id] >= 0 || !sb_may_exit(id, port)) continue;
      pkt_down_port[id] = port;
      pkt_exp_kind[id] = sb_only_exit(id, port) ? EXP_DISCARD : EXP_DISCARD_OR_EXIT;
      if (pkt_state[id] == PKT_SENT) packet_finished(id);
    end
  endfunction

  // Flits of one output VC that the outcomes of sb_port_down discard at the port. Call once
  // the router is drained.
  function automatic int sb_down_discards(int port, int vc);
    int total;
    total = 0;
    for (int id = 1; id < next_id; id++) begin
      if (pkt_down_port[id] != port) continue;
      if (pkt_out_port[id] == port) begin
        if (pkt_out_vc[id] == vc) total += pkt_flits_sent[id] - pkt_flits_out[id];
      end else if (pkt_out_port[id] < 0 && sb_exit_vc(id, port) == vc) begin
        total += pkt_flits_sent[id];
      end
    end
    return total;
  endfunction

  // Counts of packets still queued, after a global reset cleared the counts
  function automatic void sb_recount_queued();
    for (int id = 1; id < next_id; id++) begin
      if (pkt_state[id] == PKT_QUEUED) count_expected(id);
    end
  endfunction

  // Queued packets take the expectation of the configuration now in the mirror
  function automatic void sb_reexpect_queued();
    for (int id = 1; id < next_id; id++) begin
      if (pkt_state[id] == PKT_QUEUED) begin
        count_expected(id, -1);
        expect_from_model(id);
        count_expected(id);
      end
    end
  endfunction

  // Expectations set by tests
  function automatic void sb_expect_deliver(int id, int port, int vc);
    pkt_exp_kind[id] = EXP_DELIVER;
    pkt_exp_port[id] = port;
    pkt_exp_vc[id] = vc;
    pkt_exp_reason[id] = -1;
  endfunction

  function automatic void sb_expect_drop(int id, int reason, int count);
    pkt_exp_kind[id] = EXP_DROP;
    pkt_exp_reason[id] = reason;
    pkt_exp_reason_count[id] = count;
  endfunction

  function automatic void sb_expect_poison(int id, int reason, int out_flits);
    pkt_exp_kind[id] = EXP_POISON;
    pkt_exp_reason[id] = reason;
    pkt_exp_reason_count[id] = 1;
    pkt_exp_flits[id] = out_flits;
  endfunction

  function automatic void sb_expect_any(int id);
    pkt_exp_kind[id] = EXP_ANY;
    pkt_exp_reason[id] = -1;
  endfunction

  function automatic void sb_expect_alternative(int id, int port, int vc);
    pkt_alt_port[id] = port;
    pkt_alt_vc[id] = vc;
  endfunction

endpackage
