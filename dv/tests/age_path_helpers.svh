// Directed flows and the wait check of the age tests
`ifndef AGE_PATH_HELPERS_SVH
`define AGE_PATH_HELPERS_SVH
`include "hotspot_helpers.svh"

// A few packets queued per flow keep a sender backlogged
localparam int AgeFlowQueued = 2;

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

// Longest head wait of the run against the minimum threshold plus 64 cycles
task automatic age_check(input string name);
  string miss;
  miss = age_wait_verdict(name, AGE_THRESHOLD_MIN);
  age_wait_on = 1'b0;
  if (miss != "") age_end_checks_then_fail(miss);
endtask

// Wait of one head from its input-queue front, -1 where the probe did not measure it
function automatic int age_head_wait_of(input int id);
  return age_head_wait.exists(id) ? age_head_wait[id] : -1;
endfunction

// A missed bound fails the test only after the usual end checks have run, so a run that
// misses it still shows whether everything arrived and the counters agree
task automatic age_end_checks_then_fail(input string message);
  tb_end_checks();
  tb_skip_end_checks = 1'b1;
  tb_fail(message);
endtask

`endif
