// Row-bus arbiter: one flit per cycle from the 32 input queues to the row
//
// Every queue front that its VC lock and row-buffer credit allow requests,
// and a deficit-weighted arbiter over the (VC, class) queues picks one per
// cycle: escalated heads and the packets that hold their VC locks first, then
// classes with deficit left, round robin among equals.
// A pick from the RAM, or a synthesized error tail, lands on the row bus two
// edges later. A flit written into an empty queue can instead be picked in
// its write cycle and land one edge later, when no two-edge pick holds that edge.
module klv_rowbus_arbiter
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fault_input_flush,

    // Input buffer
    input  logic      [NUM_QUEUES-1:0]            buffer_arbiter_front_valid,
    input  logic      [NUM_QUEUES-1:0]            buffer_arbiter_front_head,
    input  logic      [NUM_QUEUES-1:0]            buffer_arbiter_front_tail,
    input  logic      [NUM_QUEUES-1:0][COL_W-1:0] buffer_arbiter_front_column,
    input  logic                                  buffer_arbiter_bypass_valid,
    input  int_flit_t                             buffer_arbiter_bypass_flit,
    input  logic      [   NUM_VCS-1:0]            buffer_arbiter_error_tail,
    input  logic                                  buffer_arbiter_read_valid,
    input  int_flit_t                             buffer_arbiter_read_flit,
    output logic      [NUM_QUEUES-1:0]            arbiter_buffer_pop,
    output logic                                  arbiter_buffer_bypass,

    // Arbitration configuration
    input logic   [NUM_SCLASSES-1:0][WEIGHT_W-1:0] cfg_class_weight,
    input logic   [       AGE_W-1:0]               cfg_age_threshold,
    input stamp_t                                  age_clock,

    // Row buffers of the tiles in this row
    input logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit,
    input logic [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked,

    // Row bus
    output logic      input_rowbus_valid,
    output int_flit_t input_rowbus_flit,
    output stamp_t    input_rowbus_stamp
);

  localparam int SHARED_SLOTS = RBUF_DEPTH - NUM_VCS;
  localparam int GIVE_W = $clog2(NUM_VCS + 1);

  typedef logic [COL_W-1:0] column_t;
  typedef logic [RBUF_CNT_W-1:0] count_t;
  typedef logic [NUM_SCLASSES-1:0] classes_t;

  // Row buffer occupancy per tile column and VC
  count_t    [ TILE_COLS-1:0][  NUM_VCS-1:0] occupancy_q;
  count_t    [ TILE_COLS-1:0]                shared_q;

  // VC locks, head to tail
  logic      [   NUM_VCS-1:0]                lock_valid_q;
  sclass_t   [   NUM_VCS-1:0]                lock_class_q;
  column_t   [   NUM_VCS-1:0]                lock_column_q;
  port_t     [   NUM_VCS-1:0]                lock_port_q;
  vc_t       [   NUM_VCS-1:0]                lock_out_vc_q;
  logic      [   NUM_VCS-1:0]                error_tail_q;

  // Two-edge picks in flight
  logic                                      staged_valid_q;
  logic      [   QUEUE_W-1:0]                staged_queue_q;

  logic                                      rowbus_valid_q;
  int_flit_t                                 rowbus_flit_q;
  stamp_t                                    rowbus_stamp_q;

  logic      [ TILE_COLS-1:0][  NUM_VCS-1:0] credit_ok;
  logic      [   QUEUE_W-1:0]                bypass_queue;
  column_t                                   bypass_column;
  logic                                      bypass_allowed;

  // Requests and what each would send
  logic      [NUM_QUEUES-1:0]                ram_request;
  logic      [NUM_QUEUES-1:0]                bypass_request;
  logic      [NUM_QUEUES-1:0]                error_tail_request;
  logic      [NUM_QUEUES-1:0]                request;
  logic      [NUM_QUEUES-1:0]                request_head;
  logic      [NUM_QUEUES-1:0]                request_tail;
  column_t   [NUM_QUEUES-1:0]                request_column;
  logic      [NUM_QUEUES-1:0][TILE_COLS-1:0] request_column_hit;


  logic      [NUM_QUEUES-1:0]                grant;
  logic                                      grant_valid;
  logic      [   QUEUE_W-1:0]                grant_index;

  // The pick, per VC and per row buffer
  logic                                      pick_ram;
  logic                                      pick_bypass;
  logic                                      pick_error_tail;
  logic      [   NUM_VCS-1:0]                vc_pick;
  logic      [   NUM_VCS-1:0]                vc_head;
  logic      [   NUM_VCS-1:0]                vc_tail;
  logic      [   NUM_VCS-1:0]                vc_error_tail;
  sclass_t   [   NUM_VCS-1:0]                vc_class;
  column_t   [   NUM_VCS-1:0]                vc_column;
  logic      [ TILE_COLS-1:0][  NUM_VCS-1:0] send;

  vc_t                                       staged_vc;
  int_flit_t                                 error_tail_flit;
  logic                                      route_capture;
  vc_t                                       route_vc;
  port_t                                     route_port;
  vc_t                                       route_out_vc;
  logic                                      rowbus_valid_next;
  logic                                      rowbus_load;
  int_flit_t                                 rowbus_next;
  stamp_t                                    rowbus_stamp_next;

  // Escalation and class standing
  logic      [NUM_QUEUES-1:0]                head_waiting;
  logic      [NUM_QUEUES-1:0]                escalated;
  logic      [NUM_QUEUES-1:0][    AGE_W-1:0] wait_count;
  logic      [NUM_QUEUES-1:0]                head_left;
  logic      [   NUM_VCS-1:0]                lock_lifted;
  logic      [NUM_QUEUES-1:0]                urgent;
  sclass_t   [NUM_QUEUES-1:0]                request_class;
  classes_t                                  class_waiting;

  // Row buffer credit rule: the reserved slot, or a shared slot for a VC
  // that is not blocked
  for (genvar column = 0; column < TILE_COLS; column++) begin : g_credit
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign credit_ok[column][vc] = (occupancy_q[column][vc] == '0)
          || ((int'(shared_q[column]) < SHARED_SLOTS) && !rowbuf_input_blocked[column][vc]);
    end
  end

  // Requests
  assign bypass_queue   = {buffer_arbiter_bypass_flit.vc, buffer_arbiter_bypass_flit.sclass};
  assign bypass_column  = column_t'(buffer_arbiter_bypass_flit.out_port);
  assign bypass_allowed = buffer_arbiter_bypass_valid && !staged_valid_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_request
    localparam int VC = q >> SCLASS_W;
    localparam sclass_t CLASS = sclass_t'(q);

    logic owner;
    logic ram_flit_ok;
    logic bypass_flit_ok;

    // A head needs a free VC, any other flit must belong to the owner
    assign owner = lock_valid_q[VC] && (lock_class_q[VC] == CLASS) && !error_tail_q[VC];
    assign ram_flit_ok = buffer_arbiter_front_head[q] ? !lock_valid_q[VC] : owner;
    assign bypass_flit_ok = buffer_arbiter_bypass_flit.head ? !lock_valid_q[VC] : owner;

    assign ram_request[q] = buffer_arbiter_front_valid[q] && ram_flit_ok
        && credit_ok[buffer_arbiter_front_column[q]][VC];
    assign bypass_request[q] = bypass_allowed && (bypass_queue == QUEUE_W'(q)) && bypass_flit_ok
        && credit_ok[bypass_column][VC];
    assign error_tail_request[q] = error_tail_q[VC] && (lock_class_q[VC] == CLASS)
        && credit_ok[lock_column_q[VC]][VC];
    assign request[q] = (ram_request[q] || bypass_request[q] || error_tail_request[q])
        && !fault_input_flush;

    // Decided before the grant, so that the grant only selects
    always_comb begin
      if (bypass_request[q]) begin
        request_head[q]   = buffer_arbiter_bypass_flit.head;
        request_tail[q]   = buffer_arbiter_bypass_flit.tail;
        request_column[q] = bypass_column;
      end else if (error_tail_request[q]) begin
        request_head[q]   = 1'b0;
        request_tail[q]   = 1'b1;
        request_column[q] = lock_column_q[VC];
      end else begin
        request_head[q]   = buffer_arbiter_front_head[q];
        request_tail[q]   = buffer_arbiter_front_tail[q];
        request_column[q] = buffer_arbiter_front_column[q];
      end
    end

    for (genvar column = 0; column < TILE_COLS; column++) begin : g_column
      assign request_column_hit[q][column] = (request_column[q] == column_t'(column));
    end
  end

  // Wait of every head at a queue front. An escalated head lifts the packet
  // that holds its VC lock. A count restarts after its front is read, so a
  // head right behind a one-flit packet starts from zero. The clear lands a
  // cycle after the pick, so the row-bus stamp still reads the count of the
  // head that left.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_wait
    assign head_waiting[q]  = buffer_arbiter_front_valid[q] && buffer_arbiter_front_head[q];
    assign request_class[q] = sclass_t'(q);
    assign head_left[q]     = staged_valid_q && (staged_queue_q == QUEUE_W'(q));

    klv_wait_counter #(
        .W(AGE_W)
    ) u_wait (
        .clk      (clk),
        .rst_n    (rst_n),
        .waiting  (head_waiting[q]),
        .clear    (!head_waiting[q] || head_left[q]),
        .threshold(cfg_age_threshold),
        .escalated(escalated[q]),
        .count    (wait_count[q])
    );
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_lift
    assign lock_lifted[vc] = |escalated[vc*NUM_SCLASSES+:NUM_SCLASSES];
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_urgent
    localparam int VC = q >> SCLASS_W;
    assign urgent[q] = escalated[q]
        || (lock_lifted[VC] && lock_valid_q[VC] && (lock_class_q[VC] == sclass_t'(q)));
  end

  always_comb begin
    class_waiting = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (head_waiting[q]) begin
        class_waiting[request_class[q]] = 1'b1;
      end
    end
    if (buffer_arbiter_bypass_valid && buffer_arbiter_bypass_flit.head) begin
      class_waiting[buffer_arbiter_bypass_flit.sclass] = 1'b1;
    end
  end

  // Class-weighted pick over the queues, charged per flit sent
  klv_dwrr_arbiter #(
      .N          (NUM_QUEUES),
      .NUM_CLASSES(NUM_SCLASSES),
      .WEIGHT_W   (WEIGHT_W)
  ) u_queue_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (request),
      .req_class    (request_class),
      .urgent       (urgent),
      .class_waiting(class_waiting),
      .weight       (cfg_class_weight),
      .charge_valid (grant_valid),
      .charge_class (sclass_t'(grant_index)),
      .advance      (grant_valid),
      .grant        (grant),
      .grant_valid  (grant_valid),
      .grant_index  (grant_index)
  );

  // Pick decode
  assign pick_ram = |(grant & ram_request);
  assign pick_bypass = |(grant & bypass_request);
  assign pick_error_tail = |(grant & error_tail_request);

  assign arbiter_buffer_pop = grant & ram_request;
  assign arbiter_buffer_bypass = pick_bypass;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_pick
    localparam int FIRST = vc * NUM_SCLASSES;

    logic [NUM_SCLASSES-1:0] class_grant;

    assign class_grant = grant[FIRST+:NUM_SCLASSES];
    assign vc_pick[vc] = |class_grant;
    assign vc_head[vc] = |(class_grant & request_head[FIRST+:NUM_SCLASSES]);
    assign vc_tail[vc] = |(class_grant & request_tail[FIRST+:NUM_SCLASSES]);
    assign vc_error_tail[vc] = |(class_grant & error_tail_request[FIRST+:NUM_SCLASSES]);

    always_comb begin
      vc_class[vc]  = '0;
      vc_column[vc] = '0;
      for (int class_index = 0; class_index < NUM_SCLASSES; class_index++) begin
        if (class_grant[class_index]) begin
          vc_class[vc]  = vc_class[vc] | sclass_t'(class_index);
          vc_column[vc] = vc_column[vc] | request_column[FIRST+class_index];
        end
      end
    end

    for (genvar column = 0; column < TILE_COLS; column++) begin : g_send
      logic [NUM_SCLASSES-1:0] class_hit;

      for (genvar class_index = 0; class_index < NUM_SCLASSES; class_index++) begin : g_class
        assign class_hit[class_index] = request_column_hit[FIRST+class_index][column];
      end

      assign send[column][vc] = |(class_grant & class_hit);
    end
  end

  // Heads reach the row bus from the bypass or from the RAM read
  assign route_capture = (pick_bypass && buffer_arbiter_bypass_flit.head)
      || (buffer_arbiter_read_valid && buffer_arbiter_read_flit.head);
  assign route_vc = pick_bypass ? buffer_arbiter_bypass_flit.vc : buffer_arbiter_read_flit.vc;
  assign route_port = pick_bypass ? buffer_arbiter_bypass_flit.out_port
                                  : buffer_arbiter_read_flit.out_port;
  assign route_out_vc = pick_bypass ? buffer_arbiter_bypass_flit.out_vc
                                    : buffer_arbiter_read_flit.out_vc;

  // Locks and pending error tails
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_lock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_valid_q[vc]  <= 1'b0;
        lock_class_q[vc]  <= '0;
        lock_column_q[vc] <= '0;
      end else if (vc_pick[vc]) begin
        lock_valid_q[vc] <= !vc_tail[vc];
        if (vc_head[vc]) begin
          lock_class_q[vc]  <= vc_class[vc];
          lock_column_q[vc] <= vc_column[vc];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_tail_q[vc] <= 1'b0;
      end else if (fault_input_flush) begin
        error_tail_q[vc] <= error_tail_q[vc] || lock_valid_q[vc];
      end else if (buffer_arbiter_error_tail[vc] || vc_error_tail[vc]) begin
        error_tail_q[vc] <= buffer_arbiter_error_tail[vc];
      end
    end

    // Route of the open packet for its error tail, from the head as it goes
    // to the row bus
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_port_q[vc]   <= '0;
        lock_out_vc_q[vc] <= '0;
      end else if (route_capture && (route_vc == vc_t'(vc))) begin
        lock_port_q[vc]   <= route_port;
        lock_out_vc_q[vc] <= route_out_vc;
      end
    end
  end

  // Row buffer occupancy. Both possible next counts are formed before the
  // grant, which then only selects between them.
  for (genvar column = 0; column < TILE_COLS; column++) begin : g_occupancy
    logic   [NUM_VCS-1:0] give_shared;
    logic   [NUM_VCS-1:0] adjust;
    logic   [ GIVE_W-1:0] give_count;
    count_t               shared_base;
    logic                 take_shared;

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      logic   credit;
      count_t count_up;
      count_t count_down;

      assign credit = rowbuf_input_credit[column][vc];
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
        end else if (send[column][vc] || credit) begin
          occupancy_q[column][vc] <= send[column][vc] ? count_up : count_down;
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
    assign take_shared = |(send[column] & adjust);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shared_q[column] <= '0;
      end else if (take_shared || (|give_shared)) begin
        shared_q[column] <= take_shared ? shared_base + count_t'(1) : shared_base;
      end
    end
  end

  // Second stage of two-edge picks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
      staged_queue_q <= '0;
    end else begin
      staged_valid_q <= pick_ram || pick_error_tail;
      if (pick_ram || pick_error_tail) begin
        staged_queue_q <= grant_index;
      end
    end
  end

  assign staged_vc = vc_t'(staged_queue_q >> SCLASS_W);

  always_comb begin
    error_tail_flit = '0;
    error_tail_flit.tail = 1'b1;
    error_tail_flit.poison = 1'b1;
    error_tail_flit.vc = staged_vc;
    error_tail_flit.out_vc = lock_out_vc_q[staged_vc];
    error_tail_flit.out_port = lock_port_q[staged_vc];
    error_tail_flit.sclass = sclass_t'(staged_queue_q);
  end

  // Row bus register. The data select uses registered state only, so the
  // pick drives the valid flop and not the wide data flops.
  assign rowbus_valid_next = pick_bypass || staged_valid_q;
  assign rowbus_load = buffer_arbiter_bypass_valid || staged_valid_q;

  always_comb begin
    if (buffer_arbiter_read_valid) begin
      rowbus_next = buffer_arbiter_read_flit;
    end else if (staged_valid_q) begin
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

  // Stamp of the cycle the head reached its queue front. A RAM pick is read
  // out one cycle after the grant, when its counter has counted that cycle
  // too; a bypass head has not waited.
  assign rowbus_stamp_next = buffer_arbiter_read_valid
      ? age_clock - stamp_t'(wait_count[staged_queue_q]) : age_clock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowbus_stamp_q <= '0;
    end else if (rowbus_load) begin
      rowbus_stamp_q <= rowbus_stamp_next;
    end
  end

  assign input_rowbus_valid = rowbus_valid_q;
  assign input_rowbus_flit  = rowbus_flit_q;
  assign input_rowbus_stamp = rowbus_stamp_q;

endmodule
