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
  input  logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_input_credit,
  input  logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_input_blocked,

  // Row buses of the row and credits back to their inputs
  input  logic [TILE_COLS-1:0]                   rowbus_valid,
  input  int_flit_t [TILE_COLS-1:0]              rowbus_flit,
  output logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_credit,
  output logic [TILE_COLS-1:0][NUM_VCS-1:0]      rowbuf_blocked,

  // Column channels from the subswitch, and their credits
  output logic [TILE_ROWS-1:0]                   subsw_colch_valid,
  output int_flit_t [TILE_ROWS-1:0]              subsw_colch_flit,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] subsw_colch_reqcount,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0]      subsw_colbuf_credit,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0]      subsw_colbuf_blocked,

  // Column channels into the column buffers, and their credits
  input  logic [TILE_ROWS-1:0]                   colbuf_colch_valid,
  input  int_flit_t [TILE_ROWS-1:0]              colbuf_colch_flit,
  input  logic [TILE_ROWS-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] colbuf_colch_reqcount,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0]      colbuf_credit,
  output logic [TILE_ROWS-1:0][NUM_VCS-1:0]      colbuf_blocked,

  // Configuration and counters
  input  cfg_global_t                            cfg_global,
  input  cfg_port_t                              cfg_port,
  input  table_write_t                           table_write,
  input  logic [CNT_SEL_W-1:0]                   counter_select,
  output logic [COUNTER_W-1:0]                   in_counter_value,
  output logic [COUNTER_W-1:0]                   out_counter_value,
  output logic [NUM_REASONS-1:0]                 reason_event,

  // Adaptive routing: dead links, congestion broadcast, non-minimal packets
  input  logic [NUM_PORTS-1:0]                   port_dead,
  output logic [CONG_W-1:0]                      cong_estimate,
  input  logic [TILE_COLS-1:0][CONG_W-1:0]       cong_row_in,
  output logic [TILE_COLS-1:0][CONG_W-1:0]       cong_row_out,
  input  logic [TILE_ROWS-1:0][TILE_COLS-1:0][CONG_W-1:0] cong_column_in,
  output logic                                   nonminimal_event
);

  port_t port_id;
  logic  ready_q;
  logic  link_up;

  assign port_id = port_t'({tile_row, tile_col});

  // Port ready follows the synchronized reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ready   = ready_q;
  assign link_up = ready_q & partner_ready;

  logic [NUM_PORTS-1:0][CONG_W-1:0] cong_all;

  klv_congestion_relay u_congestion_relay (
    .clk            (clk),
    .rst_n          (rst_n),
    .cong_row_in    (cong_row_in),
    .cong_row_out   (cong_row_out),
    .cong_column_in (cong_column_in),
    .cong_estimate  (cong_all)
  );

  klv_input_port u_input_port (
    .clk                  (clk),
    .rst_n                (rst_n),
    .port_id              (port_id),
    .link_up              (link_up),
    .rx_valid             (rx_valid),
    .rx_head              (rx_head),
    .rx_tail              (rx_tail),
    .rx_poison            (rx_poison),
    .rx_vc                (rx_vc),
    .rx_data              (rx_data),
    .rx_credit            (rx_credit),
    .cfg_global           (cfg_global),
    .cfg_port             (cfg_port),
    .table_write          (table_write),
    .counter_select       (counter_select),
    .counter_value        (in_counter_value),
    .reason_event         (reason_event),
    .input_rowbus_valid   (input_rowbus_valid),
    .input_rowbus_flit    (input_rowbus_flit),
    .rowbuf_input_credit  (rowbuf_input_credit),
    .rowbuf_input_blocked (rowbuf_input_blocked),
    .port_dead            (port_dead),
    .cong_estimate        (cong_all),
    .nonminimal_event     (nonminimal_event)
  );

  klv_tile_switch u_tile_switch (
    .clk            (clk),
    .rst_n          (rst_n),
    .tile_row       (tile_row),
    .tile_col       (tile_col),
    .cfg_global     (cfg_global),
    .rowbus_valid   (rowbus_valid),
    .rowbus_flit    (rowbus_flit),
    .rowbuf_credit  (rowbuf_credit),
    .rowbuf_blocked (rowbuf_blocked),
    .colch_valid    (subsw_colch_valid),
    .colch_flit     (subsw_colch_flit),
    .colch_reqcount (subsw_colch_reqcount),
    .colbuf_credit  (subsw_colbuf_credit),
    .colbuf_blocked (subsw_colbuf_blocked)
  );

  klv_tile_output u_tile_output (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .cfg_global     (cfg_global),
    .cfg_port       (cfg_port),
    .counter_select (counter_select),
    .counter_value  (out_counter_value),
    .colch_valid    (colbuf_colch_valid),
    .colch_flit     (colbuf_colch_flit),
    .colch_reqcount (colbuf_colch_reqcount),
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

endmodule
