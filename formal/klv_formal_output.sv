// Formal harness of one output port: allocator and port
//
// Each column buffer queue is modelled by its front only, which holds until
// it is read and whose head flag follows from the last tail read, so every
// queue carries well-formed packets. A queue holds one flit, so nothing
// stands behind a front that the allocator has picked and not yet read. A
// flit carries its row and VC in its two low data bits, which lets us check
// ownership on the link itself. The downstream router is a buffer of ALLOT
// flits per VC that drains at will and returns one credit per drained flit. With LINK_TOGGLE set the link may
// drop at any cycle, the partner then forgets its buffer and open packets,
// and only the ownership checks apply. Packets keep one service class and
// are at most MAX_LEN flits long, and the age threshold is AGE_THRESHOLD, so
// that a body flit with a credit has a bound, BODY_WAIT_MAX, on the cycles it
// can be passed over; the requester counts and the classes queued behind
// each front are free.
module klv_formal_output
  import klv_pkg::*;
#(
    parameter int ALLOT         = 4,
    parameter bit LINK_TOGGLE   = 1'b0,
    parameter int MAX_LEN       = 4,
    parameter int AGE_THRESHOLD = 6,
    parameter int BODY_WAIT_MAX = 24
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   link_request,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   arrive,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0]                   arrive_tail,
    input logic    [  NUM_VCS-1:0]                                drain,
    input logic    [  NUM_VCS-1:0]                                return_credit,
    input sclass_t [TILE_ROWS-1:0][NUM_VCS-1:0]                   arrive_class,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0][  REQCOUNT_W-1:0] reqcount,
    input logic    [TILE_ROWS-1:0][NUM_VCS-1:0][NUM_SCLASSES-1:0] queued
);

  localparam int HOLD_W = $clog2(ALLOT + 1);
  localparam int SUM_W = ALLOT_W + 1;
  localparam int WAIT_W = $clog2(BODY_WAIT_MAX + 2);
  localparam int LEN_W = $clog2(MAX_LEN + 1);
  localparam logic [HOLD_W-1:0] ONE = HOLD_W'(1);

  typedef logic [ROW_W-1:0] row_t;

  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_valid_q;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_tail_q;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 inside_packet_q;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_head;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_read;
  sclass_t    [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 front_class_q;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0][     LEN_W-1:0] arrived_len_q;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy;
  logic       [NUM_SCLASSES-1:0][WEIGHT_W-1:0]                 class_weight;
  logic       [     NUM_VCS-1:0]                               vc_waiting;
  logic                                                        buffer_busy;
  logic                                                        alloc_link_up;
  logic                                                        fault_starved;
  logic                                                        fault_activity;
  logic                                                        fault_busy;
  out_event_t                                                  port_event;

  logic       [   TILE_ROWS-1:0]                               alloc_buffer_read_valid;
  vc_t                                                         alloc_buffer_read_vc;
  logic                                                        alloc_port_grant_valid_s11;
  logic       [       ROW_W-1:0]                               alloc_port_grant_row_s11;
  vc_t                                                         alloc_port_grant_vc_s11;
  logic                                                        alloc_port_grant_tail_s11;
  logic                                                        alloc_port_grant_discard_s11;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 alloc_colbuf_credit;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 alloc_colbuf_blocked;
  logic       [     NUM_VCS-1:0]                               port_alloc_credit_ok;

  logic       [   TILE_ROWS-1:0][  FLIT_W-1:0]                 buffer_port_read_data;
  logic       [   TILE_ROWS-1:0]                               buffer_port_read_head;
  logic       [   TILE_ROWS-1:0]                               buffer_port_read_tail;

  logic                                                        tx_valid;
  logic                                                        tx_head;
  logic                                                        tx_tail;
  logic                                                        tx_poison;
  vc_t                                                         tx_vc;
  logic       [      FLIT_W-1:0]                               tx_data;
  logic       [     NUM_VCS-1:0][ ALLOT_W-1:0]                 port_estimator_credit;
  logic       [     NUM_VCS-1:0]                               tx_credit;

  logic       [     NUM_VCS-1:0]                               spend_s11;
  logic       [     NUM_VCS-1:0]                               spend_s12_q;
  logic       [     NUM_VCS-1:0]                               credit_pulse_q;
  logic       [     NUM_VCS-1:0][  HOLD_W-1:0]                 held_q;
  logic       [     NUM_VCS-1:0][  HOLD_W-1:0]                 owed_q;
  logic       [     NUM_VCS-1:0][   SUM_W-1:0]                 credit_total;
  logic       [     NUM_VCS-1:0]                               link_open_q;
  logic       [     NUM_VCS-1:0][   ROW_W-1:0]                 link_owner_q;
  logic       [     NUM_VCS-1:0]                               tx_on_vc;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 body_ready;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0]                 body_wait_over;
  logic       [   TILE_ROWS-1:0][ NUM_VCS-1:0][    WAIT_W-1:0] body_wait_q;

  logic                                                        link_up;

  assign link_up = LINK_TOGGLE ? link_request : 1'b1;

  // Class weights at their reset values, 8:4:2:1 from class 0
  for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_weight
    assign class_weight[c] = WEIGHT_W'(8 >> c);
  end

  // Column buffer fronts
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic arrive_last;

      // A packet takes one class for all its flits and ends by MAX_LEN flits
      assign arrive_last = arrive_tail[k][w] || (arrived_len_q[k][w] == LEN_W'(MAX_LEN - 1));
      assign front_head[k][w] = !inside_packet_q[k][w];
      assign front_read[k][w] = alloc_buffer_read_valid[k] && (alloc_buffer_read_vc == vc_t'(w));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          front_valid_q[k][w]   <= 1'b0;
          front_tail_q[k][w]    <= 1'b0;
          front_class_q[k][w]   <= '0;
          arrived_len_q[k][w]   <= '0;
          inside_packet_q[k][w] <= 1'b0;
        end else begin
          if (!front_valid_q[k][w] || front_read[k][w]) begin
            front_valid_q[k][w] <= arrive[k][w];
            front_tail_q[k][w]  <= arrive_last;
            if (arrive[k][w] && (arrived_len_q[k][w] == '0)) begin
              front_class_q[k][w] <= arrive_class[k][w];
            end
            if (arrive[k][w]) begin
              arrived_len_q[k][w] <= arrive_last ? '0 : arrived_len_q[k][w] + LEN_W'(1);
            end
          end
          if (front_read[k][w]) begin
            inside_packet_q[k][w] <= !front_tail_q[k][w];
          end
        end
      end
    end

    // Registered read, as from the column buffer RAM
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_port_read_head[k] <= 1'b0;
        buffer_port_read_tail[k] <= 1'b0;
        buffer_port_read_data[k] <= '0;
      end else if (alloc_buffer_read_valid[k]) begin
        buffer_port_read_head[k] <= front_head[k][alloc_buffer_read_vc];
        buffer_port_read_tail[k] <= front_tail_q[k][alloc_buffer_read_vc];
        buffer_port_read_data[k] <= FLIT_W'({alloc_buffer_read_vc, row_t'(k)});
      end
    end
  end

  // The queue holds its front and nothing behind it
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_occupancy
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      assign occupancy[k][w] = CBUF_CNT_W'(front_valid_q[k][w]);
    end
  end

  always_comb begin
    vc_waiting = '0;
    for (int k = 0; k < TILE_ROWS; k++) begin
      vc_waiting = vc_waiting | front_valid_q[k];
    end
  end

  assign buffer_busy = |front_valid_q;

  // Every stamp is one cycle younger than the cutoff, so heads escalate by
  // their wait here alone, as before stamps
  klv_output_alloc u_alloc (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_up                     (alloc_link_up),
      .buffer_alloc_front_valid    (front_valid_q),
      .buffer_alloc_front_head     (front_head),
      .buffer_alloc_front_tail     (front_tail_q),
      .buffer_alloc_front_class    (front_class_q),
      .buffer_alloc_occupancy      (occupancy),
      .buffer_alloc_front_stamp    ({TILE_ROWS * NUM_VCS{stamp_t'(1)}}),
      .buffer_alloc_second_valid   ('0),
      .buffer_alloc_second_head    ('0),
      .buffer_alloc_second_tail    ('0),
      .buffer_alloc_second_class   ('0),
      .buffer_alloc_second_stamp   ({TILE_ROWS * NUM_VCS{stamp_t'(1)}}),
      .buffer_alloc_queued         (queued),
      .colch_alloc_reqcount        (reqcount),
      .colch_alloc_lifted          ('0),
      .cfg_class_weight            (class_weight),
      .cfg_age_threshold           (AGE_W'(AGE_THRESHOLD)),
      .age_cutoff                  ('0),
      .port_alloc_credit_ok        (port_alloc_credit_ok),
      .alloc_buffer_read_valid     (alloc_buffer_read_valid),
      .alloc_buffer_read_vc        (alloc_buffer_read_vc),
      .alloc_port_grant_valid_s11  (alloc_port_grant_valid_s11),
      .alloc_port_grant_row_s11    (alloc_port_grant_row_s11),
      .alloc_port_grant_vc_s11     (alloc_port_grant_vc_s11),
      .alloc_port_grant_tail_s11   (alloc_port_grant_tail_s11),
      .alloc_port_grant_discard_s11(alloc_port_grant_discard_s11),
      .alloc_colbuf_credit         (alloc_colbuf_credit),
      .alloc_colbuf_blocked        (alloc_colbuf_blocked)
  );

  klv_output_port u_port (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_up                     (link_up),
      .fault_drain                 (1'b0),
      .alloc_port_waiting          (vc_waiting),
      .buffer_port_busy            (buffer_busy),
      .port_alloc_link_up          (alloc_link_up),
      .port_fault_starved          (fault_starved),
      .port_fault_activity         (fault_activity),
      .port_fault_busy             (fault_busy),
      .tx_credit                   (tx_credit),
      .alloc_port_grant_valid_s11  (alloc_port_grant_valid_s11),
      .alloc_port_grant_row_s11    (alloc_port_grant_row_s11),
      .alloc_port_grant_vc_s11     (alloc_port_grant_vc_s11),
      .alloc_port_grant_tail_s11   (alloc_port_grant_tail_s11),
      .alloc_port_grant_discard_s11(alloc_port_grant_discard_s11),
      .buffer_port_read_data       (buffer_port_read_data),
      .buffer_port_read_head       (buffer_port_read_head),
      .buffer_port_read_tail       (buffer_port_read_tail),
      .buffer_port_read_poison     ('0),
      .port_alloc_credit_ok        (port_alloc_credit_ok),
      .port_event                  (port_event),
      .tx_valid                    (tx_valid),
      .tx_head                     (tx_head),
      .tx_tail                     (tx_tail),
      .tx_poison                   (tx_poison),
      .tx_vc                       (tx_vc),
      .tx_data                     (tx_data),
      .port_estimator_credit       (port_estimator_credit)
  );

  // Downstream buffer and credit return
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_downstream
    logic arrive_down;
    logic leave_down;

    assign tx_on_vc[w] = tx_valid && link_up && (tx_vc == vc_t'(w));
    assign spend_s11[w] = alloc_port_grant_valid_s11 && !alloc_port_grant_discard_s11
                          && (alloc_port_grant_vc_s11 == vc_t'(w));
    assign arrive_down = tx_on_vc[w];
    assign leave_down = drain[w] && (held_q[w] != '0);
    assign tx_credit[w] = return_credit[w] && (owed_q[w] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[w] <= '0;
      end else if (!link_up) begin
        held_q[w] <= '0;
      end else if (arrive_down != leave_down) begin
        held_q[w] <= arrive_down ? held_q[w] + ONE : held_q[w] - ONE;
      end
    end

    // The downstream buffer starts empty and owes its whole allotment
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[w] <= HOLD_W'(ALLOT);
      end else if (!link_up) begin
        owed_q[w] <= HOLD_W'(ALLOT);
      end else if (leave_down != tx_credit[w]) begin
        owed_q[w] <= leave_down ? owed_q[w] + ONE : owed_q[w] - ONE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_pulse_q[w] <= 1'b0;
        spend_s12_q[w]    <= 1'b0;
      end else begin
        credit_pulse_q[w] <= tx_credit[w];
        spend_s12_q[w]    <= spend_s11[w];
      end
    end

    assign credit_total[w] = SUM_W'(port_estimator_credit[w]) + SUM_W'(credit_pulse_q[w])
                             + SUM_W'(spend_s12_q[w]) + SUM_W'(tx_on_vc[w])
                             + SUM_W'(held_q[w]) + SUM_W'(owed_q[w]);
  end

  // Packets open on the link
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_link
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_open_q[w]  <= 1'b0;
        link_owner_q[w] <= '0;
      end else if (!link_up) begin
        link_open_q[w] <= 1'b0;
      end else if (tx_on_vc[w]) begin
        link_open_q[w]  <= !tx_tail;
        link_owner_q[w] <= tx_data[ROW_W-1:0];
      end
    end
  end

  // A body flit of an open packet with a credit waits only for the other VCs
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_wait_row
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_wait_vc
      assign body_ready[k][w] = front_valid_q[k][w] && inside_packet_q[k][w]
                                && port_alloc_credit_ok[w];
      assign body_wait_over[k][w] = (body_wait_q[k][w] > WAIT_W'(BODY_WAIT_MAX));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          body_wait_q[k][w] <= '0;
        end else if (front_read[k][w]) begin
          body_wait_q[k][w] <= '0;
        end else if (body_ready[k][w] && body_wait_q[k][w] != '1) begin
          body_wait_q[k][w] <= body_wait_q[k][w] + WAIT_W'(1);
        end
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
      read_of_front : assert ((front_read & ~front_valid_q) == '0);
      no_discard :
      assert (LINK_TOGGLE || !alloc_port_grant_valid_s11 || !alloc_port_grant_discard_s11);
      body_wait_bounded : assert (LINK_TOGGLE || (body_wait_over == '0));
      tx_vc_asked : assert (!tx_valid || (tx_data[ROW_W+VC_W-1:ROW_W] == tx_vc));
    end
  end

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        spend_with_credit :
        assert (LINK_TOGGLE || !spend_s11[w] || (port_estimator_credit[w] != '0));
        credit_conserved : assert (LINK_TOGGLE || (credit_total[w] == SUM_W'(ALLOT)));
        head_opens : assert (!tx_on_vc[w] || (tx_head == !link_open_q[w]));
        one_owner :
        assert (!tx_on_vc[w] || !link_open_q[w] || (tx_data[ROW_W-1:0] == link_owner_q[w]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (tx_valid && tx_tail && !tx_head && tx_vc == vc_t'(NUM_VCS - 1));
      cover ((port_estimator_credit[0] == '0) && (held_q[0] == HOLD_W'(ALLOT))
             && front_valid_q[1][0]);
    end
  end
`endif

endmodule
