// One tile: input port, switch slice and output slice of port 8r + c
module klv_tile
  import klv_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic [ROW_W-1:0]                       tile_row,
  input  logic [COL_W-1:0]                       tile_col,

  // Link input
  input  logic                                   rx_valid,
  input  logic                                   rx_head,
  input  logic                                   rx_tail,
  input  logic                                   rx_poison,
  input  vc_t                                    rx_vc,
  input  logic [FLIT_W-1:0]                      rx_data,
  output logic [NUM_VCS-1:0]                     rx_credit,
  output logic                                   ready,
  input  logic                                   partner_ready,

  // Link output
  output logic                                   tx_valid,
  output logic                                   tx_head,
  output logic                                   tx_tail,
  output logic                                   tx_poison,
  output vc_t                                    tx_vc,
  output logic [FLIT_W-1:0]                      tx_data,
  input  logic [NUM_VCS-1:0]                     tx_credit,

  // Own row bus and its credits from the tiles of the row
  output logic                                   input_rowbus_valid,
  output int_flit_t                              input_rowbus_flit,
  output stamp_t                                 input_rowbus_stamp,
  output logic [TILE_COLS-1:0][NUM_VCS-1:0]      input_rowbus_lift,
  input  logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_input_credit,
  input  logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_input_blocked,

  // Row buses of the row and credits back to their inputs
  input  logic [TILE_COLS-1:0]                   rowbus_valid,
  input  int_flit_t [TILE_COLS-1:0]              rowbus_flit,
  input  stamp_t [TILE_COLS-1:0]                 rowbus_stamp,
  input  logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbus_lift,
  output logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_credit,
  output logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_blocked,

  // Column channels from the subswitch, and their credits
  output logic [TILE_ROWS-1:0]                   subsw_colch_valid,
  output int_flit_t [TILE_ROWS-1:0]              subsw_colch_flit,
  output stamp_t [TILE_ROWS-1:0]                 subsw_colch_stamp,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] subsw_colch_reqcount,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0]      subsw_colch_lifted,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0]      subsw_colbuf_credit,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0]      subsw_colbuf_blocked,

  // Column channels into the column buffers, and their credits
  input  logic [TILE_ROWS-1:0]                   colbuf_colch_valid,
  input  int_flit_t [TILE_ROWS-1:0]              colbuf_colch_flit,
  input  stamp_t [TILE_ROWS-1:0]                 colbuf_colch_stamp,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colbuf_colch_reqcount,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0]      colbuf_colch_lifted,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0]      colbuf_credit,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0]      colbuf_blocked,

  // Fault control, down ports and drain busy
  input  port_ctrl_t                             port_ctrl,
  output port_status_t                           port_status,
  output logic                                   port_down,
  input  logic [NUM_PORTS-1:0]                   port_dead,
  output logic [NUM_PORTS-1:0]                   drain_busy,
  input  logic [NUM_PORTS-1:0]                   drain_busy_all,

  // Configuration and counters
  input  cfg_global_t                            cfg_global,
  input  logic                                   cfg_update,
  input  cfg_port_t                              cfg_port,
  input  table_write_t                           table_write,
  input  counter_request_t                       counter_request,
  output logic [COUNTER_W-1:0]                   counter_value,
  output logic [NUM_REASONS-1:0]                 reason_event,

  // Adaptive routing: congestion broadcast
  output logic [CONG_W-1:0]                      cong_estimate,
  input  logic [TILE_COLS-1:0][CONG_W-1:0]       cong_row_in,
  output logic [TILE_COLS-1:0][CONG_W-1:0]       cong_row_out,
  input  logic [TILE_ROWS-1:0][TILE_COLS-1:0][CONG_W-1:0] cong_column_in
);

  port_t                port_id;
  cfg_global_t          cfg_global_q;
  table_write_t         table_write_q;
  logic                 fault_ready;
  logic                 link_up;

  port_ctrl_t           port_ctrl_q;
  logic [NUM_PORTS-1:0] port_dead_q;
  logic                 drain_busy_q;
  logic                 fault_drain;
  logic                 fault_down;
  logic                 fault_input_end;
  logic                 fault_input_flush;
  logic                 output_fault_starved;
  logic                 output_fault_activity;
  logic                 output_fault_busy;
  logic [NUM_PORTS-1:0] input_busy;
  logic                 input_quiet;
  flush_event_t         input_flush;
  logic [TILE_ROWS-1:0] switch_busy;
  in_event_t            input_event;
  logic                 input_nonminimal;
  out_event_t           output_event;
  stamp_t               age_clock;
  stamp_t               age_cutoff;

  assign port_id = port_t'({tile_row, tile_col});

  klv_tile_config u_config (
    .clk             (clk),
    .rst_n           (rst_n),
    .row_cfg_global  (cfg_global),
    .row_cfg_update  (cfg_update),
    .row_table_write (table_write),
    .cfg_global      (cfg_global_q),
    .table_write     (table_write_q)
  );

  // Array-crossing fault signals are registered on entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ctrl_q  <= '0;
      port_dead_q  <= '0;
      drain_busy_q <= 1'b0;
    end else begin
      port_ctrl_q  <= port_ctrl;
      port_dead_q  <= port_dead;
      drain_busy_q <= drain_busy_all[port_id];
    end
  end

  klv_fault_ctrl u_fault_ctrl (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .watchdog_interval     (cfg_global_q.watchdog_interval),
    .reset_min_time        (cfg_global_q.reset_min_time),
    .port_ctrl             (port_ctrl_q),
    .output_fault_starved  (output_fault_starved),
    .output_fault_activity (output_fault_activity),
    .router_fault_busy     (drain_busy_q),
    .input_fault_quiet     (input_quiet),
    .fault_ready           (fault_ready),
    .fault_down            (fault_down),
    .fault_drain           (fault_drain),
    .fault_input_end       (fault_input_end),
    .fault_input_flush     (fault_input_flush),
    .port_status           (port_status)
  );

  // Port ready comes from the controller, low in either reset
  assign ready   = fault_ready;
  assign link_up = fault_ready & partner_ready;

  // Own down bit and drain busy vector, registered for the array
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_down  <= 1'b0;
      drain_busy <= '0;
    end else begin
      port_down  <= fault_down;
      drain_busy <= input_busy;
      for (int row = 0; row < TILE_ROWS; row++) begin
        if (switch_busy[row]) begin
          drain_busy[row*TILE_COLS+int'(tile_col)] <= 1'b1;
        end
      end
      if (output_fault_busy) begin
        drain_busy[port_id] <= 1'b1;
      end
    end
  end

  logic [NUM_PORTS-1:0][CONG_W-1:0] cong_all;

  klv_congestion_relay u_congestion_relay (
    .clk            (clk),
    .rst_n          (rst_n),
    .cong_row_in    (cong_row_in),
    .cong_row_out   (cong_row_out),
    .cong_column_in (cong_column_in),
    .cong_estimate  (cong_all)
  );

  // Head stamps and the age cutoff
  klv_age_clock u_age_clock (
    .clk        (clk),
    .rst_n      (rst_n),
    .threshold  (cfg_global_q.age_threshold),
    .age_clock  (age_clock),
    .age_cutoff (age_cutoff)
  );

  klv_input_port u_input_port (
    .clk                  (clk),
    .rst_n                (rst_n),
    .port_id              (port_id),
    .link_up              (link_up),
    .fault_input_end      (fault_input_end),
    .fault_input_flush    (fault_input_flush),
    .input_busy           (input_busy),
    .input_quiet          (input_quiet),
    .input_flush          (input_flush),
    .rx_valid             (rx_valid),
    .rx_head              (rx_head),
    .rx_tail              (rx_tail),
    .rx_poison            (rx_poison),
    .rx_vc                (rx_vc),
    .rx_data              (rx_data),
    .rx_credit            (rx_credit),
    .cfg_global           (cfg_global_q),
    .cfg_port             (cfg_port),
    .table_write          (table_write_q),
    .input_event          (input_event),
    .age_clock            (age_clock),
    .input_rowbus_valid   (input_rowbus_valid),
    .input_rowbus_flit    (input_rowbus_flit),
    .input_rowbus_stamp   (input_rowbus_stamp),
    .rowbuf_input_credit  (rowbuf_input_credit),
    .rowbuf_input_blocked (rowbuf_input_blocked),
    .port_dead            (port_dead_q),
    .cong_estimate        (cong_all),
    .nonminimal_event     (input_nonminimal),
    .rowbus_lift          (input_rowbus_lift)
  );

  klv_tile_switch u_tile_switch (
    .clk            (clk),
    .rst_n          (rst_n),
    .tile_row       (tile_row),
    .tile_col       (tile_col),
    .cfg_global     (cfg_global_q),
    .rowbus_valid   (rowbus_valid),
    .rowbus_flit    (rowbus_flit),
    .rowbus_stamp   (rowbus_stamp),
    .rowbus_lift    (rowbus_lift),
    .age_cutoff     (age_cutoff),
    .rowbuf_credit  (rowbuf_credit),
    .rowbuf_blocked (rowbuf_blocked),
    .colch_valid    (subsw_colch_valid),
    .colch_flit     (subsw_colch_flit),
    .colch_stamp    (subsw_colch_stamp),
    .colch_reqcount (subsw_colch_reqcount),
    .colch_lifted   (subsw_colch_lifted),
    .colbuf_credit  (subsw_colbuf_credit),
    .colbuf_blocked (subsw_colbuf_blocked),
    .switch_busy    (switch_busy)
  );

  klv_tile_output u_tile_output (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .fault_drain    (fault_drain),
    .output_fault_starved  (output_fault_starved),
    .output_fault_activity (output_fault_activity),
    .output_fault_busy     (output_fault_busy),
    .cfg_global     (cfg_global_q),
    .cfg_port       (cfg_port),
    .output_event   (output_event),
    .colch_valid    (colbuf_colch_valid),
    .colch_flit     (colbuf_colch_flit),
    .colch_stamp    (colbuf_colch_stamp),
    .colch_reqcount (colbuf_colch_reqcount),
    .colch_lifted   (colbuf_colch_lifted),
    .age_cutoff     (age_cutoff),
    .colbuf_credit  (colbuf_credit),
    .colbuf_blocked (colbuf_blocked),
    .tx_valid       (tx_valid),
    .tx_head        (tx_head),
    .tx_tail        (tx_tail),
    .tx_poison      (tx_poison),
    .tx_vc          (tx_vc),
    .tx_data        (tx_data),
    .tx_credit      (tx_credit),
    .cong_estimate  (cong_estimate)
  );

  // Counter events of the port, in the bank order of the package
  logic [NUM_BANK_COUNTERS-1:0] count_event;

  always_comb begin
    count_event = '0;
    count_event[NUM_REASONS-1:0] = input_event.reason;
    count_event[CNT_IN_FLITS] = input_event.flit;
    count_event[CNT_IN_PACKETS] = input_event.packet;
    count_event[CNT_IN_NONMINIMAL] = input_nonminimal;
    count_event[BANK_OUT_BASE+CNT_OUT_FLITS] = |output_event.flit;
    count_event[BANK_OUT_BASE+CNT_OUT_PACKETS] = |output_event.packet;
    count_event[BANK_OUT_BASE+CNT_OUT_LINK_DOWN] = |output_event.link_down_discard;
    count_event[BANK_OUT_BASE+CNT_OUT_DRAIN] = |output_event.drain_discard;
    count_event[BANK_OUT_BASE+CNT_OUT_STALL] = |output_event.stall;
    for (int v = 0; v < NUM_VCS; v++) begin
      count_event[BANK_VC_BASE+CNT_VC_IN_DISCARD*NUM_VCS+v] =
          input_event.drop && (input_event.drop_vc == vc_t'(v));
      count_event[BANK_VC_BASE+CNT_VC_OUT_FLITS*NUM_VCS+v] = output_event.flit[v];
      count_event[BANK_VC_BASE+CNT_VC_OUT_PACKETS*NUM_VCS+v] = output_event.packet[v];
      count_event[BANK_VC_BASE+CNT_VC_OUT_STALL*NUM_VCS+v] = output_event.stall[v];
      count_event[BANK_VC_BASE+CNT_VC_OUT_DISCARD*NUM_VCS+v] =
          output_event.link_down_discard[v] || output_event.drain_discard[v];
    end
  end

  // A port-reset flush adds its packets and its flits per VC at once
  logic [NUM_BANK_BULK-1:0][BANK_BULK_W-1:0] count_bulk;

  always_comb begin
    count_bulk[0] = input_flush.packets;
    for (int v = 0; v < NUM_VCS; v++) begin
      count_bulk[1+v] = input_flush.flits[v];
    end
  end

  always_comb begin
    reason_event = input_event.reason;
    reason_event[REASON_PORT_FLUSH] = input_event.reason[REASON_PORT_FLUSH]
        || (input_flush.valid && (input_flush.packets != '0));
  end

  klv_counter_bank u_counter_bank (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_id          (port_id),
    .counter_request  (counter_request),
    .count_event      (count_event),
    .count_bulk_valid (input_flush.valid),
    .count_bulk       (count_bulk),
    .counter_value    (counter_value)
  );

endmodule
