// A head held at its output past a wrap of the age stamp and of the virtual clock must still go
// first when credits return, ahead of a younger head of another row on the other link VC
`include "age_path_helpers.svh"

// The hold ends this many cycles past a whole number of age-stamp wraps, below the threshold,
// so that a stamp compared modulo its width reads the head as not escalated
localparam int Dr23WrapOffset = 1000;
localparam int Dr23YoungWait = 300;
localparam int Dr23Length = 2;
localparam int Dr23Limit = 20_000;

int dr23_output = -1;
int dr23_first_id = 0;

// First flit on the output once it is watched
always @(posedge clk) begin
  if (dr23_output >= 0 && dr23_first_id == 0 && tx_valid[dr23_output]) begin
    dr23_first_id = flit_id(tx_data[dr23_output]);
  end
end

// Hold of the old head: past half the virtual clock's range, where a modular difference reads
// an old stamp as young, and just past a whole number of age-stamp wraps
function automatic longint dr23_hold();
  longint stamp_wrap;
  longint half_range;
  stamp_wrap = longint'(1) << STAMP_W;
  half_range = longint'(1) << (VTIME_W - 1);
  return (half_range - Dr23WrapOffset + stamp_wrap - 1) / stamp_wrap * stamp_wrap + Dr23WrapOffset;
endfunction

function automatic int dr23_packet(input int port, input int vc, input int sclass, input int dst,
                                   input int length);
  int id;
  id = pkt_create(port, vc, hdr_make(terminal_address(dst), terminal_address(port), length,
                                     vc / NUM_LEVELS, sclass));
  if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != dst || pkt_exp_vc[id] != vc) begin
    max_errors = 1;
    sb_error($sformatf("model does not deliver %s to port %0d vc %0d", pkt_text(id), dst, vc));
  end
  return id;
endfunction

task automatic dr23_round(input int round, input int old_row, input int old_vc,
                          input int old_class, input int young_class);
  int taken[$];
  int rows[$];
  int other_rows[$];
  int no_rows[$];
  int output_port;
  int old_port;
  int young_port;
  int warm_port;
  int young_vc;
  int old_id;
  int young_id;
  int hold;
  int release_cycle;
  int idle_limit;
  int wait_after;
  string name;

  name = $sformatf("dr23 round %0d", round);
  young_vc = (old_vc == 0) ? NUM_LEVELS : 0;
  hold = int'(dr23_hold());
  output_port = age_draw(taken, rows);
  taken.push_back(output_port);
  for (int row = 0; row < TILE_ROWS; row++) if (row != old_row) other_rows.push_back(row);
  old_port = age_draw(taken, other_rows);
  taken.push_back(old_port);
  rows.push_back(old_port / TILE_COLS);
  young_port = age_draw(taken, rows);
  taken.push_back(young_port);
  warm_port = (taken.size() < NUM_PORTS) ? age_draw(taken, no_rows) : young_port;
  $display("%s", $sformatf({"%s: old head from %0d on VC %0d in class %0d, young head from %0d ",
                            "on VC %0d in class %0d, output %0d, hold %0d cycles"}, name,
                           old_port, old_vc, old_class, young_port, young_vc, young_class,
                           output_port, hold));

  // Both link VCs of the output use up their credits and get none back
  bfm_set_allotment(output_port, old_vc, 0);
  bfm_set_allotment(output_port, young_vc, 0);
  pkt_send(dr23_packet(warm_port, old_vc, 0, output_port, DS_ALLOTMENT_RESET));
  pkt_send(dr23_packet(warm_port, young_vc, 0, output_port, DS_ALLOTMENT_RESET));
  tb_drain(Dr23Limit);
  dr23_output = output_port;
  dr23_first_id = 0;

  // The idle watchdog would stop the hold, in which nothing moves
  idle_limit = u_watchdog.idle_limit;
  u_watchdog.idle_limit = hold + Dr23Limit;

  // The old head waits for a credit past the wraps; the young one arrives shortly before the
  // credits return, far below the threshold
  old_id = dr23_packet(old_port, old_vc, old_class, output_port, Dr23Length);
  pkt_send(old_id);
  while (pkt_head_cycle[old_id] < 0) @(posedge clk);
  while (int'(tb_cycle) < pkt_head_cycle[old_id] + hold - Dr23YoungWait) @(posedge clk);
  young_id = dr23_packet(young_port, young_vc, young_class, output_port, Dr23Length);
  pkt_send(young_id);
  while (int'(tb_cycle) < pkt_head_cycle[old_id] + hold) @(posedge clk);
  if (dr23_first_id != 0) begin
    tb_fail($sformatf("%s: a flit left output %0d without a credit", name, output_port));
    return;
  end

  // Credits on both link VCs in the same cycle
  bfm_set_allotment(output_port, old_vc, DS_ALLOTMENT_RESET);
  bfm_set_allotment(output_port, young_vc, DS_ALLOTMENT_RESET);
  release_cycle = int'(tb_cycle);
  age_wait_head_out(old_id, Dr23Limit, name);
  age_wait_head_out(young_id, Dr23Limit, name);
  wait_after = pkt_out_head_cycle[old_id] - release_cycle;
  $display("%s", $sformatf({"%s: old head arrived at %0d and left %0d cycles after the credits ",
                            "returned in cycle %0d, young head arrived at %0d and left at %0d; ",
                            "first flit out was of packet %0d"}, name, pkt_head_cycle[old_id],
                           wait_after, release_cycle, pkt_head_cycle[young_id],
                           pkt_out_head_cycle[young_id], dr23_first_id));
  tb_figure($sformatf("dr23_round%0d_old_head_after_credit", round), real'(wait_after), "<=",
            real'(AGE_THRESHOLD_MIN + 64));
  if (dr23_first_id != old_id) begin
    tb_fail($sformatf("%s: packet %0d left before the head held %0d cycles (%s)", name,
                      dr23_first_id, hold, pkt_text(old_id)));
  end else if (wait_after > AGE_THRESHOLD_MIN + 64) begin
    tb_fail($sformatf("%s: the held head left %0d cycles after its credit, threshold %0d", name,
                      wait_after, AGE_THRESHOLD_MIN));
  end

  u_watchdog.idle_limit = idle_limit;
  dr23_output = -1;
  tb_drain(Dr23Limit);
endtask

// Round 0 has both heads in one class. In rounds 1 and 2 the old head is in class 3 and the
// young one in class 0, so only escalation puts the old head ahead of the class deficits.
// The old head's row alternates, and round 2 swaps the two link VCs.
task automatic test_dr23_stamp_wrap();
  int first_row;
  if (dr23_hold() >= (longint'(1) << VTIME_W)) begin
    tb_fail("no hold passes both wraps in this build");
    return;
  end
  cfg_terminal_fabric();
  reg_write(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_MIN));
  reg_expect(REG_AGE_THRESHOLD, 32'(AGE_THRESHOLD_MIN));
  first_row = rand_range(0, TILE_ROWS - 1);
  dr23_round(0, first_row, 0, 0, 0);
  dr23_round(1, (first_row + 1) % TILE_ROWS, 0, NUM_SCLASSES - 1, 0);
  dr23_round(2, first_row, NUM_LEVELS, NUM_SCLASSES - 1, 0);
endtask
