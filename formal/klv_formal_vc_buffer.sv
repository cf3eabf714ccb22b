// Formal harness of the VC buffer: two tracked flits through one queue
//
// The stimulus is legalised here, so the proof needs no assumption beyond
// reset: a write waits for a free slot and a read only takes a queue that
// holds a flit or is written in the same cycle. A shadow count per queue
// gives each tracked flit the number of flits ahead of it, and the flit must
// appear on the read port, with its data and metadata, exactly when that
// number runs out. The second flit is picked while the first still waits, so
// the same check also proves that the two leave in order. In simulation
// tracking starts over once both have left, which gives a run many checks.
module klv_formal_vc_buffer #(
    parameter  int DEPTH      = 4,
    parameter  int NUM_QUEUES = 2,
    parameter  int WIDTH      = 2,
    parameter  int META_W     = 1,
    localparam int QUEUE_W    = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               write_request,
    input logic [QUEUE_W-1:0] write_queue,
    input logic [ META_W-1:0] write_meta,
    input logic [  WIDTH-1:0] write_data,
    input logic               read_request,
    input logic [QUEUE_W-1:0] read_queue,
    input logic               track_first,
    input logic               track_second
);

  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);

  // The solver picks the tracked flits freely and needs no restart, which
  // would only slow the proof down
`ifdef FORMAL
  localparam bit REARM = 1'b0;
`else
  localparam bit REARM = 1'b1;
`endif

  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_WAITING = 2'd1,
    TRACK_LEFT    = 2'd2
  } track_state_e;

  typedef struct packed {
    track_state_e       state;
    logic [COUNT_W-1:0] ahead;
    logic [WIDTH-1:0]   data;
    logic [META_W-1:0]  meta;
    logic               check;
  } tracked_flit_t;

  logic                                        write_valid;
  logic                                        read_valid;
  logic          [NUM_QUEUES-1:0]              front_valid;
  logic          [NUM_QUEUES-1:0][ META_W-1:0] front_meta;
  logic          [     WIDTH-1:0]              read_data;
  logic          [    META_W-1:0]              read_meta;
  logic          [NUM_QUEUES-1:0][COUNT_W-1:0] occupancy;

  logic          [NUM_QUEUES-1:0][COUNT_W-1:0] model_count_q;
  logic          [     COUNT_W:0]              model_total;
  logic          [NUM_QUEUES-1:0]              model_front;
  logic          [   QUEUE_W-1:0]              tracked_queue_q;
  tracked_flit_t                               first_q;
  tracked_flit_t                               second_q;
  tracked_flit_t                               first_next;
  tracked_flit_t                               second_next;
  logic                                        pick_first;
  logic                                        pick_second;
  logic                                        tracked_read;

  // Legal stimulus
  always_comb begin
    model_total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_total = model_total + (COUNT_W + 1)'(model_count_q[q]);
    end
  end

  assign write_valid = write_request && (model_total < (COUNT_W + 1)'(DEPTH));
  assign read_valid  = read_request
                       && ((model_count_q[read_queue] != '0)
                           || (write_valid && (write_queue == read_queue)));

  klv_vc_buffer #(
      .DEPTH      (DEPTH),
      .NUM_QUEUES (NUM_QUEUES),
      .WIDTH      (WIDTH),
      .META_W     (META_W),
      .READ_BYPASS(1'b1)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_queue(write_queue),
      .write_meta (write_meta),
      .write_data (write_data),
      .front_valid(front_valid),
      .front_meta (front_meta),
      .read_valid (read_valid),
      .read_queue (read_queue),
      .read_data  (read_data),
      .read_meta  (read_meta),
      .occupancy  (occupancy)
  );

  // Shadow occupancy
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_model
    logic write_hit;
    logic read_hit;

    assign write_hit = write_valid && (write_queue == QUEUE_W'(q));
    assign read_hit = read_valid && (read_queue == QUEUE_W'(q));
    assign model_front[q] = (model_count_q[q] != '0) || write_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_count_q[q] <= '0;
      end else if (write_hit != read_hit) begin
        model_count_q[q] <= write_hit ? model_count_q[q] + ONE : model_count_q[q] - ONE;
      end
    end
  end

  // Tracked flits
  assign pick_first = track_first && write_valid
                      && (REARM ? (first_q.state != TRACK_WAITING) && (second_q.state != TRACK_WAITING)
                                : (first_q.state == TRACK_IDLE));
  assign pick_second = track_second && write_valid && (write_queue == tracked_queue_q)
                       && (first_q.state == TRACK_WAITING) && (second_q.state == TRACK_IDLE);
  assign tracked_read = read_valid && (read_queue == tracked_queue_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_queue_q <= '0;
    end else if (pick_first) begin
      tracked_queue_q <= write_queue;
    end
  end

  // A picked flit has the queue's whole count ahead of it, less one when
  // the queue is read in the same cycle. With nothing ahead, that read is
  // the flit itself passing straight through.
  function automatic tracked_flit_t track_step(input tracked_flit_t flit, input logic pick,
                                               input logic [COUNT_W-1:0] count, input logic read);
    tracked_flit_t next;
    next = flit;
    next.check = 1'b0;
    if (pick) begin
      next.data = write_data;
      next.meta = write_meta;
      if (read && count == '0) begin
        next.state = TRACK_LEFT;
        next.check = 1'b1;
      end else begin
        next.state = TRACK_WAITING;
        next.ahead = read ? count - ONE : count;
      end
    end else if (flit.state == TRACK_WAITING && read) begin
      if (flit.ahead == '0) begin
        next.state = TRACK_LEFT;
        next.check = 1'b1;
      end else begin
        next.ahead = flit.ahead - ONE;
      end
    end
    return next;
  endfunction

  assign first_next = track_step(
      first_q,
      pick_first,
      model_count_q[write_queue],
      pick_first ? read_valid && (read_queue == write_queue) : tracked_read
  );
  assign second_next = track_step(
      second_q, pick_second, model_count_q[tracked_queue_q], tracked_read
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '{state: TRACK_IDLE, ahead: '0, data: '0, meta: '0, check: 1'b0};
      second_q <= '{state: TRACK_IDLE, ahead: '0, data: '0, meta: '0, check: 1'b0};
    end else begin
      first_q  <= first_next;
      second_q <= second_next;
      if (pick_first) begin
        second_q.state <= TRACK_IDLE;
      end
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      occupancy_matches : assert (occupancy == model_count_q);
      front_matches : assert (front_valid == model_front);
      first_data : assert (!first_q.check || (read_data == first_q.data));
      first_meta : assert (!first_q.check || (read_meta == first_q.meta));
      second_data : assert (!second_q.check || (read_data == second_q.data));
      second_meta : assert (!second_q.check || (read_meta == second_q.meta));
      first_front :
      assert (!(first_q.state == TRACK_WAITING && first_q.ahead == '0)
                            || (front_meta[tracked_queue_q] == first_q.meta));
      second_after_first :
      assert (!(second_q.state == TRACK_WAITING)
                                   || (first_q.state == TRACK_LEFT)
                                   || (second_q.ahead > first_q.ahead));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (second_q.check && first_q.state == TRACK_LEFT);
    end
  end
`endif

endmodule
