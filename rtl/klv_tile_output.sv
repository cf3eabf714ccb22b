// Output slice of one tile: column buffers, output allocator and output port
//
// The R column channels are registered on entry and written into one column
// buffer per row, queued by link VC. The allocator hands each link VC to one
// buffer from head to tail and picks one flit per cycle. The buffer reads the
// registered pick in the next cycle, and the output port sends the flit from
// the buffer's read register one cycle after that, against its downstream
// credits.
module klv_tile_output
  import klv_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     link_up,
    input  logic                                                     fault_drain,
    output logic                                                     output_fault_starved,
    output logic                                                     output_fault_activity,
    output logic                                                     output_fault_busy,
    /* verilator lint_off UNUSEDSIGNAL */  // the output reads only the weights and the threshold
    input  cfg_global_t                                              cfg_global,
    input  cfg_port_t                                                cfg_port,
    /* verilator lint_on UNUSEDSIGNAL */
    output out_event_t                                               output_event,
    input  logic        [TILE_ROWS-1:0]                              colch_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // routing fields end at the column channel
    input  int_flit_t   [TILE_ROWS-1:0]                              colch_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stamp_t      [TILE_ROWS-1:0]                              colch_stamp,
    input  logic        [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount,
    input  logic        [TILE_ROWS-1:0][NUM_VCS-1:0]                 colch_lifted,
    input  stamp_t                                                   age_cutoff,
    output logic        [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_credit,
    output logic        [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_blocked,
    output logic                                                     tx_valid,
    output logic                                                     tx_head,
    output logic                                                     tx_tail,
    output logic                                                     tx_poison,
    output vc_t                                                      tx_vc,
    output logic        [   FLIT_W-1:0]                              tx_data,
    input  logic        [  NUM_VCS-1:0]                              tx_credit,
    output logic        [   CONG_W-1:0]                              cong_estimate
);

  typedef struct packed {
    stamp_t  stamp;
    logic    head;
    logic    tail;
    logic    poison;
    sclass_t sclass;
  } column_meta_t;

  localparam int META_W = $bits(column_meta_t);

  logic         [TILE_ROWS-1:0]                                   colch_valid_s9_q;
  vc_t          [TILE_ROWS-1:0]                                   colch_vc_s9_q;
  logic         [TILE_ROWS-1:0]                                   colch_head_s9_q;
  logic         [TILE_ROWS-1:0]                                   colch_tail_s9_q;
  logic         [TILE_ROWS-1:0]                                   colch_poison_s9_q;
  sclass_t      [TILE_ROWS-1:0]                                   colch_class_s9_q;
  stamp_t       [TILE_ROWS-1:0]                                   colch_stamp_s9_q;
  column_meta_t [TILE_ROWS-1:0]                                   write_meta;
  logic         [TILE_ROWS-1:0][    FLIT_W-1:0]                   colch_data_s9_q;

  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_valid;
  column_meta_t [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_meta;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_valid;
  column_meta_t [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_meta;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_head;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_tail;
  sclass_t      [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_class;
  stamp_t       [TILE_ROWS-1:0][   NUM_VCS-1:0]                   second_stamp;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_head;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_tail;
  sclass_t      [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_class;
  stamp_t       [TILE_ROWS-1:0][   NUM_VCS-1:0]                   front_stamp;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][  CBUF_CNT_W-1:0] occupancy;
  logic         [  NUM_VCS-1:0][   ALLOT_W-1:0]                   port_estimator_credit;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][  CBUF_DEPTH-1:0] slot_behind;
  column_meta_t [TILE_ROWS-1:0][CBUF_DEPTH-1:0]                   slot_meta;
  logic         [TILE_ROWS-1:0][   NUM_VCS-1:0][NUM_SCLASSES-1:0] heads_queued_q;

  logic         [TILE_ROWS-1:0]                                   read_valid;
  vc_t                                                            read_vc;
  logic         [TILE_ROWS-1:0][    FLIT_W-1:0]                   read_data;
  column_meta_t [TILE_ROWS-1:0]                                   read_meta;
  logic         [TILE_ROWS-1:0]                                   read_head;
  logic         [TILE_ROWS-1:0]                                   read_tail;
  logic         [TILE_ROWS-1:0]                                   read_poison;

  logic                                                           grant_valid_s11;
  logic         [    ROW_W-1:0]                                   grant_row_s11;
  vc_t                                                            grant_vc_s11;
  logic                                                           grant_tail_s11;
  logic                                                           grant_discard_s11;
  logic         [  NUM_VCS-1:0]                                   credit_ok;
  logic                                                           alloc_link_up;
  logic         [  NUM_VCS-1:0]                                   vc_waiting;
  logic                                                           buffer_busy;

  // Column channel registers, edge 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colch_valid_s9_q <= '0;
    end else begin
      colch_valid_s9_q <= colch_valid;
    end
  end

  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_colch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        colch_vc_s9_q[k]     <= '0;
        colch_head_s9_q[k]   <= 1'b0;
        colch_tail_s9_q[k]   <= 1'b0;
        colch_poison_s9_q[k] <= 1'b0;
        colch_class_s9_q[k]  <= '0;
        colch_stamp_s9_q[k]  <= '0;
      end else if (colch_valid[k]) begin
        colch_vc_s9_q[k]     <= colch_flit[k].out_vc;
        colch_head_s9_q[k]   <= colch_flit[k].head;
        colch_tail_s9_q[k]   <= colch_flit[k].tail;
        colch_poison_s9_q[k] <= colch_flit[k].poison;
        colch_class_s9_q[k]  <= colch_flit[k].sclass;
        colch_stamp_s9_q[k]  <= colch_stamp[k];
      end
    end

    always_ff @(posedge clk) begin
      if (colch_valid[k]) begin
        colch_data_s9_q[k] <= colch_flit[k].data;
      end
    end
  end

  // Column buffers
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_buffer
    assign write_meta[k] = '{
            stamp: colch_stamp_s9_q[k],
            head: colch_head_s9_q[k],
            tail: colch_tail_s9_q[k],
            poison: colch_poison_s9_q[k],
            sclass: colch_class_s9_q[k]
        };

    klv_vc_buffer #(
        .DEPTH      (CBUF_DEPTH),
        .NUM_QUEUES (NUM_VCS),
        .WIDTH      (FLIT_W),
        .META_W     (META_W),
        .READ_BYPASS(1'b0)
    ) u_column_buffer (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_valid (colch_valid_s9_q[k]),
        .write_queue (colch_vc_s9_q[k]),
        .write_meta  (write_meta[k]),
        .write_data  (colch_data_s9_q[k]),
        .front_valid (front_valid[k]),
        .front_meta  (front_meta[k]),
        .second_valid(second_valid[k]),
        .second_meta (second_meta[k]),
        .read_valid  (read_valid[k]),
        .read_queue  (read_vc),
        .read_data   (read_data[k]),
        .read_meta   (read_meta[k]),
        .occupancy   (occupancy[k]),
        .slot_behind (slot_behind[k]),
        .slot_meta   (slot_meta[k])
    );

    assign read_head[k]   = read_meta[k].head;
    assign read_tail[k]   = read_meta[k].tail;
    assign read_poison[k] = read_meta[k].poison;

    for (genvar w = 0; w < NUM_VCS; w++) begin : g_queue
      assign front_head[k][w]   = front_meta[k][w].head;
      assign front_tail[k][w]   = front_meta[k][w].tail;
      assign front_class[k][w]  = front_meta[k][w].sclass;
      assign front_stamp[k][w]  = front_meta[k][w].stamp;
      assign second_head[k][w]  = second_meta[k][w].head;
      assign second_tail[k][w]  = second_meta[k][w].tail;
      assign second_class[k][w] = second_meta[k][w].sclass;
      assign second_stamp[k][w] = second_meta[k][w].stamp;
    end
  end

  // Heads of each class queued behind a front, registered. The allocator
  // sees only the fronts, so this tells it which rows and classes wait
  // behind a flit of another class.
  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_queued
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      for (genvar c = 0; c < NUM_SCLASSES; c++) begin : g_class
        logic [CBUF_DEPTH-1:0] heads;

        for (genvar slot = 0; slot < CBUF_DEPTH; slot++) begin : g_slot
          assign heads[slot] = slot_behind[k][w][slot] && slot_meta[k][slot].head
              && (slot_meta[k][slot].sclass == sclass_t'(c));
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            heads_queued_q[k][w][c] <= 1'b0;
          end else begin
            heads_queued_q[k][w][c] <= |heads;
          end
        end
      end
    end
  end

  // Flits waiting per link VC, and anything held, for the fault controller
  always_comb begin
    vc_waiting  = '0;
    buffer_busy = |colch_valid_s9_q;
    for (int k = 0; k < TILE_ROWS; k++) begin
      vc_waiting = vc_waiting | front_valid[k];
      for (int w = 0; w < NUM_VCS; w++) begin
        buffer_busy = buffer_busy || (occupancy[k][w] != '0);
      end
    end
  end

  klv_output_alloc u_output_alloc (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_up                     (alloc_link_up),
      .buffer_alloc_front_valid    (front_valid),
      .buffer_alloc_front_head     (front_head),
      .buffer_alloc_front_tail     (front_tail),
      .buffer_alloc_front_class    (front_class),
      .buffer_alloc_occupancy      (occupancy),
      .buffer_alloc_front_stamp    (front_stamp),
      .buffer_alloc_second_valid   (second_valid),
      .buffer_alloc_second_head    (second_head),
      .buffer_alloc_second_tail    (second_tail),
      .buffer_alloc_second_class   (second_class),
      .buffer_alloc_second_stamp   (second_stamp),
      .buffer_alloc_queued         (heads_queued_q),
      .colch_alloc_reqcount        (colch_reqcount),
      .colch_alloc_lifted          (colch_lifted),
      .cfg_class_weight            (cfg_global.class_weight),
      .cfg_age_threshold           (cfg_global.age_threshold),
      .age_cutoff                  (age_cutoff),
      .port_alloc_credit_ok        (credit_ok),
      .alloc_buffer_read_valid     (read_valid),
      .alloc_buffer_read_vc        (read_vc),
      .alloc_port_grant_valid_s11  (grant_valid_s11),
      .alloc_port_grant_row_s11    (grant_row_s11),
      .alloc_port_grant_vc_s11     (grant_vc_s11),
      .alloc_port_grant_tail_s11   (grant_tail_s11),
      .alloc_port_grant_discard_s11(grant_discard_s11),
      .alloc_colbuf_credit         (colbuf_credit),
      .alloc_colbuf_blocked        (colbuf_blocked)
  );

  klv_output_port u_output_port (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .link_up                     (link_up),
      .fault_drain                 (fault_drain),
      .alloc_port_waiting          (vc_waiting),
      .buffer_port_busy            (buffer_busy),
      .port_alloc_link_up          (alloc_link_up),
      .port_fault_starved          (output_fault_starved),
      .port_fault_activity         (output_fault_activity),
      .port_fault_busy             (output_fault_busy),
      .tx_credit                   (tx_credit),
      .alloc_port_grant_valid_s11  (grant_valid_s11),
      .alloc_port_grant_row_s11    (grant_row_s11),
      .alloc_port_grant_vc_s11     (grant_vc_s11),
      .alloc_port_grant_tail_s11   (grant_tail_s11),
      .alloc_port_grant_discard_s11(grant_discard_s11),
      .buffer_port_read_data       (read_data),
      .buffer_port_read_head       (read_head),
      .buffer_port_read_tail       (read_tail),
      .buffer_port_read_poison     (read_poison),
      .port_alloc_credit_ok        (credit_ok),
      .port_event                  (output_event),
      .tx_valid                    (tx_valid),
      .tx_head                     (tx_head),
      .tx_tail                     (tx_tail),
      .tx_poison                   (tx_poison),
      .tx_vc                       (tx_vc),
      .tx_data                     (tx_data),
      .port_estimator_credit       (port_estimator_credit)
  );

  klv_congestion_est u_congestion_est (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ds_allotment              (cfg_port.ds_allotment),
      .port_estimator_credit     (port_estimator_credit),
      .buffer_estimator_occupancy(occupancy),
      .filter_shift              (cfg_global.cong_filter_shift),
      .scale                     (cfg_global.cong_scale),
      .estimate                  (cong_estimate)
  );

endmodule
