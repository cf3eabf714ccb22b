// Lost-cycle probes for the arbitration points, enabled by +PROBE
//
// Each probe counts, over a window that opens PROBE_WARMUP cycles after the
// first flit it sees, the cycles in which its point moved a flit and, for the
// others, the first cause that held a waiting flit back. The counts are
// printed as PROBE lines, one per instance, when the window closes, because a
// failing test ends in $fatal and skips final blocks.

// Shared window logic
module klv_tb_probe_window (
    input  logic clk,
    input  logic active,
    output logic enabled,
    output logic counting,
    output logic closing
);
  int warmup = 1500;
  int window = 4000;
  bit started = 1'b0;
  longint elapsed = 0;

  initial begin
    enabled = $test$plusargs("PROBE");
    void'($value$plusargs("PROBE_WARMUP=%d", warmup));
    void'($value$plusargs("PROBE_WINDOW=%d", window));
  end

  always @(posedge clk) begin
    if (active) started <= 1'b1;
    if (started) elapsed <= elapsed + 1;
  end

  assign counting = enabled && started && (elapsed >= warmup) && (elapsed < warmup + window);
  assign closing  = enabled && started && (elapsed == warmup + window);
endmodule

// Input row bus
module klv_tb_probe_rowbus
  import klv_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    grant_valid,
    input logic      [NUM_LISTS-1:0]                               list_valid,
    input logic                                                    bypass_valid,
    input logic                                                    bypass_allowed,
    input int_flit_t                                               bypass_flit,
    input logic      [NUM_INPUT_PAIRS-1:0]                               lock_valid,
    input sclass_t   [NUM_INPUT_PAIRS-1:0]                               lock_class,
    input logic      [TILE_COLS-1:0][NUM_VCS-1:0][RBUF_CNT_W-1:0] occupancy,
    input logic      [TILE_COLS-1:0][           RBUF_CNT_W-1:0]    shared,
    input logic      [TILE_COLS-1:0][              NUM_VCS-1:0]    blocked
);
  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;

  logic enabled;
  logic counting;
  logic closing;
  longint moved = 0, empty = 0, blocked_bit = 0, no_credit = 0, pair_open = 0, bubble = 0,
      other = 0;

  klv_tb_probe_window u_window (
      .clk     (clk),
      .active  (grant_valid),
      .enabled (enabled),
      .counting(counting),
      .closing (closing)
  );

  // Why a pair could not send: 0 none, 1 blocked bit, 2 no credit, 3 its open
  // packet has no flit here while other packets of the pair wait
  function automatic int cause_of(int pair);
    int column;
    int vc;
    column = pair / NUM_VCS;
    vc = pair % NUM_VCS;
    if (lock_valid[pair] && !list_valid[pair*NUM_SCLASSES+int'(lock_class[pair])]) return 3;
    if (occupancy[column][vc] != 0) begin
      if (blocked[column][vc]) return 1;
      if (shared[column] >= SHARED_SLOTS) return 2;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (counting) begin
      if (grant_valid) moved++;
      else if (!(|list_valid) && !bypass_valid) empty++;
      else begin
        int worst;
        worst = 9;
        for (int pair = 0; pair < NUM_INPUT_PAIRS; pair++) begin
          if (list_valid[pair*NUM_SCLASSES+:NUM_SCLASSES] != '0) begin
            int c;
            c = cause_of(pair);
            if (c != 0 && c < worst) worst = c;
          end
        end
        if (bypass_valid) begin
          int c;
          c = cause_of((int'(bypass_flit.out_port) % TILE_COLS) * NUM_VCS + int'(bypass_flit.vc));
          if (c == 3) c = 0;
          if (c == 0 && !bypass_allowed) c = 4;
          if (c != 0 && c < worst) worst = c;
        end
        case (worst)
          1: blocked_bit++;
          2: no_credit++;
          3: pair_open++;
          4: bubble++;
          default: other++;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (closing)
      $display("PROBE input %m moved %0d empty %0d blocked_bit %0d no_rowbuf_credit %0d pair_open_elsewhere %0d bypass_bubble %0d other %0d",
               moved, empty, blocked_bit, no_credit, pair_open, bubble, other);
  end
endmodule

// Row buffers and column channels of one subswitch
module klv_tb_probe_subswitch
  import klv_pkg::*;
(
    input logic                                    clk,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     front_valid,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     front_stored,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     front_head,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0][ROW_W-1:0] front_row,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     queue_blocked,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     target_credit,
    input logic [TILE_COLS-1:0][  NUM_VCS-1:0]     switch_eligible,
    input logic [TILE_COLS-1:0]                    read_valid,
    input logic [TILE_ROWS-1:0]                    column_valid
);
  logic enabled;
  logic counting;
  logic closing;
  longint rb_moved = 0, rb_empty = 0, rb_write = 0, rb_vc_wait = 0, rb_credit = 0, rb_lost = 0;
  longint ch_moved = 0, ch_empty = 0, ch_write = 0, ch_vc_wait = 0, ch_credit = 0, ch_lost = 0;

  klv_tb_probe_window u_window (
      .clk     (clk),
      .active  (|read_valid),
      .enabled (enabled),
      .counting(counting),
      .closing (closing)
  );

  // 1 lost arbitration, 2 column buffer credit, 3 column VC wait, 4 write to
  // read. A head that is neither eligible nor short of credit waits for its
  // column VC, blocked or not.
  function automatic int cause_of(int col, int vc);
    if (switch_eligible[col][vc]) return 1;
    if (!front_stored[col][vc]) return 4;
    if (front_head[col][vc] && queue_blocked[col][vc]) return 3;
    if (!target_credit[col][vc]) return 2;
    if (front_head[col][vc]) return 3;
    return 4;
  endfunction

  always @(posedge clk) begin
    if (counting) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        if (read_valid[col]) rb_moved++;
        else if (!(|front_valid[col])) rb_empty++;
        else begin
          int worst;
          worst = 9;
          for (int vc = 0; vc < NUM_VCS; vc++) begin
            if (front_valid[col][vc] && cause_of(col, vc) < worst) worst = cause_of(col, vc);
          end
          case (worst)
            1: rb_lost++;
            2: rb_credit++;
            3: rb_vc_wait++;
            default: rb_write++;
          endcase
        end
      end

      for (int row = 0; row < TILE_ROWS; row++) begin
        if (column_valid[row]) ch_moved++;
        else begin
          int worst;
          worst = 9;
          for (int col = 0; col < TILE_COLS; col++) begin
            for (int vc = 0; vc < NUM_VCS; vc++) begin
              if (front_valid[col][vc] && int'(front_row[col][vc]) == row
                  && cause_of(col, vc) < worst)
                worst = cause_of(col, vc);
            end
          end
          case (worst)
            1: ch_lost++;
            2: ch_credit++;
            3: ch_vc_wait++;
            4: ch_write++;
            default: ch_empty++;
          endcase
        end
      end
    end
  end

  always @(posedge clk) begin
    if (closing) begin
      $display("PROBE rowbuf %m moved %0d empty %0d write_to_read %0d column_vc_wait %0d colbuf_credit %0d lost_arbitration %0d",
               rb_moved, rb_empty, rb_write, rb_vc_wait, rb_credit, rb_lost);
      $display("PROBE colch %m moved %0d empty %0d write_to_read %0d column_vc_wait %0d colbuf_credit %0d lost_arbitration %0d",
               ch_moved, ch_empty, ch_write, ch_vc_wait, ch_credit, ch_lost);
    end
  end
endmodule

// Output allocator
module klv_tb_probe_output
  import klv_pkg::*;
(
    input logic                              clk,
    input logic                              switch_valid,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_valid,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0] front_head,
    input logic [  NUM_VCS-1:0]              held,
    input logic [  NUM_VCS-1:0][  ROW_W-1:0] owner,
    input logic [  NUM_VCS-1:0]              owner_front_valid,
    input logic [  NUM_VCS-1:0]              credit_ok
);
  logic enabled;
  logic counting;
  logic closing;
  longint moved = 0, empty = 0, link_credit = 0, owner_empty = 0, vc_handover = 0, other = 0;

  klv_tb_probe_window u_window (
      .clk     (clk),
      .active  (switch_valid),
      .enabled (enabled),
      .counting(counting),
      .closing (closing)
  );

  always @(posedge clk) begin
    if (counting) begin
      if (switch_valid) moved++;
      else if (!(|front_valid)) empty++;
      else begin
        bit credit_stall;
        bit starved;
        bit waiting;
        credit_stall = 0;
        starved = 0;
        waiting = 0;
        for (int w = 0; w < NUM_VCS; w++) begin
          if (held[w] && owner_front_valid[w] && !credit_ok[w]) credit_stall = 1;
          for (int k = 0; k < TILE_ROWS; k++) begin
            if (front_valid[k][w] && !(held[w] && int'(owner[w]) == k)) begin
              if (held[w] && !owner_front_valid[w]) starved = 1;
              else waiting = 1;
            end
          end
        end
        if (credit_stall) link_credit++;
        else if (starved) owner_empty++;
        else if (waiting) vc_handover++;
        else other++;
      end
    end
  end

  always @(posedge clk) begin
    if (closing)
      $display("PROBE output %m moved %0d empty %0d link_credit %0d owner_not_here %0d link_vc_handover %0d other %0d",
               moved, empty, link_credit, owner_empty, vc_handover, other);
  end
endmodule

bind klv_rowbus_arbiter klv_tb_probe_rowbus u_probe (
    .clk           (clk),
    .grant_valid   (grant_valid),
    .list_valid    (buffer_arbiter_list_valid),
    .bypass_valid  (buffer_arbiter_bypass_valid),
    .bypass_allowed(bypass_allowed),
    .bypass_flit   (buffer_arbiter_bypass_flit),
    .lock_valid    (lock_valid_q),
    .lock_class    (lock_class_q),
    .occupancy     (occupancy_q),
    .shared        (shared_q),
    .blocked       (rowbuf_input_blocked)
);

bind klv_subswitch_alloc klv_tb_probe_subswitch u_probe (
    .clk            (clk),
    .front_valid    (front_valid),
    .front_stored   (front_valid),
    .front_head     (front_head),
    .front_row      (front_row),
    .queue_blocked  (queue_blocked),
    .target_credit  (target_credit),
    .switch_eligible(switch_eligible),
    .read_valid     (read_valid),
    .column_valid   (column_valid)
);

bind klv_output_alloc klv_tb_probe_output u_probe (
    .clk              (clk),
    .switch_valid     (switch_valid),
    .front_valid      (front_valid),
    .front_head       (front_head),
    .held             (held),
    .owner            (owner),
    .owner_front_valid(owner_front_valid),
    .credit_ok        (port_alloc_credit_ok)
);
