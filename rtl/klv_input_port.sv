// Input port: input front, route unit, adaptive unit, input buffer and row-bus arbiter
module klv_input_port
  import klv_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input port_t port_id,
    input logic  link_up,

    // Fault controller
    input  logic                         fault_input_end,
    input  logic                         fault_input_flush,
    output logic         [NUM_PORTS-1:0] input_busy,
    output logic                         input_quiet,
    output flush_event_t                 input_flush,

    // Link input
    input  logic               rx_valid,
    input  logic               rx_head,
    input  logic               rx_tail,
    input  logic               rx_poison,
    input  vc_t                rx_vc,
    input  logic [ FLIT_W-1:0] rx_data,
    output logic [NUM_VCS-1:0] rx_credit,

    // Configuration and counters
    input  cfg_global_t  cfg_global,
    input  cfg_port_t    cfg_port,
    input  table_write_t table_write,
    output in_event_t    input_event,
    input  stamp_t       age_clock,

    // Adaptive routing
    input  logic [NUM_PORTS-1:0]             port_dead,
    input  logic [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate,
    output logic                             nonminimal_event,

    // Row bus
    output logic                                   input_rowbus_valid,
    output int_flit_t                              input_rowbus_flit,
    output stamp_t                                 input_rowbus_stamp,
    output logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbus_lift,
    input  logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_credit,
    input  logic      [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_input_blocked
);

  // Route lookup
  logic                                     front_route_valid_s2;
  header_t                                  front_route_header_s2;
  vc_t                                      front_route_vc_s2;
  logic                                     route_front_valid_s4;
  port_t                                    route_front_port_s4;
  vc_t                                      route_front_vc_s4;
  logic                                     route_front_drop_s4;
  reason_e                                  route_front_reason_s4;
  adapt_side_t                              route_front_side_s4;

  // Front to buffer, through the adaptive decision
  logic                                     front_buffer_valid;
  int_flit_t                                front_buffer_flit;
  int_flit_t                                adaptive_buffer_flit;
  logic                                     front_buffer_trunc_valid;
  vc_t                                      front_buffer_trunc_vc;
  logic        [  NUM_VCS-1:0]              buffer_front_release;

  // Buffer and arbiter
  logic        [NUM_LISTS-1:0]              buffer_arbiter_list_valid;
  logic        [NUM_LISTS-1:0]              buffer_arbiter_list_tail;
  logic                                     buffer_arbiter_bypass_valid;
  int_flit_t                                buffer_arbiter_bypass_flit;
  logic        [TILE_COLS-1:0][NUM_VCS-1:0] buffer_arbiter_error_tail;
  logic                                     buffer_arbiter_read_valid;
  int_flit_t                                buffer_arbiter_read_flit;
  logic                                     arbiter_buffer_pop;
  logic        [   LIST_W-1:0]              arbiter_buffer_pop_list;
  logic                                     arbiter_buffer_bypass;
  logic                                     buffer_arbiter_early_valid;
  logic        [   LIST_W-1:0]              buffer_arbiter_early_list;
  logic                                     arbiter_buffer_early_valid;
  logic        [   LIST_W-1:0]              arbiter_buffer_early_list;

  klv_input_front u_input_front (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .port_id                 (port_id),
      .link_up                 (link_up),
      .fault_input_end         (fault_input_end),
      .fault_input_flush       (fault_input_flush),
      .rx_valid                (rx_valid),
      .rx_head                 (rx_head),
      .rx_tail                 (rx_tail),
      .rx_poison               (rx_poison),
      .rx_vc                   (rx_vc),
      .rx_data                 (rx_data),
      .rx_credit               (rx_credit),
      .cfg_global              (cfg_global),
      .cfg_port                (cfg_port),
      .front_event             (input_event),
      .front_route_valid_s2    (front_route_valid_s2),
      .front_route_header_s2   (front_route_header_s2),
      .front_route_vc_s2       (front_route_vc_s2),
      .route_front_valid_s4    (route_front_valid_s4),
      .route_front_port_s4     (route_front_port_s4),
      .route_front_vc_s4       (route_front_vc_s4),
      .route_front_drop_s4     (route_front_drop_s4),
      .route_front_reason_s4   (route_front_reason_s4),
      .front_buffer_valid      (front_buffer_valid),
      .front_buffer_flit       (front_buffer_flit),
      .front_buffer_trunc_valid(front_buffer_trunc_valid),
      .front_buffer_trunc_vc   (front_buffer_trunc_vc),
      .buffer_front_release    (buffer_front_release)
  );

  klv_route_unit u_route_unit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_global           (cfg_global),
      .port_id              (port_id),
      .table_write          (table_write),
      .front_route_valid_s2 (front_route_valid_s2),
      .front_route_header_s2(front_route_header_s2),
      .front_route_vc_s2    (front_route_vc_s2),
      .route_front_valid_s4 (route_front_valid_s4),
      .route_front_port_s4  (route_front_port_s4),
      .route_front_vc_s4    (route_front_vc_s4),
      .route_front_drop_s4  (route_front_drop_s4),
      .route_front_reason_s4(route_front_reason_s4),
      .port_dead            (port_dead),
      .cong_estimate        (cong_estimate),
      .route_front_side_s4  (route_front_side_s4)
  );

  klv_adaptive_unit u_adaptive_unit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_global          (cfg_global),
      .cong_estimate       (cong_estimate),
      .route_front_vc_s4   (route_front_vc_s4),
      .route_front_side_s4 (route_front_side_s4),
      .front_buffer_valid  (front_buffer_valid),
      .front_buffer_flit   (front_buffer_flit),
      .adaptive_buffer_flit(adaptive_buffer_flit),
      .nonminimal_event    (nonminimal_event)
  );

  klv_input_buffer u_input_buffer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (fault_input_flush),
      .front_buffer_valid         (front_buffer_valid),
      .front_buffer_flit          (adaptive_buffer_flit),
      .front_buffer_trunc_valid   (front_buffer_trunc_valid),
      .front_buffer_trunc_vc      (front_buffer_trunc_vc),
      .buffer_front_release       (buffer_front_release),
      .buffer_arbiter_list_valid  (buffer_arbiter_list_valid),
      .buffer_arbiter_list_tail   (buffer_arbiter_list_tail),
      .buffer_arbiter_bypass_valid(buffer_arbiter_bypass_valid),
      .buffer_arbiter_bypass_flit (buffer_arbiter_bypass_flit),
      .buffer_arbiter_error_tail  (buffer_arbiter_error_tail),
      .buffer_arbiter_read_valid  (buffer_arbiter_read_valid),
      .buffer_arbiter_read_flit   (buffer_arbiter_read_flit),
      .arbiter_buffer_pop         (arbiter_buffer_pop),
      .arbiter_buffer_pop_list    (arbiter_buffer_pop_list),
      .arbiter_buffer_bypass      (arbiter_buffer_bypass),
      .buffer_arbiter_early_valid (buffer_arbiter_early_valid),
      .buffer_arbiter_early_list  (buffer_arbiter_early_list),
      .arbiter_buffer_early_valid (arbiter_buffer_early_valid),
      .arbiter_buffer_early_list  (arbiter_buffer_early_list)
  );

  klv_rowbus_arbiter u_rowbus_arbiter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fault_input_flush          (fault_input_flush),
      .buffer_arbiter_list_valid  (buffer_arbiter_list_valid),
      .buffer_arbiter_list_tail   (buffer_arbiter_list_tail),
      .buffer_arbiter_bypass_valid(buffer_arbiter_bypass_valid),
      .buffer_arbiter_bypass_flit (buffer_arbiter_bypass_flit),
      .buffer_arbiter_error_tail  (buffer_arbiter_error_tail),
      .buffer_arbiter_read_valid  (buffer_arbiter_read_valid),
      .buffer_arbiter_read_flit   (buffer_arbiter_read_flit),
      .arbiter_buffer_pop         (arbiter_buffer_pop),
      .arbiter_buffer_pop_list    (arbiter_buffer_pop_list),
      .arbiter_buffer_bypass      (arbiter_buffer_bypass),
      .buffer_arbiter_early_valid (buffer_arbiter_early_valid),
      .buffer_arbiter_early_list  (buffer_arbiter_early_list),
      .arbiter_buffer_early_valid (arbiter_buffer_early_valid),
      .arbiter_buffer_early_list  (arbiter_buffer_early_list),
      .cfg_class_weight           (cfg_global.class_weight),
      .cfg_age_threshold          (cfg_global.age_threshold),
      .age_clock                  (age_clock),
      .rowbuf_input_credit        (rowbuf_input_credit),
      .rowbuf_input_blocked       (rowbuf_input_blocked),
      .input_rowbus_valid         (input_rowbus_valid),
      .input_rowbus_flit          (input_rowbus_flit),
      .input_rowbus_stamp         (input_rowbus_stamp),
      .rowbus_lift                (rowbus_lift)
  );

  klv_input_busy u_input_busy (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_input_flush (fault_input_flush),
      .front_buffer_valid(front_buffer_valid),
      .buffer_read_valid (buffer_arbiter_read_valid),
      .arbiter_bypass    (arbiter_buffer_bypass),
      .front_buffer_flit (adaptive_buffer_flit),
      .buffer_read_flit  (buffer_arbiter_read_flit),
      .input_rowbus_flit (input_rowbus_flit),
      .input_rowbus_valid(input_rowbus_valid),
      .input_busy        (input_busy),
      .input_quiet       (input_quiet),
      .input_flush       (input_flush)
  );

endmodule
