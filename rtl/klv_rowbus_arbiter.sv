// Row-bus arbiter: one flit per cycle from the input lists to the row
//
// Each (column, VC) pair has at most one open packet, locked from head to
// tail, and a pair without one picks its next head among its four class
// lists. One pick over the pairs then takes the flit of the cycle among those
// that the row-buffer credit rule allows, escalated heads and the packets they
// wait behind first, then classes with deficit left. Picked flits are read
// from the input buffer RAM, and a flit written into an empty list can go
// straight to the row bus instead.
module klv_rowbus_arbiter
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fault_input_flush,

    // Input buffer
    input  logic      [NUM_LISTS-1:0]              buffer_arbiter_list_valid,
    input  logic      [NUM_LISTS-1:0]              buffer_arbiter_list_tail,
    input  logic                                   buffer_arbiter_bypass_valid,
    input  int_flit_t                              buffer_arbiter_bypass_flit,
    input  logic      [TILE_COLS-1:0][NUM_VCS-1:0] buffer_arbiter_error_tail,
    input  logic                                   buffer_arbiter_read_valid,
    input  int_flit_t                              buffer_arbiter_read_flit,
    input  logic                                   buffer_arbiter_early_valid,
    input  logic      [   LIST_W-1:0]              buffer_arbiter_early_list,
    output logic                                   arbiter_buffer_pop,
    output logic      [   LIST_W-1:0]              arbiter_buffer_pop_list,
    output logic                                   arbiter_buffer_bypass,
    output logic                                   arbiter_buffer_early_valid,
    output logic      [   LIST_W-1:0]              arbiter_buffer_early_list,

    // Arbitration configuration
    input logic   [NUM_SCLASSES-1:0][WEIGHT_W-1:0] cfg_class_weight,
    input logic   [       AGE_W-1:0]               cfg_age_threshold,
    input stamp_t                                  age_clock,

    // Row buffers of the tiles in this row
    input logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked,

    // Row bus
    output logic                                   input_rowbus_valid,
    output int_flit_t                              input_rowbus_flit,
    output stamp_t                                 input_rowbus_stamp,
    output logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbus_lift
);

  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;
  localparam int GIVE_W = $clog2(NUM_VCS + 1);

  typedef logic [COL_W-1:0] column_t;
  typedef logic [INPUT_PAIR_W-1:0] pair_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [RBUF_CNT_W-1:0] count_t;
  typedef logic [NUM_SCLASSES-1:0] classes_t;

  // Row buffer occupancy per tile column and VC
  count_t    [      TILE_COLS-1:0][NUM_VCS-1:0] occupancy_q;
  count_t    [      TILE_COLS-1:0]              shared_q;

  // Open packet per pair, head to tail
  logic      [NUM_INPUT_PAIRS-1:0]              lock_valid_q;
  sclass_t   [NUM_INPUT_PAIRS-1:0]              lock_class_q;
  port_t     [NUM_INPUT_PAIRS-1:0]              lock_port_q;
  vc_t       [NUM_INPUT_PAIRS-1:0]              lock_out_vc_q;
  logic      [NUM_INPUT_PAIRS-1:0]              error_tail_q;

  // Row buffer credits and blocked bits, landed
  logic      [      TILE_COLS-1:0][NUM_VCS-1:0] credit_q;
  logic      [NUM_INPUT_PAIRS-1:0]              blocked_q;

  // Picks in flight, at the read address and at the read data
  logic                                         staged_valid_q;
  logic                                         staged_early_q;
  pair_t                                        staged_pair_q;
  list_t                                        staged_list_q;
  logic                                         read_stage_valid_q;
  pair_t                                        read_stage_pair_q;
  sclass_t                                      read_stage_class_q;
  stamp_t                                       read_stage_stamp_q;

  logic                                         rowbus_valid_q;
  int_flit_t                                    rowbus_flit_q;
  stamp_t                                       rowbus_stamp_q;

  logic      [NUM_INPUT_PAIRS-1:0]              credit_ok;
  logic      [NUM_INPUT_PAIRS-1:0]              queue_request;
  pair_t                                        bypass_pair;
  logic                                         bypass_allowed;
  classes_t                                     class_positive;

  // Credits and blocked bits cross the row in a wire budget of their own, so
  // they land in flops before any logic. A blocked bit therefore acts one
  // cycle later, and a blocked VC can take one more shared slot, which the
  // shared pool covers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q  <= '0;
      blocked_q <= '0;
    end else begin
      credit_q  <= rowbuf_input_credit;
      blocked_q <= rowbuf_input_blocked;
    end
  end

  // Row buffer credit rule: the reserved slot, or a shared slot for a VC
  // that is not blocked. A landed credit counts as returned already, which
  // keeps the landing flop out of the credit loop. The pool never holds more
  // than its size, so a full pool has room again exactly when a credit of
  // this cycle frees a shared slot.
  for (genvar column = 0; column < TILE_COLS; column++) begin : g_credit
    logic [NUM_VCS-1:0] frees_shared;
    logic               shared_room;

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_frees
      assign frees_shared[vc] = credit_q[column][vc] && (int'(occupancy_q[column][vc]) > 1);
    end

    assign shared_room = (int'(shared_q[column]) < SHARED_SLOTS) || (|frees_shared);

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign credit_ok[column*NUM_VCS+vc] = (occupancy_q[column][vc] == '0)
          || ((int'(occupancy_q[column][vc]) == 1) && credit_q[column][vc])
          || (shared_room && !blocked_q[column*NUM_VCS+vc]);
    end
  end

  // Wait of every head at a list front. A count restarts after its head is
  // read, so a head right behind a one-flit packet starts from zero. The
  // clear lands a cycle after the pick, so the row-bus stamp still reads the
  // count of the head that left.
  logic [NUM_LISTS-1:0]            head_waiting;
  logic [NUM_LISTS-1:0]            escalated;
  logic [NUM_LISTS-1:0][AGE_W-1:0] wait_count;
  logic [NUM_LISTS-1:0]            head_left;

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_wait
    localparam int PAIR = l / NUM_SCLASSES;
    localparam sclass_t CLASS = sclass_t'(l % NUM_SCLASSES);

    assign head_waiting[l] = buffer_arbiter_list_valid[l]
        && !(lock_valid_q[PAIR] && (lock_class_q[PAIR] == CLASS));
    assign head_left[l] = staged_valid_q && (staged_list_q == list_t'(l));

    // The wait starts here at the input, so there is no stamp to compare
    klv_escalation_check #(
        .STAMPED(1'b0)
    ) u_wait (
        .clk       (clk),
        .rst_n     (rst_n),
        .waiting   (head_waiting[l]),
        .clear     (!head_waiting[l] || head_left[l]),
        .threshold (cfg_age_threshold),
        .age_cutoff(age_clock),
        .stamp     (age_clock),
        .escalated (escalated[l]),
        .count     (wait_count[l])
    );
  end

  // Packet pick per pair, and what each pair would send
  assign bypass_pair = pair_t'({
    column_t'(buffer_arbiter_bypass_flit.out_port), buffer_arbiter_bypass_flit.vc
  });
  // The bypass takes the row bus only when no queue front asks for it and no
  // pick is in flight, so it never waits on the pick over the pairs
  assign bypass_allowed = buffer_arbiter_bypass_valid && !staged_valid_q && !read_stage_valid_q
      && !(|queue_request) && !fault_input_flush;

  logic    [NUM_INPUT_PAIRS-1:0] ram_request;
  logic    [NUM_INPUT_PAIRS-1:0] bypass_request;
  logic    [NUM_INPUT_PAIRS-1:0] error_tail_request;
  logic    [NUM_INPUT_PAIRS-1:0] request;
  logic    [NUM_INPUT_PAIRS-1:0] request_tail;
  sclass_t [NUM_INPUT_PAIRS-1:0] request_class;
  logic    [NUM_INPUT_PAIRS-1:0] urgent;

  for (genvar p = 0; p < NUM_INPUT_PAIRS; p++) begin : g_pair
    localparam int FIRST = p * NUM_SCLASSES;

    classes_t candidate;
    classes_t candidate_escalated;
    classes_t candidate_positive;
    classes_t choice_set;
    sclass_t  next_class;
    logic     next_valid;
    logic     owner;
    list_t    open_list;
    list_t    next_list;
    logic     bypass_fits;

    assign candidate = buffer_arbiter_list_valid[FIRST+:NUM_SCLASSES];
    assign candidate_escalated = candidate & escalated[FIRST+:NUM_SCLASSES];
    assign candidate_positive = candidate & class_positive;

    // Escalated heads, then classes with deficit left, then the lowest class
    always_comb begin
      if (candidate_escalated != '0) begin
        choice_set = candidate_escalated;
      end else if (candidate_positive != '0) begin
        choice_set = candidate_positive;
      end else begin
        choice_set = candidate;
      end
      next_class = '0;
      for (int c = NUM_SCLASSES - 1; c >= 0; c--) begin
        if (choice_set[c]) begin
          next_class = sclass_t'(c);
        end
      end
    end

    assign next_valid = !lock_valid_q[p] && (candidate != '0);
    assign owner = lock_valid_q[p] && !error_tail_q[p];
    assign open_list = list_t'({pair_t'(p), lock_class_q[p]});
    assign next_list = list_t'({pair_t'(p), next_class});

    assign ram_request[p] = credit_ok[p]
        && (owner ? buffer_arbiter_list_valid[open_list] : next_valid);

    // A head takes the bypass only into a pair with nothing queued, and a
    // body flit only behind its own packet
    assign bypass_fits = buffer_arbiter_bypass_flit.head ? (!lock_valid_q[p] && (candidate == '0))
        : (owner && (lock_class_q[p] == buffer_arbiter_bypass_flit.sclass)
           && !buffer_arbiter_list_valid[open_list]);
    assign bypass_request[p] = bypass_allowed && (bypass_pair == pair_t'(p)) && bypass_fits
        && credit_ok[p];

    assign error_tail_request[p] = error_tail_q[p] && credit_ok[p];
    assign queue_request[p] = ram_request[p] || error_tail_request[p];
    assign request[p] = queue_request[p] && !fault_input_flush;

    always_comb begin
      if (error_tail_request[p]) begin
        request_tail[p]  = 1'b1;
        request_class[p] = lock_class_q[p];
      end else if (lock_valid_q[p]) begin
        request_tail[p]  = buffer_arbiter_list_tail[open_list];
        request_class[p] = lock_class_q[p];
      end else begin
        request_tail[p]  = buffer_arbiter_list_tail[next_list];
        request_class[p] = next_class;
      end
    end

    // An escalated head lifts the open packet it waits behind
    assign urgent[p] = |escalated[FIRST+:NUM_SCLASSES];
  end

  // Class standing, charged per flit sent. A class is active while one of
  // its heads waits or one of its packets is open, both from flops, because
  // the packet pick itself depends on the standing.
  classes_t                            class_waiting;
  logic     [NUM_INPUT_PAIRS-1:0]      grant;
  logic                                grant_valid;
  pair_t                               grant_index;
  logic     [NUM_INPUT_PAIRS-1:0][1:0] standing;
  logic                                pick_bypass;
  sclass_t                             pick_class;
  logic                                charge_valid;
  sclass_t                             charge_class;

  always_comb begin
    class_waiting = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (head_waiting[l]) begin
        class_waiting[l%NUM_SCLASSES] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_INPUT_PAIRS; p++) begin
      if (lock_valid_q[p]) begin
        class_waiting[lock_class_q[p]] = 1'b1;
      end
    end
    if (buffer_arbiter_bypass_valid && buffer_arbiter_bypass_flit.head) begin
      class_waiting[buffer_arbiter_bypass_flit.sclass] = 1'b1;
    end
  end

  // The weights are taken from a register of our own, so that the refill
  // add starts at a flop and not at the configuration wires
  logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] class_weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_weight_q <= '0;
    end else begin
      class_weight_q <= cfg_class_weight;
    end
  end

  klv_deficit_counters #(
      .NUM_CLASSES(NUM_SCLASSES),
      .WEIGHT_W   (WEIGHT_W)
  ) u_deficit (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_waiting (class_waiting),
      .weight        (class_weight_q),
      .charge_valid  (charge_valid),
      .charge_class  (charge_class),
      .class_positive(class_positive)
  );

  for (genvar p = 0; p < NUM_INPUT_PAIRS; p++) begin : g_standing
    assign standing[p] = {urgent[p], class_positive[request_class[p]]};
  end

  klv_prio_arbiter #(
      .N        (NUM_INPUT_PAIRS),
      .NUM_PRIOS(4)
  ) u_pair_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .prio       (standing),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Pick decode. The pair arbiter sees queue fronts and error tails only.
  logic                       pick_ram;
  logic                       pick_error_tail;
  logic [NUM_INPUT_PAIRS-1:0] send;

  assign pick_ram = |(grant & ram_request);
  assign pick_bypass = |bypass_request;
  assign pick_error_tail = |(grant & error_tail_request);
  assign send = grant | bypass_request;
  assign charge_valid = grant_valid || pick_bypass;
  assign charge_class = pick_bypass ? buffer_arbiter_bypass_flit.sclass : pick_class;

  // The class of the pick is an OR over the one-hot grant, in parallel with
  // the index, rather than a select by the index
  always_comb begin
    pick_class = '0;
    for (int p = 0; p < NUM_INPUT_PAIRS; p++) begin
      pick_class = pick_class | (request_class[p] & {SCLASS_W{grant[p]}});
    end
  end

  assign arbiter_buffer_pop = pick_ram;
  assign arbiter_buffer_pop_list = list_t'({grant_index, pick_class});
  assign arbiter_buffer_bypass = pick_bypass;

  // Early list. In a cycle without a pick an open packet with a flit queued
  // is waiting for row-buffer credit. When its list is the only non-empty
  // one we name it, so that its restart is read on the edge after its pick.
  // This is what keeps a follower that waited behind an owner of the same
  // input on time. With other lists queued, a three-edge pick right behind
  // the early ones would leave the row bus idle for a cycle, so we name none.
  logic  pick_early;
  logic  early_found;
  list_t early_list;

  assign pick_early = pick_ram && buffer_arbiter_early_valid
      && (arbiter_buffer_pop_list == buffer_arbiter_early_list);

  always_comb begin
    early_found = 1'b0;
    early_list  = '0;
    for (int p = NUM_INPUT_PAIRS - 1; p >= 0; p--) begin
      if (lock_valid_q[p] && !error_tail_q[p]
          && buffer_arbiter_list_valid[list_t'({pair_t'(p), lock_class_q[p]})]) begin
        early_found = 1'b1;
        early_list  = list_t'({pair_t'(p), lock_class_q[p]});
      end
    end
  end

  assign arbiter_buffer_early_valid = early_found && !grant_valid && !fault_input_flush
      && (buffer_arbiter_list_valid == (NUM_LISTS'(1) << early_list));
  assign arbiter_buffer_early_list = early_list;

  // Heads reach the row bus from the bypass or from the RAM read
  logic  route_capture;
  pair_t route_pair;
  port_t route_port;
  vc_t   route_out_vc;

  assign route_capture = (pick_bypass && buffer_arbiter_bypass_flit.head)
      || (buffer_arbiter_read_valid && buffer_arbiter_read_flit.head);
  assign route_pair = pick_bypass ? bypass_pair
                    : (staged_early_q ? staged_pair_q : read_stage_pair_q);
  assign route_port = pick_bypass ? buffer_arbiter_bypass_flit.out_port
                                  : buffer_arbiter_read_flit.out_port;
  assign route_out_vc = pick_bypass ? buffer_arbiter_bypass_flit.out_vc
                                    : buffer_arbiter_read_flit.out_vc;

  // Locks and pending error tails
  for (genvar p = 0; p < NUM_INPUT_PAIRS; p++) begin : g_lock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_valid_q[p] <= 1'b0;
        lock_class_q[p] <= '0;
      end else if (bypass_request[p]) begin
        lock_valid_q[p] <= !buffer_arbiter_bypass_flit.tail;
        if (!lock_valid_q[p]) begin
          lock_class_q[p] <= buffer_arbiter_bypass_flit.sclass;
        end
      end else if (grant[p]) begin
        lock_valid_q[p] <= !request_tail[p];
        if (!lock_valid_q[p]) begin
          lock_class_q[p] <= request_class[p];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_tail_q[p] <= 1'b0;
      end else if (fault_input_flush) begin
        error_tail_q[p] <= error_tail_q[p] || lock_valid_q[p];
      end else if (buffer_arbiter_error_tail[p/NUM_VCS][p%NUM_VCS]) begin
        error_tail_q[p] <= 1'b1;
      end else if (grant[p] && error_tail_request[p]) begin
        error_tail_q[p] <= 1'b0;
      end
    end

    // Route of the open packet for its error tail, from the head as it goes
    // to the row bus
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_port_q[p]   <= '0;
        lock_out_vc_q[p] <= '0;
      end else if (route_capture && (route_pair == pair_t'(p))) begin
        lock_port_q[p]   <= route_port;
        lock_out_vc_q[p] <= route_out_vc;
      end
    end
  end

  // Row buffer occupancy. Both possible next counts are formed before the
  // grant, which then only selects between them.
  for (genvar column = 0; column < TILE_COLS; column++) begin : g_occupancy
    logic   [NUM_VCS-1:0] give_shared;
    logic   [NUM_VCS-1:0] adjust;
    logic   [NUM_VCS-1:0] send_here;
    logic   [ GIVE_W-1:0] give_count;
    count_t               shared_base;
    logic                 take_shared;

    assign send_here = send[column*NUM_VCS+:NUM_VCS];

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic   credit;
      count_t count_up;
      count_t count_down;

      assign credit = credit_q[column][vc];
      assign count_up = credit ? occupancy_q[column][vc] : occupancy_q[column][vc] + count_t'(1);
      assign count_down = occupancy_q[column][vc] - count_t'(1);

      // A credit frees a shared slot while the VC holds more than one flit,
      // and a send takes one while it holds any. Adjust undoes this VC's
      // give when it also sends.
      assign give_shared[vc] = credit && (int'(occupancy_q[column][vc]) > 1);
      assign adjust[vc] = give_shared[vc] || (!credit && (occupancy_q[column][vc] != '0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occupancy_q[column][vc] <= '0;
        end else if (send_here[vc] || credit) begin
          occupancy_q[column][vc] <= send_here[vc] ? count_up : count_down;
        end
      end
    end

    klv_popcount #(
        .N(NUM_VCS)
    ) u_give_count (
        .in   (give_shared),
        .count(give_count)
    );

    assign shared_base = shared_q[column] - count_t'(give_count);
    assign take_shared = |(send_here & adjust);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shared_q[column] <= '0;
      end else if (take_shared || (|give_shared)) begin
        shared_q[column] <= take_shared ? shared_base + count_t'(1) : shared_base;
      end
    end
  end

  // Picks in flight. The stamp of a head read from the RAM is taken at the
  // read address, before its wait count clears, and waits beside the read.
  // An early pick has its data at the read address stage already.
  logic early_read;

  assign early_read = staged_valid_q && staged_early_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
      staged_early_q <= 1'b0;
      staged_pair_q  <= '0;
      staged_list_q  <= '0;
    end else begin
      staged_valid_q <= pick_ram || pick_error_tail;
      staged_early_q <= pick_early;
      if (pick_ram || pick_error_tail) begin
        staged_pair_q <= grant_index;
        staged_list_q <= arbiter_buffer_pop_list;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_valid_q <= 1'b0;
      read_stage_pair_q  <= '0;
      read_stage_class_q <= '0;
      read_stage_stamp_q <= '0;
    end else begin
      read_stage_valid_q <= staged_valid_q && !staged_early_q;
      if (staged_valid_q) begin
        read_stage_pair_q  <= staged_pair_q;
        read_stage_class_q <= sclass_t'(staged_list_q);
        read_stage_stamp_q <= age_clock - stamp_t'(wait_count[staged_list_q]);
      end
    end
  end

  int_flit_t error_tail_flit;

  always_comb begin
    error_tail_flit = '0;
    error_tail_flit.tail = 1'b1;
    error_tail_flit.poison = 1'b1;
    error_tail_flit.vc = vc_t'(read_stage_pair_q);
    error_tail_flit.out_vc = lock_out_vc_q[read_stage_pair_q];
    error_tail_flit.out_port = lock_port_q[read_stage_pair_q];
    error_tail_flit.sclass = read_stage_class_q;
  end

  // Row bus register. The data select uses registered state only, so the
  // pick drives the valid flop and not the wide data flops.
  logic      rowbus_valid_next;
  logic      rowbus_load;
  int_flit_t rowbus_next;
  stamp_t    rowbus_stamp_next;

  assign rowbus_valid_next = pick_bypass || read_stage_valid_q || early_read;
  assign rowbus_load = buffer_arbiter_bypass_valid || read_stage_valid_q || early_read;

  always_comb begin
    if (buffer_arbiter_read_valid) begin
      rowbus_next = buffer_arbiter_read_flit;
    end else if (read_stage_valid_q) begin
      rowbus_next = error_tail_flit;
    end else begin
      rowbus_next = buffer_arbiter_bypass_flit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowbus_valid_q <= 1'b0;
    end else begin
      rowbus_valid_q <= rowbus_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rowbus_load) begin
      rowbus_flit_q <= rowbus_next;
    end
  end

  // Stamp of the cycle the head reached its list front; a bypass head has
  // not waited
  always_comb begin
    if (early_read) begin
      rowbus_stamp_next = age_clock - stamp_t'(wait_count[staged_list_q]);
    end else if (buffer_arbiter_read_valid) begin
      rowbus_stamp_next = read_stage_stamp_q;
    end else begin
      rowbus_stamp_next = age_clock;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowbus_stamp_q <= '0;
    end else if (rowbus_load) begin
      rowbus_stamp_q <= rowbus_stamp_next;
    end
  end

  // Lift per (column, VC) while an escalated head of the pair waits for
  // row-buffer credit, so that the tile lifts what holds those slots
  logic [NUM_INPUT_PAIRS-1:0] lift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_q <= '0;
    end else begin
      lift_q <= urgent & ~credit_ok & {NUM_INPUT_PAIRS{!fault_input_flush}};
    end
  end

  assign rowbus_lift        = lift_q;
  assign input_rowbus_valid = rowbus_valid_q;
  assign input_rowbus_flit  = rowbus_flit_q;
  assign input_rowbus_stamp = rowbus_stamp_q;

endmodule
