// Whole-path head waits on every output, and directed flows for the age tests
`ifndef AGE_PATH_HELPERS_SVH
`define AGE_PATH_HELPERS_SVH
`include "hotspot_helpers.svh"

// A few packets queued per flow keep a sender backlogged
localparam int AgeFlowQueued = 2;

// Head waits, measured as the interface specification's "Wait and escalation" says: from the
// later of the head's arrival on rx and the departure on tx of the previous tail of its input
// queue (input, arrival VC and class) to the head's departure on tx
bit age_measure = 1'b0;
int age_tail_out[NUM_PORTS][NUM_VCS][NUM_SCLASSES];
int age_head_wait[int];
int age_tail_cycle[int];
int age_wait_max;
int age_wait_max_id;
int age_heads;

always @(posedge clk) begin
  int id;
  int source;
  int vc;
  int sclass;
  int start;
  int waited;
  if (age_measure) begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (!tx_valid[q]) continue;
      id = flit_id(tx_data[q]);
      if (id <= 0 || id >= next_id) continue;
      source = pkt_src[id];
      vc = pkt_in_vc[id];
      sclass = int'(pkt_header[id][48:47]);
      if (tx_head[q] && pkt_head_cycle[id] >= 0) begin
        start = pkt_head_cycle[id];
        if (age_tail_out[source][vc][sclass] > start) start = age_tail_out[source][vc][sclass];
        waited = int'(tb_cycle) - start;
        age_head_wait[id] = waited;
        age_heads++;
        if (waited > age_wait_max) begin
          age_wait_max = waited;
          age_wait_max_id = id;
        end
      end
      if (tx_tail[q]) begin
        age_tail_out[source][vc][sclass] = int'(tb_cycle);
        age_tail_cycle[id] = int'(tb_cycle);
      end
    end
  end
end

function automatic void age_measure_start();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_SCLASSES; c++) age_tail_out[p][v][c] = -1;
    end
  end
  age_head_wait.delete();
  age_tail_cycle.delete();
  age_wait_max = 0;
  age_wait_max_id = 0;
  age_heads = 0;
  age_measure = 1'b1;
endfunction

// Background flows, each kept backlogged by the refill loop
int age_flow_port[$];
int age_flow_vc[$];
int age_flow_class[$];
int age_flow_dst[$];
bit age_flow_stop = 1'b1;

// One 33-flit packet to a terminal output, checked against the model
function automatic int age_packet(input int port, input int vc, input int sclass, input int dst);
  logic [HEADER_W-1:0] header;
  int id;
  header = hdr_make(terminal_address(dst), terminal_address(port), MAX_PKT_LEN, vc / NUM_LEVELS,
                    sclass);
  id = pkt_create(port, vc, header);
  if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != dst || pkt_exp_vc[id] != vc) begin
    max_errors = 1;
    sb_error($sformatf("model does not deliver %s to port %0d vc %0d", pkt_text(id), dst, vc));
  end
  return id;
endfunction

function automatic void age_flow_add(input int port, input int vc, input int sclass,
                                     input int dst);
  age_flow_port.push_back(port);
  age_flow_vc.push_back(vc);
  age_flow_class.push_back(sclass);
  age_flow_dst.push_back(dst);
endfunction

task automatic age_refill();
  int port;
  int vc;
  int sclass;
  while (!age_flow_stop) begin
    foreach (age_flow_port[f]) begin
      port = age_flow_port[f];
      vc = age_flow_vc[f];
      sclass = age_flow_class[f];
      while (queue_wr[port][vc][sclass] - queue_rd[port][vc][sclass] < AgeFlowQueued) begin
        sb_queue_packet(age_packet(port, vc, sclass, age_flow_dst[f]));
      end
    end
    tb_wait(8);
  end
endtask

task automatic age_flows_start();
  age_flow_stop = 1'b0;
  fork
    age_refill();
  join_none
  tb_wait(1);
endtask

// Stop the flows and take back what their partners have not started
task automatic age_flows_stop();
  age_flow_stop = 1'b1;
  tb_wait(9);
  foreach (age_flow_port[f]) sb_withdraw_queued(age_flow_port[f]);
  age_flow_port.delete();
  age_flow_vc.delete();
  age_flow_class.delete();
  age_flow_dst.delete();
endtask

// A port that is not taken and whose row is not excluded
function automatic int age_draw(input int taken[$], input int rows_out[$]);
  int port;
  bit clash;
  int free;
  free = 0;
  for (int q = 0; q < NUM_PORTS; q++) begin
    if (!(q inside {taken}) && !((q / TILE_COLS) inside {rows_out})) free++;
  end
  if (free == 0) begin
    max_errors = 1;
    sb_error($sformatf("no port left outside the %0d ports and %0d rows taken", taken.size(),
                      rows_out.size()));
    return 0;
  end
  do begin
    port = rand_range(0, NUM_PORTS - 1);
    clash = 1'b0;
    foreach (taken[i]) if (taken[i] == port) clash = 1'b1;
    foreach (rows_out[i]) if (rows_out[i] == port / TILE_COLS) clash = 1'b1;
  end while (clash);
  return port;
endfunction

// Senders are local ports, which take every arrival level, so one input can use several VCs
// toward a terminal output; the terminal exit keeps the arrival level
task automatic age_fabric(input int senders[$]);
  cfg_terminal_fabric();
  foreach (senders[i]) m_role[senders[i]] = 2'(ROLE_LOCAL);
  cfg_roles_write();
  reg_write(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_MIN));
  reg_expect(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_MIN));
endtask

// Wait until a packet's head has left on tx, or fail
task automatic age_wait_head_out(input int id, input int limit, input string what);
  int waited;
  waited = 0;
  while (pkt_out_head_cycle[id] < 0) begin
    @(posedge clk);
    if (++waited > limit) begin
      tb_fail($sformatf("%s: head of %s not out after %0d cycles", what, pkt_text(id), limit));
      return;
    end
  end
endtask

task automatic age_wait_flits_out(input int id, input int flits, input int limit,
                                  input string what);
  int waited;
  waited = 0;
  while (pkt_flits_out[id] < flits) begin
    @(posedge clk);
    if (++waited > limit) begin
      tb_fail($sformatf("%s: %0d flits of %s out after %0d cycles, %0d awaited", what,
                        pkt_flits_out[id], pkt_text(id), limit, flits));
      return;
    end
  end
endtask

// Longest head wait of the run against the threshold plus 64 cycles
task automatic age_check(input string name);
  int limit;
  limit = AGE_THRESHOLD_MIN + 64;
  $display("%s: %0d heads, longest wait %0d cycles (%s), threshold %0d", name, age_heads,
           age_wait_max, (age_wait_max_id == 0) ? "none" : pkt_text(age_wait_max_id),
           AGE_THRESHOLD_MIN);
  tb_figure({name, "_max_wait"}, real'(age_wait_max), "<=", real'(limit));
  if (age_heads == 0) tb_fail($sformatf("%s: no head left", name));
  else if (age_wait_max > limit) begin
    age_end_checks_then_fail($sformatf("%s: a head waited %0d cycles, threshold %0d plus 64",
                                       name, age_wait_max, AGE_THRESHOLD_MIN));
  end
endtask

// A missed bound fails the test only after the usual end checks have run, so a run that
// misses it still shows whether everything arrived and the counters agree
task automatic age_end_checks_then_fail(input string message);
  tb_end_checks();
  tb_skip_end_checks = 1'b1;
  tb_fail(message);
endtask

`endif
