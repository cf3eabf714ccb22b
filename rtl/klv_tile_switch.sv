// Switch slice of one tile: row buffers, subswitch allocator and crossbar
//
// Each row bus is registered on entry and only flits for this tile column are
// kept. They land in one shared buffer per row input, queued by arrival VC,
// whose fronts feed column VC and switch allocation. A granted flit is read
// out in the allocation cycle and crosses the crossbar into the column
// channel register in the next. Credits, blocked bits and requester counts go
// back registered. A head that has reached the age threshold behind the front
// of its row-buffer queue lifts that front, as a lift request of its input
// does.
module klv_tile_switch
  import klv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the column channel index already names the row
    input logic        [ROW_W-1:0] tile_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [COL_W-1:0] tile_col,
    /* verilator lint_off UNUSEDSIGNAL */  // the switch reads only the weights and the threshold
    input cfg_global_t             cfg_global,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row buses of the row and credits back to their inputs
    input  logic      [TILE_COLS-1:0]              rowbus_valid,
    input  int_flit_t [TILE_COLS-1:0]              rowbus_flit,
    input  stamp_t    [TILE_COLS-1:0]              rowbus_stamp,
    input  logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbus_lift,
    input  stamp_t                                 age_cutoff,
    output logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_credit,
    output logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_blocked,

    // Column channels and their credits
    output logic      [TILE_ROWS-1:0]                              colch_valid,
    output int_flit_t [TILE_ROWS-1:0]                              colch_flit,
    output stamp_t    [TILE_ROWS-1:0]                              colch_stamp,
    output logic      [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount,
    output logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colch_lifted,
    input  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_credit,
    input  logic      [TILE_ROWS-1:0][NUM_VCS-1:0]                 colbuf_blocked,

    // Output rows that this tile still holds packets for
    output logic [TILE_ROWS-1:0] switch_busy
);

  // Row buffer metadata, int_flit_t without the data
  typedef struct packed {
    logic    head;
    logic    tail;
    logic    poison;
    vc_t     vc;
    vc_t     out_vc;
    port_t   out_port;
    sclass_t sclass;
  } flit_meta_t;

  localparam int META_W = $bits(flit_meta_t);

  // The buffers keep each flit's stamp above its metadata
  localparam int WORD_W = STAMP_W + META_W;

  // Entry registers
  logic       [TILE_COLS-1:0]                              entry_valid_s6_q;
  flit_meta_t [TILE_COLS-1:0]                              entry_meta_s6_q;
  logic       [TILE_COLS-1:0][ FLIT_W-1:0]                 entry_data_s6_q;
  stamp_t     [TILE_COLS-1:0]                              entry_stamp_s6_q;
  logic       [TILE_COLS-1:0]                              entry_write_s7;

  // Row buffer fronts
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 front_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // allocation reads only the head, tail, class and target fields
  flit_meta_t [TILE_COLS-1:0][NUM_VCS-1:0]                 front_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_t     [TILE_COLS-1:0][NUM_VCS-1:0]                 front_stamp;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 front_head;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 front_tail;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] front_row;
  vc_t        [TILE_COLS-1:0][NUM_VCS-1:0]                 front_out_vc;
  sclass_t    [TILE_COLS-1:0][NUM_VCS-1:0]                 front_class;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0][RBUF_CNT_W-1:0] front_count;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 second_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the owner's next head needs only its target and class
  flit_meta_t [TILE_COLS-1:0][NUM_VCS-1:0]                 second_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 second_head;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0][     ROW_W-1:0] second_row;
  vc_t        [TILE_COLS-1:0][NUM_VCS-1:0]                 second_out_vc;
  sclass_t    [TILE_COLS-1:0][NUM_VCS-1:0]                 second_class;

  // Allocation and read out
  logic       [TILE_COLS-1:0]                              read_valid_s8;
  vc_t        [TILE_COLS-1:0]                              read_vc_s8;
  logic       [TILE_ROWS-1:0]                              column_valid_s8;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbus_lift_q;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 buried_escalated_q;
  stamp_t                                                  next_cutoff;
  logic       [TILE_ROWS-1:0][  COL_W-1:0]                 column_source_s8;
  int_flit_t  [TILE_COLS-1:0]                              read_flit_s9;
  stamp_t     [TILE_COLS-1:0]                              read_stamp_s9;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 queue_blocked;
  logic       [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] column_reqcount;
  logic       [TILE_ROWS-1:0][NUM_VCS-1:0]                 column_lifted;

  // Registered returns
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_credit_q;
  logic       [TILE_COLS-1:0][NUM_VCS-1:0]                 rowbuf_blocked_q;
  logic       [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colch_reqcount_q;
  logic       [TILE_ROWS-1:0][NUM_VCS-1:0]                 colch_lifted_q;

  // The buried-head compares are registered, so they take the next cycle's
  // cutoff, as the escalation check at a front does
  assign next_cutoff = age_cutoff + stamp_t'(1);

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_row_input
    flit_meta_t                                  rowbus_meta;
    logic       [   NUM_VCS-1:0][RBUF_CNT_W-1:0] occupancy;
    logic       [    FLIT_W-1:0]                 read_data;
    logic       [    WORD_W-1:0]                 read_word;
    logic       [   NUM_VCS-1:0][    WORD_W-1:0] front_word;
    /* verilator lint_off UNUSEDSIGNAL */  // the stamp behind the front is not read
    logic       [   NUM_VCS-1:0][    WORD_W-1:0] second_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [   NUM_VCS-1:0][RBUF_DEPTH-1:0] slot_behind;
    /* verilator lint_off UNUSEDSIGNAL */  // only the head bit and the stamp are judged
    logic       [RBUF_DEPTH-1:0][    WORD_W-1:0] slot_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [RBUF_DEPTH-1:0]                 slot_due;

    // Row bus register. Every flit of the row lands here, flop to flop
    // across the array, and only those for this column are written.
    assign rowbus_meta = flit_meta_t'(rowbus_flit[col][$bits(int_flit_t)-1:FLIT_W]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_s6_q[col] <= 1'b0;
      end else begin
        entry_valid_s6_q[col] <= rowbus_valid[col];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_meta_s6_q[col] <= '0;
      end else if (rowbus_valid[col]) begin
        entry_meta_s6_q[col] <= rowbus_meta;
      end
    end

    always_ff @(posedge clk) begin
      if (rowbus_valid[col]) begin
        entry_data_s6_q[col] <= rowbus_flit[col].data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stamp_s6_q[col] <= '0;
      end else if (rowbus_valid[col]) begin
        entry_stamp_s6_q[col] <= rowbus_stamp[col];
      end
    end

    assign entry_write_s7[col] = entry_valid_s6_q[col]
        && (entry_meta_s6_q[col].out_port[COL_W-1:0] == tile_col);

    // Row buffer
    klv_vc_buffer #(
        .DEPTH      (RBUF_DEPTH),
        .NUM_QUEUES (NUM_VCS),
        .WIDTH      (FLIT_W),
        .META_W     (WORD_W),
        .READ_BYPASS(1'b1)
    ) u_row_buffer (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_valid (entry_write_s7[col]),
        .write_queue (entry_meta_s6_q[col].vc),
        .write_meta  ({entry_stamp_s6_q[col], entry_meta_s6_q[col]}),
        .write_data  (entry_data_s6_q[col]),
        .front_valid (front_valid[col]),
        .front_meta  (front_word),
        .second_valid(second_valid[col]),
        .second_meta (second_word),
        .read_valid  (read_valid_s8[col]),
        .read_queue  (read_vc_s8[col]),
        .read_data   (read_data),
        .read_meta   (read_word),
        .occupancy   (occupancy),
        .slot_behind (slot_behind),
        .slot_meta   (slot_word)
    );

    // Heads behind a front that have reached the age threshold. The front's
    // own stamp is judged by the allocator.
    for (genvar slot = 0; slot < RBUF_DEPTH; slot++) begin : g_slot
      /* verilator lint_off UNUSEDSIGNAL */
      flit_meta_t slot_fields;
      /* verilator lint_on UNUSEDSIGNAL */

      assign slot_fields = flit_meta_t'(slot_word[slot][META_W-1:0]);
      assign slot_due[slot] = slot_fields.head && stamp_reached(
          next_cutoff, slot_word[slot][WORD_W-1:META_W]
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buried_escalated_q[col] <= '0;
      end else begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          buried_escalated_q[col][vc] <= |(slot_behind[vc] & slot_due);
        end
      end
    end

    assign read_flit_s9[col]  = int_flit_t'({read_word[META_W-1:0], read_data});
    assign read_stamp_s9[col] = read_word[WORD_W-1:META_W];

    // Front fields for the allocator
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign front_meta[col][vc] = flit_meta_t'(front_word[vc][META_W-1:0]);
      assign front_stamp[col][vc] = front_word[vc][WORD_W-1:META_W];
      assign front_head[col][vc] = front_meta[col][vc].head;
      assign front_tail[col][vc] = front_meta[col][vc].tail;
      assign front_row[col][vc] = front_meta[col][vc].out_port[PORT_W-1:COL_W];
      assign front_out_vc[col][vc] = front_meta[col][vc].out_vc;
      assign front_class[col][vc] = front_meta[col][vc].sclass;
      assign front_count[col][vc] = occupancy[vc];
      assign second_meta[col][vc] = flit_meta_t'(second_word[vc][META_W-1:0]);
      assign second_head[col][vc] = second_meta[col][vc].head;
      assign second_row[col][vc] = second_meta[col][vc].out_port[PORT_W-1:COL_W];
      assign second_out_vc[col][vc] = second_meta[col][vc].out_vc;
      assign second_class[col][vc] = second_meta[col][vc].sclass;
    end
  end

  // Lift requests of the row inputs, flop to flop across the array
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowbus_lift_q <= '0;
    end else begin
      rowbus_lift_q <= rowbus_lift;
    end
  end

  // Column VC and switch allocation
  klv_subswitch_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_valid      (front_valid),
      .front_head       (front_head),
      .front_tail       (front_tail),
      .front_row        (front_row),
      .front_out_vc     (front_out_vc),
      .front_class      (front_class),
      .front_count      (front_count),
      .front_stamp      (front_stamp),
      .front_lift       (rowbus_lift_q | buried_escalated_q),
      .second_valid     (second_valid),
      .second_head      (second_head),
      .second_row       (second_row),
      .second_out_vc    (second_out_vc),
      .second_class     (second_class),
      .cfg_class_weight (cfg_global.class_weight),
      .cfg_age_threshold(cfg_global.age_threshold),
      .age_cutoff       (age_cutoff),
      .colbuf_credit    (colbuf_credit),
      .colbuf_blocked   (colbuf_blocked),
      .read_valid       (read_valid_s8),
      .read_vc          (read_vc_s8),
      .column_valid     (column_valid_s8),
      .column_source    (column_source_s8),
      .queue_blocked    (queue_blocked),
      .column_reqcount  (column_reqcount),
      .column_lifted    (column_lifted)
  );

  // Crossbar
  klv_crossbar u_crossbar (
      .clk          (clk),
      .rst_n        (rst_n),
      .column_valid (column_valid_s8),
      .column_source(column_source_s8),
      .row_flit     (read_flit_s9),
      .row_stamp    (read_stamp_s9),
      .colch_valid  (colch_valid),
      .colch_flit   (colch_flit),
      .colch_stamp  (colch_stamp)
  );

  // Returns to the inputs and the column buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowbuf_credit_q  <= '0;
      rowbuf_blocked_q <= '0;
      colch_reqcount_q <= '0;
      colch_lifted_q   <= '0;
    end else begin
      for (int col = 0; col < TILE_COLS; col++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          rowbuf_credit_q[col][vc] <= read_valid_s8[col] && (read_vc_s8[col] == VC_W'(vc));
        end
      end
      rowbuf_blocked_q <= queue_blocked;
      colch_reqcount_q <= column_reqcount;
      colch_lifted_q   <= column_lifted;
    end
  end

  assign rowbuf_credit  = rowbuf_credit_q;
  assign rowbuf_blocked = rowbuf_blocked_q;
  assign colch_reqcount = colch_reqcount_q;
  assign colch_lifted   = colch_lifted_q;

  // Packets per row input and output row, from the head entering the row
  // buffer to the tail leaving it. The column channel register covers the
  // cycle after, until the output tile has the tail.
  localparam int PACKETS_W = $clog2(RBUF_DEPTH + NUM_VCS + 2);

  logic [TILE_COLS-1:0]                               read_valid_s9_q;
  logic [TILE_COLS-1:0][TILE_ROWS-1:0][PACKETS_W-1:0] packets_q;
  logic [TILE_ROWS-1:0]                               busy;
  logic [TILE_COLS-1:0][TILE_ROWS-1:0]                entering;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s9_q <= '0;
    end else begin
      read_valid_s9_q <= read_valid_s8;
    end
  end

  for (genvar col = 0; col < TILE_COLS; col++) begin : g_busy_input
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_busy_row
      logic up;
      logic down;

      assign up = entry_write_s7[col] && entry_meta_s6_q[col].head
                  && (entry_meta_s6_q[col].out_port[PORT_W-1:COL_W] == ROW_W'(row));
      assign entering[col][row] = up;
      assign down = read_valid_s9_q[col] && read_flit_s9[col].tail
                    && (read_flit_s9[col].out_port[PORT_W-1:COL_W] == ROW_W'(row));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          packets_q[col][row] <= '0;
        end else if (up != down) begin
          packets_q[col][row] <= up ? packets_q[col][row] + PACKETS_W'(1) :
              packets_q[col][row] - PACKETS_W'(1);
        end
      end
    end
  end

  always_comb begin
    busy = colch_valid;
    for (int col = 0; col < TILE_COLS; col++) begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        busy[row] = busy[row] || (packets_q[col][row] != '0) || entering[col][row];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_busy <= '0;
    end else begin
      switch_busy <= busy;
    end
  end

endmodule
