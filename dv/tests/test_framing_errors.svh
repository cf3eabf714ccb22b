// Framing and length errors at every position of a packet, checked against the input-check model
`include "link_fault_helpers.svh"

localparam int FramingGap = 24;
localparam int FramingPause = 128;
localparam int FramingShortPause = 30;
localparam int FramingTimeout = 64;
localparam int FramingSlowDelay = 24;
localparam int FramingFullAllotment = ALLOTMENT_RESET;
localparam int FramingNoReason = -1;

// Ports and VC of one run, drawn from the seed
int framing_in;
int framing_out;
int framing_warm;
int framing_spare;
int framing_local;
int framing_global;
int framing_vc;
int framing_sclass;
int framing_failures;
int framing_counters[NUM_REASONS + 2];

// A packet of the watched input; the input-check model, not the scoreboard, judges it
function automatic int framing_packet(input int vc, input int length, input int flits,
                                      input int mclass, input int dst);
  logic [HEADER_W-1:0] header;
  int id;
  header = hdr_make(dst, terminal_address(framing_in), length, mclass, framing_sclass);
  id = pkt_create(framing_in, vc, header, flits);
  sb_expect_any(id);
  return id;
endfunction

function automatic int framing_good(input int flits);
  return framing_packet(framing_vc, flits, flits, framing_vc / NUM_LEVELS,
                        terminal_address(framing_out));
endfunction

// Input allotment of the test VC; a cut is taken out of the partner's credits by traffic
task automatic framing_set_allotment(input int credits);
  int current;
  int burn;
  int id;
  current = m_allotment[framing_in][framing_vc];
  if (credits == current) return;
  cfg_allotment(framing_in, framing_vc, credits);
  if (credits > current) begin
    partner_wait_credits(framing_in, framing_vc, credits);
    return;
  end
  burn = current - credits;
  while (burn > 0) begin
    id = framing_good((burn > MAX_PKT_LEN) ? MAX_PKT_LEN : burn);
    pkt_send(id);
    partner_release(framing_in, pkt_flits[id]);
    burn -= pkt_flits[id];
  end
  tb_drain(20000);
  if (bfm_credits_held[framing_in][framing_vc] != credits) begin
    tb_fail($sformatf("partner holds %0d credits after the cut to %0d",
                      bfm_credits_held[framing_in][framing_vc], credits));
  end
endtask

// Stop the output and queue fillers until the input VC holds its whole allotment
task automatic framing_fill();
  int calm;
  int id;
  @(negedge clk);
  bfm_return_mode[framing_out] = RETURN_STOPPED;
  calm = 0;
  while (calm < 48) begin
    if (bfm_credits_held[framing_in][framing_vc] > 0) begin
      id = framing_good(1);
      pkt_send(id);
      partner_release(framing_in, 1);
      calm = 0;
    end else begin
      @(negedge clk);
      if (rx_credit[framing_in][framing_vc]) calm = 0;
      else calm++;
    end
  end
endtask

task automatic framing_resume_output();
  @(negedge clk);
  bfm_return_mode[framing_out] = RETURN_IDEAL;
endtask

task automatic framing_wait_head_out(input int id);
  int waited;
  waited = 0;
  while (pkt_out_head_cycle[id] < 0) begin
    @(negedge clk);
    waited++;
    if (waited > 4000) begin
      tb_fail($sformatf("head of pkt %0d never left in slow mode", id));
      return;
    end
  end
endtask

task automatic framing_report(input string name, input string message);
  framing_failures++;
  $display("FRAMING %s: %s", name, message);
  sb_error($sformatf("case %s: %s", name, message));
endtask

task automatic framing_run_case(input string name, input string kind, input int length,
                                input int flits, input int position, input string mode);
  int hw_before[NUM_REASONS + 2];
  int hw_after[NUM_REASONS + 2];
  int model_before[NUM_REASONS + 2];
  int model_after[NUM_REASONS + 2];
  int queue_ids[$];
  int b;
  int b_vc;
  int b_mclass;
  int b_dst;
  int b_flits;
  int lead;
  int pre;
  int event_flits;
  int pause;
  int total;
  int rest;
  int credits_needed;
  int intended;
  int intended_second;
  int unexpected;
  bit no_credit_event;
  bit ignore_rest;
  bit role_case;
  bit changed_timeout;
  int id;
  logic [31:0] int_status;
  logic [15:0] status_expected;
  logic error;
  klv_tb_errmodel_pkg::tail_form_e form;

  framing_sclass = rand_range(0, NUM_SCLASSES - 1);
  b_vc = framing_vc;
  b_mclass = framing_vc / NUM_LEVELS;
  b_dst = terminal_address(framing_out);
  b_flits = (flits > 0) ? flits : position - 1;
  lead = 0;
  pause = 0;
  event_flits = 1;
  no_credit_event = 1'b0;
  ignore_rest = 1'b0;
  role_case = 1'b0;
  changed_timeout = 1'b0;
  intended = FramingNoReason;
  intended_second = FramingNoReason;
  unexpected = FramingNoReason;

  hw_before = framing_counters;
  watch_counts(model_before);

  // What B looks like and where its fault strikes
  case (kind)
    "no_credit", "no_credit_head": begin
      intended = REASON_NO_CREDIT;
      no_credit_event = 1'b1;
      ignore_rest = 1'b1;
      pre = position - 1;
      if (mode == "fast" && pre < 2) lead = 2 - pre;
    end
    "head_in_packet": begin
      intended = REASON_HEAD_IN_PACKET;
      pre = position - 1;
    end
    "head_in_packet_bad_length": begin
      intended = REASON_HEAD_IN_PACKET;
      intended_second = REASON_BAD_LENGTH;
      pre = position - 1;
    end
    "long", "long_then_head": begin
      intended = REASON_LONG_PACKET;
      pre = length - 1;
    end
    "short", "short_poison": begin
      intended = REASON_SHORT_PACKET;
      pre = b_flits - 1;
    end
    "poison_in": begin
      intended = REASON_POISON_IN;
      pre = b_flits - 1;
    end
    "poison_not_tail": begin
      unexpected = REASON_POISON_IN;
      pre = position - 1;
    end
    "orphan_tail", "orphan_body": begin
      intended = REASON_ORPHAN_FLIT;
      pre = 0;
    end
    "bad_length", "bad_length_vc": begin
      intended = REASON_BAD_LENGTH;
      if (kind == "bad_length_vc") unexpected = REASON_BAD_VC;
      pre = 0;
    end
    "bad_vc", "bad_vc_class": begin
      intended = REASON_BAD_VC;
      if (kind == "bad_vc_class") unexpected = REASON_CLASS_MISMATCH;
      pre = 0;
    end
    "class_mismatch": begin
      intended = REASON_CLASS_MISMATCH;
      pre = 0;
    end
    "unroutable", "unroutable_port", "disabled_port": begin
      intended = REASON_UNROUTABLE;
      pre = 0;
      role_case = kind != "unroutable";
    end
    "route_error", "route_error_level": begin
      intended = REASON_ROUTE_ERROR;
      pre = 0;
      role_case = 1'b1;
    end
    "timeout", "timeout_short", "timeout_dry", "timeout_off": begin
      if (kind == "timeout") intended = REASON_INPUT_TIMEOUT;
      else unexpected = REASON_INPUT_TIMEOUT;
      pre = position - 1;
      event_flits = 0;
      pause = (kind == "timeout_short") ? FramingShortPause : FramingPause;
    end
    default: begin
      tb_fail($sformatf("case %s: unknown kind %s", name, kind));
      return;
    end
  endcase

  // Timeout setting of the case
  if (kind == "timeout" || kind == "timeout_short" || kind == "timeout_dry") begin
    reg_write(REG_INPUT_TIMEOUT, FramingTimeout);
    changed_timeout = 1'b1;
  end

  // Mode setup before anything of B is queued
  case (mode)
    "fast":  framing_set_allotment(2);
    "held": begin
      credits_needed = pre + ((no_credit_event || kind == "timeout_dry") ? 0 : 1);
      if (credits_needed > FramingFullAllotment - 2) begin
        tb_fail($sformatf("case %s needs %0d credits in held mode", name, credits_needed));
        return;
      end
      framing_set_allotment(FramingFullAllotment - credits_needed);
      framing_fill();
      cfg_allotment(framing_in, framing_vc, FramingFullAllotment);
      partner_wait_credits(framing_in, framing_vc, credits_needed);
      tb_wait(16);
      if (bfm_credits_held[framing_in][framing_vc] != credits_needed) begin
        tb_fail($sformatf("case %s: partner holds %0d credits in held mode, expected %0d", name,
                          bfm_credits_held[framing_in][framing_vc], credits_needed));
      end
    end
    "slow": begin
      @(negedge clk);
      bfm_return_mode[framing_out]  = RETURN_DELAYED;
      bfm_return_delay[framing_out] = FramingSlowDelay;
    end
    default: ;
  endcase

  // Register changes that B itself needs
  case (kind)
    "unroutable_port": cfg_port_valid(framing_spare, 1'b0);
    "disabled_port": cfg_role(framing_in, ROLE_DISABLED);
    "route_error", "route_error_level": cfg_role(framing_in, ROLE_LOCAL);
    default: ;
  endcase
  if (role_case) watch_role_changed();

  // Queue the sequence: lead packet, B, the packet that follows B, a closing good packet
  if (lead > 0) queue_ids.push_back(framing_good(lead));
  case (kind)
    "no_credit": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b0, 1'b0, 1'b0, 1'b1);
      queue_ids.push_back(b);
    end
    "no_credit_head": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b0, 1'b1, 1'b0);
      queue_ids.push_back(b);
      id = framing_good(3);
      pkt_set_faults(id, 1'b0, 1'b0, 1'b0, 1'b1);
      queue_ids.push_back(id);
    end
    "head_in_packet", "head_in_packet_bad_length": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b0, 1'b1, 1'b0);
      queue_ids.push_back(b);
      if (kind == "head_in_packet_bad_length") begin
        queue_ids.push_back(framing_packet(b_vc, 0, 3, b_mclass, b_dst));
      end else begin
        queue_ids.push_back(framing_good(3));
      end
    end
    "long_then_head": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b0, 1'b1, 1'b0);
      queue_ids.push_back(b);
    end
    "short_poison", "poison_in": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b0, 1'b0, 1'b1);
      queue_ids.push_back(b);
    end
    "poison_not_tail": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_poison_index[b] = position - 1;
      queue_ids.push_back(b);
    end
    "orphan_tail", "orphan_body": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      pkt_set_faults(b, 1'b1, kind == "orphan_body", 1'b0);
      queue_ids.push_back(b);
    end
    "bad_vc", "bad_length_vc": begin
      b = framing_packet(b_vc + 1, length, b_flits, b_mclass, b_dst);
      queue_ids.push_back(b);
    end
    "bad_vc_class": begin
      b = framing_packet(b_vc + 1, length, b_flits, 1 - b_mclass, b_dst);
      queue_ids.push_back(b);
    end
    "class_mismatch": begin
      b = framing_packet(b_vc, length, b_flits, 1 - b_mclass, b_dst);
      queue_ids.push_back(b);
    end
    "unroutable": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, int'(make_address(0, 1, framing_out)));
      queue_ids.push_back(b);
    end
    "unroutable_port": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, terminal_address(framing_spare));
      queue_ids.push_back(b);
    end
    "route_error": begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, int'(make_address(5, 0, 0)));
      queue_ids.push_back(b);
    end
    "route_error_level": begin
      b = framing_packet(b_mclass * NUM_LEVELS + 2, length, b_flits, b_mclass,
                         int'(make_address(6, 0, 0)));
      queue_ids.push_back(b);
    end
    default: begin
      b = framing_packet(b_vc, length, b_flits, b_mclass, b_dst);
      queue_ids.push_back(b);
    end
  endcase
  queue_ids.push_back(framing_good(3));
  total = 0;
  foreach (queue_ids[i]) begin
    sb_expect_any(queue_ids[i]);
    pkt_send(queue_ids[i]);
    total += pkt_flits[queue_ids[i]];
  end
  pre += lead;

  // Form of the error tail that the mode allows
  case (mode)
    "held": form = klv_tb_errmodel_pkg::TAIL_MARKED;
    "gone": form = klv_tb_errmodel_pkg::TAIL_APPENDED;
    "slow":
    form = (pre == 1) ? klv_tb_errmodel_pkg::TAIL_APPENDED : klv_tb_errmodel_pkg::TAIL_EITHER;
    default: form = klv_tb_errmodel_pkg::TAIL_EITHER;
  endcase

  // Flits before the fault
  case (mode)
    "fast": begin
      for (int i = 0; i < pre - 2; i++) begin
        partner_wait_credits(framing_in, framing_vc, 2);
        partner_release(framing_in, 1);
      end
      partner_wait_credits(framing_in, framing_vc, 2);
      tb_wait(8);
      watch_set_form(framing_vc, form);
      partner_release(framing_in, 3);
    end
    "gone": begin
      for (int i = 0; i < pre; i++) begin
        partner_release(framing_in, 1);
        tb_wait(FramingGap);
      end
    end
    "slow": begin
      partner_release(framing_in, pre);
      if (pre > 0) framing_wait_head_out(queue_ids[0]);
    end
    default: partner_release(framing_in, pre);
  endcase

  // The fault
  if (mode != "fast") begin
    watch_set_form(framing_vc, form);
    if (pause > 0) tb_wait(pause);
    else partner_release(framing_in, event_flits);
  end
  if (mode == "held") framing_resume_output();

  // Everything after it, flit by flit where a packet ignores credits
  rest = total - pre - event_flits;
  if (role_case) begin
    rest -= 3;
    partner_release(framing_in, rest);
    tb_wait(FramingGap);
    case (kind)
      "unroutable_port": cfg_port_valid(framing_spare, 1'b1);
      default: cfg_role(framing_in, ROLE_TERMINAL);
    endcase
    watch_role_changed();
    rest = 3;
  end
  if (ignore_rest) partner_release_credited(framing_in, framing_vc, rest);
  else partner_release(framing_in, rest);
  tb_drain(30000);

  // Back to the plain setup
  @(negedge clk);
  bfm_return_mode[framing_out] = RETURN_IDEAL;
  if (m_allotment[framing_in][framing_vc] != FramingFullAllotment) begin
    framing_set_allotment(FramingFullAllotment);
  end
  if (changed_timeout) reg_write(REG_INPUT_TIMEOUT, 0);

  // Counters against the model
  read_in_counters(framing_in, hw_after);
  framing_counters = hw_after;
  watch_counts(model_after);
  for (int s = 0; s < NUM_REASONS + 2; s++) begin
    if (hw_after[s] - hw_before[s] != model_after[s] - model_before[s]) begin
      framing_report(name,
                     $sformatf("IN_COUNTER %s counted %0d, model %0d", counter_name(s),
                               hw_after[s] - hw_before[s], model_after[s] - model_before[s]));
    end
  end

  // The stimulus did what the case says
  if (intended != FramingNoReason && model_after[intended] == model_before[intended]) begin
    tb_fail($sformatf("case %s: stimulus produced no %s event", name, counter_name(intended)));
  end
  if (intended_second != FramingNoReason &&
      model_after[intended_second] == model_before[intended_second]) begin
    tb_fail($sformatf("case %s: stimulus produced no %s event", name,
                      counter_name(intended_second)));
  end
  if (unexpected != FramingNoReason && model_after[unexpected] != model_before[unexpected]) begin
    tb_fail($sformatf("case %s: stimulus produced a %s event", name, counter_name(unexpected)));
  end

  // Output side and model state
  if (watch_check_delivered(name) != 0) framing_failures++;
  for (int v = 0; v < NUM_VCS; v++) begin
    if (watch_model[v].open) tb_fail($sformatf("case %s left a packet open on vc %0d", name, v));
  end

  // Interrupt status collects every reason counted so far
  status_expected = '0;
  for (int r = 0; r < NUM_REASONS; r++) status_expected[r] = watch_count(r) != 0;
  apb_read_raw(REG_INT_STATUS, int_status, error);
  if (int_status[15:0] != status_expected) begin
    framing_report(name,
                   $sformatf("INT_STATUS 0x%04h, expected 0x%04h", int_status[15:0],
                             status_expected));
  end
  if (irq !== (int_status[15:0] != 0)) framing_report(name, $sformatf("irq %b", irq));

  $display("FRAMING %s done:%s", name, watch_model[framing_vc].counts_text());
endtask

// The cases sit in several files of dv/tests/cases/, one packet B under test per line, always
// followed by a good 3-flit packet on the same VC. A regression line runs one file through
// +FRAMING_CASES, and without it the test runs them all. The columns are:
//
// name, kind
// length   header length field of B
// flits    flits B sends (0: position - 1, B then has no tail)
// position flit number of B where the fault strikes (timeout: the pause comes before it)
// mode     burst: B as fast as credits allow
//          gone:  one flit per 24 cycles, so every earlier flit has left the input
//          slow:  output drains one flit per 13 cycles, fault once B's head is on tx
//          held:  B queued in the input behind fillers to a stopped output
//          fast:  two-credit allotment, the fault flit follows two others back to back
localparam string FramingCaseFiles[5] = '{
    "dv/tests/cases/framing_no_credit.txt",
    "dv/tests/cases/framing_head_in_packet.txt",
    "dv/tests/cases/framing_length.txt",
    "dv/tests/cases/framing_header.txt",
    "dv/tests/cases/framing_timeout.txt"
};

task automatic test_framing_errors();
  logic [HEADER_W-1:0] header;
  string paths[$];
  string path;
  string only;
  string word;
  string line;
  string name;
  string kind;
  string mode;
  int length;
  int flits;
  int position;
  int file;
  int fields;
  int cases;
  int taken[$];
  int id;

  if ($value$plusargs("FRAMING_CASES=%s", path)) paths.push_back(path);
  else foreach (FramingCaseFiles[i]) paths.push_back(FramingCaseFiles[i]);
  if (!$value$plusargs("FRAMING_ONLY=%s", only)) only = "";
  framing_failures = 0;

  // Ports and VC of this seed
  framing_in = draw_free_port(taken);
  taken.push_back(framing_in);
  framing_out = draw_free_port(taken);
  taken.push_back(framing_out);
  framing_warm = draw_free_port(taken);
  taken.push_back(framing_warm);
  framing_spare = draw_free_port(taken);
  taken.push_back(framing_spare);
  framing_local = draw_free_port(taken);
  taken.push_back(framing_local);
  framing_global = draw_free_port(taken);
  framing_vc = rand_range(0, 1) * NUM_LEVELS;
  $display("framing: input %0d output %0d vc %0d", framing_in, framing_out, framing_vc);

  // Terminal fabric, a local and a global port as route-error targets
  cfg_terminal_fabric();
  cfg_role(framing_local, ROLE_LOCAL, 1'b0);
  cfg_role(framing_global, ROLE_GLOBAL);
  for (int bank = 0; bank < 2; bank++) begin
    cfg_group_entry(5, 1'b1, framing_local, 1);
    cfg_group_entry(6, 1'b1, framing_global, 1);
    if (bank == 0) cfg_swap();
  end
  reg_write(REG_INPUT_TIMEOUT, 0);
  reg_write(REG_INT_ENABLE, 32'h0000_FFFF);

  // The output keeps two credits, so that the slow mode really drains slowly
  bfm_set_allotment(framing_out, framing_vc, 2);
  header = hdr_make(terminal_address(framing_out), terminal_address(framing_warm),
                    FramingFullAllotment, framing_vc / NUM_LEVELS);
  id = pkt_create(framing_warm, framing_vc, header);
  pkt_send(id);
  tb_drain(20000);
  if (bfm_reclaim[framing_out][framing_vc] != 0) tb_fail("output credits not cut to two");

  partner_hold(framing_in);
  watch_start(framing_in);
  read_in_counters(framing_in, framing_counters);

  // Cases from the files; a line that is neither blank, a comment nor a whole case fails
  cases = 0;
  foreach (paths[p]) begin
    file = $fopen(paths[p], "r");
    if (file == 0) begin
      tb_fail($sformatf("cannot open %s", paths[p]));
      return;
    end
    $display("framing: cases of %s", paths[p]);
    while ($fgets(line, file) != 0) begin
      word = "";
      if ($sscanf(line, "%s", word) < 1 || word[0] == "#") continue;
      fields = $sscanf(line, "%s %s %d %d %d %s", name, kind, length, flits, position, mode);
      if (fields != 6) begin
        tb_fail($sformatf("%s: cannot read case line '%s'", paths[p], line));
        return;
      end
      if (only != "" && only != name) continue;
      framing_run_case(name, kind, length, flits, position, mode);
      cases++;
    end
    $fclose(file);
  end
  if (cases == 0) tb_fail("no framing case ran");

  // The end checks compare every counter of the input with the model
  for (int s = 0; s < NUM_REASONS; s++) exp_in_count[framing_in][s] = watch_count(s);
  exp_in_count[framing_in][CNT_IN_PACKETS] = watch_packets_received();
  if (flits_in[framing_in] != watch_flits_received()) begin
    tb_fail($sformatf("partner sent %0d flits, model took %0d", flits_in[framing_in],
                      watch_flits_received()));
  end
  watch_port = -1;
  $display("framing: %0d cases, %0d failures", cases, framing_failures);
endtask
