// Link fault helpers: partner pacing, input counters and the watched-port monitors
`ifndef LINK_FAULT_HELPERS_SVH
`define LINK_FAULT_HELPERS_SVH

// Watched input: every flit on its link goes through the input-check model, and
// every packet the model forwards is compared with what leaves on tx
int watch_port = -1;
klv_tb_errmodel_pkg::klv_errmodel watch_model[NUM_VCS];
klv_tb_errmodel_pkg::klv_err_packet watch_packets[int];
int watch_held[NUM_VCS];
int watch_idle[NUM_VCS];
int watch_since_timeout[NUM_VCS];
bit watch_link_up_q = 1'b0;
int watch_tx_id[NUM_PORTS][NUM_VCS];
klv_tb_errmodel_pkg::err_flit_t watch_tx_flits[NUM_PORTS][NUM_VCS][$];
int watch_errors = 0;
bit watch_trace = 1'b0;

localparam int TimeoutMargin = 8;

function automatic void watch_error(input string message);
  watch_errors++;
  sb_error({"input-check model: ", message});
endfunction

// Start watching a port; the models take the port's current role
function automatic void watch_start(input int port);
  watch_port = port;
  watch_packets.delete();
  for (int v = 0; v < NUM_VCS; v++) begin
    watch_model[v] = new(port, vc_t'(v), port_role_e'(m_role[port]));
    watch_held[v] = bfm_credits_held[port][v];
    watch_idle[v] = 0;
    watch_since_timeout[v] = 1 << 20;
  end
  for (int q = 0; q < NUM_PORTS; q++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      watch_tx_id[q][v] = 0;
      watch_tx_flits[q][v].delete();
    end
  end
  watch_link_up_q = bfm_link_up[port];
  watch_trace = $test$plusargs("WATCH_TRACE");
endfunction

// The role seen by the bad-VC check follows the register
function automatic void watch_role_changed();
  for (int v = 0; v < NUM_VCS; v++) watch_model[v].role = port_role_e'(m_role[watch_port]);
endfunction

function automatic void watch_set_form(input int vc, input klv_tb_errmodel_pkg::tail_form_e form);
  watch_model[vc].next_form = form;
endfunction

function automatic int watch_count(input int reason);
  int total;
  total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += int'(watch_model[v].reason_count[reason]);
  return total;
endfunction

function automatic int watch_flits_received();
  int total;
  total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += int'(watch_model[v].flits_received);
  return total;
endfunction

function automatic int watch_packets_received();
  int total;
  total = 0;
  for (int v = 0; v < NUM_VCS; v++) total += int'(watch_model[v].packets_received);
  return total;
endfunction

// Model counts in IN_COUNTER order
function automatic void watch_counts(output int counts[NUM_REASONS + 2]);
  for (int s = 0; s < NUM_REASONS; s++) counts[s] = watch_count(s);
  counts[CNT_IN_FLITS]   = watch_flits_received();
  counts[CNT_IN_PACKETS] = watch_packets_received();
endfunction

// Input side of the watched link, sampled as the router samples it
function automatic void watch_rx_sample();
  int port;
  int vc;
  bit link_up;
  bit has_credit;
  bit flit_seen;
  logic [FLIT_W-1:0] data;
  klv_tb_errmodel_pkg::err_flit_t flit;
  klv_tb_errmodel_pkg::klv_err_packet opened;
  route_t route;
  reason_e route_reason;

  port = watch_port;
  link_up = rst_n && ready[port] && partner_ready[port];

  // Link down: open packets end, link state restarts from zero
  if (!link_up) begin
    if (watch_link_up_q) begin
      for (int v = 0; v < NUM_VCS; v++) watch_model[v].link_down();
    end else if (rx_credit[port] != '0) begin
      watch_error($sformatf("port %0d granted credits 0x%h while its link was down", port,
                            rx_credit[port]));
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      watch_held[v] = 0;
      watch_idle[v] = 0;
    end
    watch_link_up_q = 1'b0;
    return;
  end

  // Flit, judged against the credits the partner held before this edge
  flit_seen = rx_valid[port];
  vc = int'(rx_vc[port]);
  if (flit_seen) begin
    data = rx_data[port];
    has_credit = watch_held[vc] > 0;
    if (has_credit) begin
      watch_held[vc]--;
    end else if (rx_credit[port][vc]) begin
      watch_error($sformatf("stimulus: uncredited flit on port %0d vc %0d in a grant cycle",
                            port, vc));
    end
    if (m_input_timeout != 0 &&
        ((watch_model[vc].open && watch_idle[vc] >= int'(m_input_timeout) - TimeoutMargin) ||
         watch_since_timeout[vc] < TimeoutMargin)) begin
      watch_error($sformatf("stimulus: flit on port %0d vc %0d too close to the input timeout",
                            port, vc));
    end
    flit = klv_tb_errmodel_pkg::make_flit(rx_head[port], rx_tail[port], rx_poison[port], data);
    route_reason = klv_tb_errmodel_pkg::REASON_NONE;
    route.port = -1;
    route.vc = -1;
    if (rx_head[port]) begin
      route = model_route(header_t'(data[HEADER_W-1:0]), port, vc, m_bank);
      if (route.kind == ROUTE_UNDEFINED) begin
        watch_error($sformatf("stimulus: head on port %0d reads an unwritten group entry",
                              port));
      end else if (route.kind == ROUTE_DROP) begin
        route_reason = reason_e'(route.reason);
      end
    end
    if (watch_trace) begin
      $display("watch %0d: rx vc %0d %s credit %0d held %0d", tb_cycle, vc,
               klv_tb_errmodel_pkg::flit_text(flit), has_credit, watch_held[vc]);
    end
    opened = watch_model[vc].flit(flit, has_credit, route_reason);
    if (opened != null) begin
      opened.out_port = route.port;
      opened.out_vc = route.vc;
      watch_packets[flit_id(data)] = opened;
    end
  end

  // Input timeout, counted while a packet is open and the partner holds a credit
  for (int v = 0; v < NUM_VCS; v++) begin
    if (watch_since_timeout[v] < (1 << 20)) watch_since_timeout[v]++;
    if (flit_seen && v == vc) begin
      watch_idle[v] = 0;
    end else if (watch_model[v].open && watch_held[v] > 0 && m_input_timeout != 0) begin
      watch_idle[v]++;
      if (watch_idle[v] == int'(m_input_timeout)) begin
        watch_model[v].timeout();
        watch_idle[v] = 0;
        watch_since_timeout[v] = 0;
      end
    end else begin
      watch_idle[v] = 0;
    end
    if (rx_credit[port][v]) watch_held[v]++;
  end
  watch_link_up_q = 1'b1;
endfunction

// Output side: packets of the watched input against the model
function automatic void watch_tx_sample();
  int id;
  int vc;
  string difference;
  klv_tb_errmodel_pkg::klv_err_packet packet;

  for (int q = 0; q < NUM_PORTS; q++) begin
    if (!tx_valid[q] || !(rst_n && ready[q] && partner_ready[q])) continue;
    vc = int'(tx_vc[q]);
    if (tx_head[q]) begin
      id = flit_id(tx_data[q]);
      if (watch_packets.exists(id)) begin
        watch_tx_id[q][vc] = id;
        watch_tx_flits[q][vc].delete();
      end else if (id > 0 && id < next_id && pkt_src[id] == watch_port) begin
        watch_error($sformatf("port %0d vc %0d: %s left although the model drops it", q, vc,
                              pkt_text(id)));
        continue;
      end
    end
    if (watch_tx_id[q][vc] == 0) continue;

    watch_tx_flits[q][vc].push_back(klv_tb_errmodel_pkg::make_flit(tx_head[q], tx_tail[q],
                                                                   tx_poison[q], tx_data[q]));
    if (watch_trace) begin
      $display("watch %0d: tx port %0d vc %0d %s", tb_cycle, q, vc,
               klv_tb_errmodel_pkg::flit_text(watch_tx_flits[q][vc][$]));
    end
    if (!tx_tail[q]) continue;

    // Whole packet seen
    id = watch_tx_id[q][vc];
    watch_tx_id[q][vc] = 0;
    packet = watch_packets[id];
    if (packet.ending == klv_tb_errmodel_pkg::END_OPEN) begin
      watch_error($sformatf("port %0d vc %0d: pkt %0d ended while the model still has it open", q,
                            vc, id));
      continue;
    end
    if (packet.out_port != q || packet.out_vc != vc) begin
      watch_error($sformatf("pkt %0d left on port %0d vc %0d, expected port %0d vc %0d", id, q, vc,
                            packet.out_port, packet.out_vc));
    end
    difference = packet.compare(watch_tx_flits[q][vc]);
    if (difference != "") watch_error($sformatf("pkt %0d on port %0d: %s", id, q, difference));
    packet.seen = 1'b1;
  end
endfunction

always @(posedge clk) begin
  if (watch_port >= 0) begin
    watch_rx_sample();
    watch_tx_sample();
  end
end

// Every packet the model has closed must have left; returns the number missing
function automatic int watch_check_delivered(input string label);
  klv_tb_errmodel_pkg::klv_err_packet packet;
  int missing;
  missing = 0;
  for (int v = 0; v < NUM_VCS; v++) begin
    while (watch_model[v].expected.size() != 0) begin
      packet = watch_model[v].expected.pop_front();
      if (!packet.seen) begin
        watch_error($sformatf("%s: vc %0d %s never left", label, v, packet.describe()));
        missing++;
      end
    end
  end
  return missing;
endfunction

// Pin trace of one port, +TRACE_PORT=p: every flit on tx and rx, every credit pulse and
// every change of the link state, with the running flits-sent count of the scoreboard
int trace_port = -1;
bit trace_link_q = 1'b0;

initial begin
  if (!$value$plusargs("TRACE_PORT=%d", trace_port)) trace_port = -1;
end

always @(posedge clk) begin
  int q;
  bit link;
  q = trace_port;
  if (q >= 0 && q < NUM_PORTS) begin
    link = rst_n && ready[q] && partner_ready[q];
    if (link != trace_link_q) begin
      $display("trace %0d: port %0d ready %b partner_ready %b", tb_cycle, q, ready[q],
               partner_ready[q]);
    end
    if (tx_valid[q]) begin
      $display("trace %0d: tx vc %0d h%0d t%0d p%0d id %0d index %0d link %b credit 0x%h sent %0d",
               tb_cycle, tx_vc[q], tx_head[q], tx_tail[q], tx_poison[q], flit_id(tx_data[q]),
               flit_index(tx_data[q]), link, tx_credit[q], flits_out[q]);
    end else if (tx_credit[q] != '0) begin
      $display("trace %0d: tx credit 0x%h link %b", tb_cycle, tx_credit[q], link);
    end
    if (rx_valid[q]) begin
      $display("trace %0d: rx vc %0d h%0d t%0d p%0d id %0d index %0d link %b", tb_cycle, rx_vc[q],
               rx_head[q], rx_tail[q], rx_poison[q], flit_id(rx_data[q]), flit_index(rx_data[q]),
               link);
    end
    trace_link_q = link;
  end
end

// A random port that is not in the list
function automatic int draw_free_port(input int taken[$]);
  int port;
  bit clash;
  int free;
  free = NUM_PORTS;
  for (int q = 0; q < NUM_PORTS; q++) if (q inside {taken}) free--;
  if (free == 0) begin
    max_errors = 1;
    sb_error($sformatf("no free port left, all %0d ports are taken", NUM_PORTS));
    return 0;
  end
  do begin
    port  = rand_range(0, NUM_PORTS - 1);
    clash = 1'b0;
    foreach (taken[i]) if (taken[i] == port) clash = 1'b1;
  end while (clash);
  return port;
endfunction

// Partner pacing. The knobs are written between edges, where the partner never reads them.
task automatic partner_hold(input int port);
  @(negedge clk);
  bfm_inject_rate[port] = 0;
endtask

// Let exactly count flits leave the partner, back to back as far as credits allow
task automatic partner_release(input int port, input int count, input int limit = 4000);
  int sent;
  int waited;
  if (count <= 0) return;
  sent   = 0;
  waited = 0;
  @(negedge clk);
  bfm_inject_rate[port] = 100;
  while (sent < count) begin
    @(negedge clk);
    waited++;
    if (rx_valid[port]) sent++;
    if (sent == count) bfm_inject_rate[port] = 0;
    if (waited > limit) begin
      bfm_inject_rate[port] = 0;
      tb_fail($sformatf("partner %0d sent %0d of %0d flits in %0d cycles", port, sent, count,
                        limit));
      return;
    end
  end
endtask

task automatic partner_wait_credits(input int port, input int vc, input int credits,
                                    input int limit = 4000);
  int waited;
  waited = 0;
  while (bfm_credits_held[port][vc] < credits) begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      tb_fail($sformatf("partner %0d vc %0d holds %0d credits, waited for %0d", port, vc,
                        bfm_credits_held[port][vc], credits));
      return;
    end
  end
endtask

// Release flits one at a time, each on a credit the partner already holds
task automatic partner_release_credited(input int port, input int vc, input int count,
                                        input int gap = 0);
  for (int i = 0; i < count; i++) begin
    partner_wait_credits(port, vc, 1);
    partner_release(port, 1);
    if (gap > 0) tb_wait(gap);
  end
endtask

// The partner holds no credit on the VC and none has arrived for quiet cycles
task automatic partner_wait_dry(input int port, input int vc, input int quiet,
                                input int limit = 4000);
  int calm;
  int waited;
  calm   = 0;
  waited = 0;
  while (calm < quiet) begin
    @(negedge clk);
    waited++;
    if (bfm_credits_held[port][vc] == 0 && !rx_credit[port][vc]) calm++;
    else calm = 0;
    if (waited > limit) begin
      tb_fail($sformatf("partner %0d vc %0d never ran out of credits", port, vc));
      return;
    end
  end
endtask

// Until every queued flit of the partner has gone
task automatic partner_wait_empty(input int port, input int limit = 20000);
  int waited;
  waited = 0;
  while (queued[port] != 0) begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      tb_fail($sformatf("partner %0d still has %0d packets queued", port, queued[port]));
      return;
    end
  end
endtask

// The partner of an output has granted everything it owes
task automatic output_wait_owed(input int port, input int vc, input int limit = 2000);
  int waited;
  waited = 0;
  while (bfm_owed[port][vc] != 0) begin
    @(negedge clk);
    if (++waited > limit) begin
      tb_fail($sformatf("partner of output %0d vc %0d still owes %0d credits", port, vc,
                        bfm_owed[port][vc]));
      return;
    end
  end
endtask

// Input counters of one port, read without the mirror checks
task automatic read_in_counters(input int port, output int counts[NUM_REASONS + 2]);
  logic [31:0] data;
  logic error;
  for (int s = 0; s < NUM_REASONS + 2; s++) begin
    apb_read_raw(16'(REG_IN_COUNTER_BASE + 128 * port + 4 * s), data, error);
    if (error) tb_fail($sformatf("IN_COUNTER port %0d select %0d read with PSLVERR", port, s));
    counts[s] = int'(data);
  end
endtask

function automatic string counter_name(input int select);
  reason_e reason;
  reason = reason_e'(select);
  if (select < NUM_REASONS) return reason.name();
  if (select == CNT_IN_FLITS) return "flits received";
  return "packets received";
endfunction

// After a global reset in mid-traffic every packet that had started may be lost
// anywhere inside the router, not only the ones open on a link
task automatic sb_forget_reset_traffic();
  for (int id = 1; id < next_id; id++) begin
    if (pkt_done[id] || pkt_state[id] == PKT_CREATED || pkt_state[id] == PKT_QUEUED) continue;
    sb_packet_cut(id);
  end
  for (int p = 0; p < NUM_PORTS; p++) sb_out_link_down(p);
endtask

`endif
