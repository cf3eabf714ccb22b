// One input fills the buffers in front of an output whose partner grants nothing, then a head
// of that input waits past the age threshold behind packets that cannot move
`include "age_path_helpers.svh"

localparam int StalledLimit = 20_000;
localparam int StalledQuiet = 200;
localparam int StalledOwners = 3;
localparam int StalledHold = AGE_THRESHOLD_MIN + 400;

// Wait until nothing has arrived on the input for a while
task automatic stalled_wait_still(input int port, input string what);
  int waited;
  int quiet;
  waited = 0;
  quiet = 0;
  while (quiet < StalledQuiet) begin
    tb_wait(1);
    quiet = rx_valid[port] ? 0 : quiet + 1;
    if (++waited > StalledLimit) begin
      tb_fail($sformatf("%s: input %0d still busy after %0d cycles", what, port, StalledLimit));
      return;
    end
  end
endtask

function automatic int stalled_flits_out(input int ids[$]);
  int flits;
  flits = 0;
  foreach (ids[i]) flits += pkt_flits_out[ids[i]];
  return flits;
endfunction

// A packet of the given length from a local input to a terminal output, checked against the
// model
function automatic int stalled_packet(input int port, input int vc, input int sclass,
                                      input int dst, input int length);
  int id;
  id = pkt_create(port, vc, hdr_make(terminal_address(dst), terminal_address(port), length,
                                     vc / NUM_LEVELS, sclass));
  if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != dst || pkt_exp_vc[id] != vc) begin
    max_errors = 1;
    sb_error($sformatf("model does not deliver %s to port %0d vc %0d", pkt_text(id), dst, vc));
  end
  return id;
endfunction

// The router keeps the credits its output partner granted before, so once the partner stops
// granting, one packet of exactly that many flits per VC uses them up
task automatic stalled_stop_credits(input int input_port, input int output_port,
                                    input int vcs);
  for (int v = 0; v < vcs; v++) begin
    bfm_set_allotment(output_port, v, 0);
    sb_queue_packet(stalled_packet(input_port, v, 0, output_port, DS_ALLOTMENT_RESET));
  end
  tb_drain(StalledLimit);
endtask

// Every arrival VC of one local input sends a 33-flit packet to one terminal output, which
// keeps the arrival level, so each packet has a column VC and a link VC of its own. With no
// credit from the output partner the row and column buffers in front of it fill up.
task automatic stalled_all_vcs(input int input_port, input int output_port);
  int ids[$];
  stalled_stop_credits(input_port, output_port, NUM_VCS);
  for (int v = 0; v < NUM_VCS; v++) begin
    ids.push_back(stalled_packet(input_port, v, v % NUM_SCLASSES, output_port, MAX_PKT_LEN));
    sb_queue_packet(ids[v]);
  end
  stalled_wait_still(input_port, "stalled_output all VCs");
  $display("stalled_output: %0d of %0d flits out while output %0d grants nothing",
           stalled_flits_out(ids), NUM_VCS * MAX_PKT_LEN, output_port);

  for (int v = 0; v < NUM_VCS; v++) bfm_set_allotment(output_port, v, DS_ALLOTMENT_RESET);
  tb_drain(StalledLimit);
  foreach (ids[i]) begin
    if (pkt_flits_out[ids[i]] != MAX_PKT_LEN) begin
      tb_fail($sformatf("stalled_output: %s left %0d of %0d flits", pkt_text(ids[i]),
                        pkt_flits_out[ids[i]], MAX_PKT_LEN));
    end
  end
endtask

// Class-3 packets on arrival VC 0 fill everything between the input and the stalled output,
// more than the router can take in front of it. A class-0 head of the same input and VC, for
// the same output, then waits past the age threshold and is escalated on its way out.
task automatic stalled_escalation(input int input_port, input int output_port);
  int owners[$];
  int head;
  int start;
  stalled_stop_credits(input_port, output_port, 1);
  for (int k = 0; k < StalledOwners; k++) begin
    owners.push_back(stalled_packet(input_port, 0, 3, output_port, MAX_PKT_LEN));
    sb_queue_packet(owners[k]);
  end
  stalled_wait_still(input_port, "stalled_output owners");

  head = stalled_packet(input_port, 0, 0, output_port, MAX_PKT_LEN);
  sb_queue_packet(head);
  start = int'(tb_cycle);
  tb_wait(StalledHold);
  if (pkt_out_head_cycle[head] >= 0) begin
    tb_fail($sformatf("stalled_output: %s left an output that grants nothing", pkt_text(head)));
  end

  bfm_set_allotment(output_port, 0, DS_ALLOTMENT_RESET);
  age_wait_head_out(head, StalledLimit, "stalled_output escalation");
  $display("stalled_output: head %0d out %0d cycles after it was queued, %0d after the credits",
           head, pkt_out_head_cycle[head] - start, pkt_out_head_cycle[head] - start - StalledHold);
  tb_drain(StalledLimit);
endtask

task automatic test_stalled_output();
  int taken[$];
  int rows[$];
  int senders[$];
  int input_port;
  int output_port;

  input_port = age_draw(taken, rows);
  taken.push_back(input_port);
  output_port = age_draw(taken, rows);
  senders = '{input_port};
  age_fabric(senders);
  $display("stalled_output: input %0d, output %0d", input_port, output_port);

  stalled_all_vcs(input_port, output_port);
  stalled_escalation(input_port, output_port);
endtask
