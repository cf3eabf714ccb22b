// Kelvin-RTR top: tile array, row buses, column channels and registers
module klv_router
  import klv_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Link inputs
  input  logic [NUM_PORTS-1:0]                  rx_valid,
  input  logic [NUM_PORTS-1:0]                  rx_head,
  input  logic [NUM_PORTS-1:0]                  rx_tail,
  input  logic [NUM_PORTS-1:0]                  rx_poison,
  input  logic [NUM_PORTS-1:0][VC_W-1:0]        rx_vc,
  input  logic [NUM_PORTS-1:0][FLIT_W-1:0]      rx_data,
  output logic [NUM_PORTS-1:0][NUM_VCS-1:0]     rx_credit,
  output logic [NUM_PORTS-1:0]                  ready,
  input  logic [NUM_PORTS-1:0]                  partner_ready,

  // Link outputs
  output logic [NUM_PORTS-1:0]                  tx_valid,
  output logic [NUM_PORTS-1:0]                  tx_head,
  output logic [NUM_PORTS-1:0]                  tx_tail,
  output logic [NUM_PORTS-1:0]                  tx_poison,
  output logic [NUM_PORTS-1:0][VC_W-1:0]        tx_vc,
  output logic [NUM_PORTS-1:0][FLIT_W-1:0]      tx_data,
  input  logic [NUM_PORTS-1:0][NUM_VCS-1:0]     tx_credit,

  // Management
  input  logic                                  apb_psel,
  input  logic                                  apb_penable,
  input  logic                                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0]                 apb_paddr,
  input  logic [APB_DATA_W-1:0]                 apb_pwdata,
  input  logic [3:0]                            apb_pstrb,
  input  logic [2:0]                            apb_pprot,
  output logic [APB_DATA_W-1:0]                 apb_prdata,
  output logic                                  apb_pready,
  output logic                                  apb_pslverr,
  output logic                                  irq
);

  localparam int R = TILE_ROWS;
  localparam int C = TILE_COLS;

  logic rst_n_sync;

  cfg_global_t                                   cfg_global;
  logic                                          cfg_update;
  cfg_port_t [NUM_PORTS-1:0]                     cfg_port;
  table_write_t                                  table_write;
  counter_request_t                              counter_request;
  logic [R-1:0][COUNTER_W-1:0]                   counter_row_value;
  logic [NUM_PORTS-1:0][COUNTER_W-1:0]           counter_value;

  // Configuration, table writes and counter requests after distribution
  cfg_global_t [R-1:0]                           row_cfg_global;
  logic [R-1:0]                                  row_cfg_update;
  table_write_t [R-1:0]                          row_table_write;
  counter_request_t [R-1:0]                      row_counter_request;
  logic [NUM_PORTS-1:0][NUM_REASONS-1:0]         reason_event;
  port_ctrl_t [NUM_PORTS-1:0]                    port_ctrl;
  port_status_t [NUM_PORTS-1:0]                  port_status;

  // Down ports and drain busy, each crossing the array through one register
  // stage here on top of the tile registers
  logic [NUM_PORTS-1:0]                          port_down;
  logic [NUM_PORTS-1:0]                          port_down_q;
  logic [NUM_PORTS-1:0]                          drain_busy [R][C];
  logic [R-1:0][NUM_PORTS-1:0]                   drain_busy_row_q;
  logic [NUM_PORTS-1:0]                          drain_busy_all_q;

  // Tile-to-tile wiring, indexed [row][column] of the tile that drives it
  logic                                          input_rowbus_valid [R][C];
  int_flit_t                                     input_rowbus_flit [R][C];
  stamp_t                                        input_rowbus_stamp [R][C];
  logic      [C-1:0][NUM_VCS-1:0]                input_rowbus_lift [R][C];
  logic [C-1:0][NUM_VCS-1:0]                     rowbuf_credit [R][C];
  logic [C-1:0][NUM_VCS-1:0]                     rowbuf_blocked [R][C];
  logic [R-1:0]                                  subsw_colch_valid [R][C];
  int_flit_t [R-1:0]                             subsw_colch_flit [R][C];
  stamp_t [R-1:0]                                subsw_colch_stamp [R][C];
  logic [R-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0]     subsw_colch_reqcount [R][C];
  logic [R-1:0][NUM_VCS-1:0]                     subsw_colch_lifted [R][C];
  logic [R-1:0][NUM_VCS-1:0]                     colbuf_credit [R][C];
  logic [R-1:0][NUM_VCS-1:0]                     colbuf_blocked [R][C];
  logic [CONG_W-1:0]                             cong_estimate [R][C];
  logic [C-1:0][CONG_W-1:0]                      cong_row_out [R][C];

  klv_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .rst_n_sync  (rst_n_sync)
  );

  klv_regs u_regs (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_prdata        (apb_prdata),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .irq               (irq),
    .cfg_global        (cfg_global),
    .cfg_update        (cfg_update),
    .cfg_port          (cfg_port),
    .table_write       (table_write),
    .port_ctrl         (port_ctrl),
    .port_status       (port_status),
    .counter_request   (counter_request),
    .counter_row_value (counter_row_value),
    .reason_event      (reason_event)
  );

  klv_regs_fanout u_regs_fanout (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .cfg_global          (cfg_global),
    .cfg_update          (cfg_update),
    .table_write         (table_write),
    .counter_request     (counter_request),
    .counter_row_value   (counter_row_value),
    .row_cfg_global      (row_cfg_global),
    .row_cfg_update      (row_cfg_update),
    .row_table_write     (row_table_write),
    .row_counter_request (row_counter_request),
    .counter_value       (counter_value)
  );

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      port_down_q <= '0;
    end else begin
      port_down_q <= port_down;
    end
  end

  // Busy vectors OR-reduced over each row, then over the rows
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      drain_busy_row_q <= '0;
    end else begin
      for (int row = 0; row < R; row++) begin
        logic [NUM_PORTS-1:0] row_busy;
        row_busy = '0;
        for (int col = 0; col < C; col++) begin
          row_busy = row_busy | drain_busy[row][col];
        end
        drain_busy_row_q[row] <= row_busy;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      drain_busy_all_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic any_row;
        any_row = 1'b0;
        for (int row = 0; row < R; row++) begin
          any_row = any_row || drain_busy_row_q[row][port];
        end
        drain_busy_all_q[port] <= any_row;
      end
    end
  end

  for (genvar row = 0; row < R; row++) begin : g_row
    for (genvar col = 0; col < C; col++) begin : g_col
      localparam int Port = row * C + col;

      logic [C-1:0]                              row_rowbus_valid;
      int_flit_t [C-1:0]                         row_rowbus_flit;
      stamp_t [C-1:0]                            row_rowbus_stamp;
      logic [C-1:0][NUM_VCS-1:0]                 row_rowbus_lift;
      logic [C-1:0][NUM_VCS-1:0]                 own_rowbuf_credit;
      logic [C-1:0][NUM_VCS-1:0]                 own_rowbuf_blocked;
      logic [R-1:0]                              col_colch_valid;
      int_flit_t [R-1:0]                         col_colch_flit;
      stamp_t [R-1:0]                            col_colch_stamp;
      logic [R-1:0][NUM_VCS-1:0][REQCOUNT_W-1:0] col_colch_reqcount;
      logic [R-1:0][NUM_VCS-1:0]                 col_colch_lifted;
      logic [R-1:0][NUM_VCS-1:0]                 own_colbuf_credit;
      logic [R-1:0][NUM_VCS-1:0]                 own_colbuf_blocked;
      logic [C-1:0][CONG_W-1:0]                  row_cong;
      logic [R-1:0][C-1:0][CONG_W-1:0]           column_cong;

      // Row buses of this row, and credits from each tile of the row
      for (genvar j = 0; j < C; j++) begin : g_row_links
        assign row_rowbus_valid[j]   = input_rowbus_valid[row][j];
        assign row_rowbus_flit[j]    = input_rowbus_flit[row][j];
        assign row_rowbus_stamp[j]   = input_rowbus_stamp[row][j];
        assign row_rowbus_lift[j]    = input_rowbus_lift[row][j][col];
        assign own_rowbuf_credit[j]  = rowbuf_credit[row][j][col];
        assign own_rowbuf_blocked[j] = rowbuf_blocked[row][j][col];
        assign row_cong[j]           = cong_estimate[row][j];
      end

      // Column channels of this column, and credits from each output
      for (genvar k = 0; k < R; k++) begin : g_col_links
        assign col_colch_valid[k]    = subsw_colch_valid[k][col][row];
        assign col_colch_flit[k]     = subsw_colch_flit[k][col][row];
        assign col_colch_stamp[k]    = subsw_colch_stamp[k][col][row];
        assign col_colch_reqcount[k] = subsw_colch_reqcount[k][col][row];
        assign col_colch_lifted[k]   = subsw_colch_lifted[k][col][row];
        assign own_colbuf_credit[k]  = colbuf_credit[k][col][row];
        assign own_colbuf_blocked[k] = colbuf_blocked[k][col][row];
        assign column_cong[k]        = cong_row_out[k][col];
      end

      klv_tile u_tile (
        .clk                   (clk),
        .rst_n                 (rst_n_sync),
        .tile_row              (ROW_W'(row)),
        .tile_col              (COL_W'(col)),
        .rx_valid              (rx_valid[Port]),
        .rx_head               (rx_head[Port]),
        .rx_tail               (rx_tail[Port]),
        .rx_poison             (rx_poison[Port]),
        .rx_vc                 (rx_vc[Port]),
        .rx_data               (rx_data[Port]),
        .rx_credit             (rx_credit[Port]),
        .ready                 (ready[Port]),
        .partner_ready         (partner_ready[Port]),
        .tx_valid              (tx_valid[Port]),
        .tx_head               (tx_head[Port]),
        .tx_tail               (tx_tail[Port]),
        .tx_poison             (tx_poison[Port]),
        .tx_vc                 (tx_vc[Port]),
        .tx_data               (tx_data[Port]),
        .tx_credit             (tx_credit[Port]),
        .input_rowbus_valid    (input_rowbus_valid[row][col]),
        .input_rowbus_flit     (input_rowbus_flit[row][col]),
        .input_rowbus_stamp    (input_rowbus_stamp[row][col]),
        .input_rowbus_lift     (input_rowbus_lift[row][col]),
        .rowbuf_input_credit   (own_rowbuf_credit),
        .rowbuf_input_blocked  (own_rowbuf_blocked),
        .rowbus_valid          (row_rowbus_valid),
        .rowbus_flit           (row_rowbus_flit),
        .rowbus_stamp          (row_rowbus_stamp),
        .rowbus_lift           (row_rowbus_lift),
        .rowbuf_credit         (rowbuf_credit[row][col]),
        .rowbuf_blocked        (rowbuf_blocked[row][col]),
        .subsw_colch_valid     (subsw_colch_valid[row][col]),
        .subsw_colch_flit      (subsw_colch_flit[row][col]),
        .subsw_colch_stamp     (subsw_colch_stamp[row][col]),
        .subsw_colch_reqcount  (subsw_colch_reqcount[row][col]),
        .subsw_colch_lifted    (subsw_colch_lifted[row][col]),
        .subsw_colbuf_credit   (own_colbuf_credit),
        .subsw_colbuf_blocked  (own_colbuf_blocked),
        .colbuf_colch_valid    (col_colch_valid),
        .colbuf_colch_flit     (col_colch_flit),
        .colbuf_colch_stamp    (col_colch_stamp),
        .colbuf_colch_reqcount (col_colch_reqcount),
        .colbuf_colch_lifted   (col_colch_lifted),
        .colbuf_credit         (colbuf_credit[row][col]),
        .colbuf_blocked        (colbuf_blocked[row][col]),
        .port_ctrl             (port_ctrl[Port]),
        .port_status           (port_status[Port]),
        .port_down             (port_down[Port]),
        .port_dead             (port_down_q),
        .drain_busy            (drain_busy[row][col]),
        .drain_busy_all        (drain_busy_all_q),
        .cfg_global            (row_cfg_global[row]),
        .cfg_update            (row_cfg_update[row]),
        .cfg_port              (cfg_port[Port]),
        .table_write           (row_table_write[row]),
        .counter_request       (row_counter_request[row]),
        .counter_value         (counter_value[Port]),
        .reason_event          (reason_event[Port]),
        .cong_estimate         (cong_estimate[row][col]),
        .cong_row_in           (row_cong),
        .cong_row_out          (cong_row_out[row][col]),
        .cong_column_in        (column_cong)
      );
    end
  end

endmodule
