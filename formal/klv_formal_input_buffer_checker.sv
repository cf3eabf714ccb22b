// Tracked-flit, truncation and slot-return checks of the input buffer harness, for simulation
module klv_formal_input_buffer_checker
  import klv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              first_intact,
    input logic                              second_intact,
    input logic                              second_behind,
    input logic                              first_front_ok,
    input logic                              counts_match,
    input logic                              bypass_valid,
    input logic                              bypass_expected,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0] error_tail,
    input logic [  NUM_INPUT_PAIRS-1:0]      error_tail_expected,
    input logic [  NUM_VCS-1:0]              release_credit,
    input logic [  NUM_VCS-1:0]              release_expected,
    input logic                              reads_match,
    input logic                              early_matches,
    input logic                              slots_match,
    input logic                              first_slot_owned
);

  first_leaves_intact :
  assert property (@(posedge clk) disable iff (!rst_n) first_intact)
  else $error("input buffer: first tracked flit lost, duplicated or corrupted");

  second_leaves_intact :
  assert property (@(posedge clk) disable iff (!rst_n) second_intact)
  else $error("input buffer: second tracked flit lost, reordered or corrupted");

  second_behind_first :
  assert property (@(posedge clk) disable iff (!rst_n) second_behind)
  else $error("input buffer: second tracked flit counted ahead of the first");

  first_front_tail :
  assert property (@(posedge clk) disable iff (!rst_n) first_front_ok)
  else $error("input buffer: front tail bit of the tracked list is wrong");

  list_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("input buffer: list valid bits differ from the shadow counts");

  bypass_offer_matches :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_valid == bypass_expected)
  else $error("input buffer: bypass offered %b, expected %b", bypass_valid, bypass_expected);

  truncation_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) error_tail == $bits(error_tail)'(error_tail_expected))
  else $error("input buffer: error tails %b, expected %b", error_tail, error_tail_expected);

  release_matches :
  assert property (@(posedge clk) disable iff (!rst_n) release_credit == release_expected)
  else $error("input buffer: slot returns %b, expected %b", release_credit, release_expected);

  read_timing :
  assert property (@(posedge clk) disable iff (!rst_n) reads_match)
  else $error("input buffer: read data not one cycle after an early pop or two after another");

  early_state :
  assert property (@(posedge clk) disable iff (!rst_n) early_matches)
  else $error("input buffer: early list differs from the naming and pops before it");

  slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) slots_match)
  else $error("input buffer: held and free slots do not add up to the buffer");

  first_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) first_slot_owned)
  else $error("input buffer: slot of the first tracked flit handed out while it waits");

endmodule

bind klv_formal_input_buffer klv_formal_input_buffer_checker u_formal_input_buffer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .first_intact       (first_intact),
    .second_intact      (second_intact),
    .second_behind      (second_behind),
    .first_front_ok     (first_front_ok),
    .counts_match       (counts_match),
    .bypass_valid       (bypass_valid),
    .bypass_expected    (front_valid),
    .error_tail         (error_tail),
    .error_tail_expected(expected_error_tail),
    .release_credit     (release_credit),
    .release_expected   (expected_release_q),
    .reads_match        (reads_match),
    .early_matches      (early_matches),
    .slots_match        (slots_match),
    .first_slot_owned   (first_slot_owned)
);
