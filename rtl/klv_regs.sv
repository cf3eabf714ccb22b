// APB4 register block
//
// Every APB transfer runs through the same fixed sequence, one step per
// cycle: capture, decode, fetch, select, sum, commit and respond, so each
// step holds at most one narrow add or one wide mux. The per-port counters
// live in the tiles and are read by broadcasting counter_select and picking
// the port from their registered values. apb_pready comes from a flop that
// is clear in reset, which holds off any transfer until the block is out of
// reset.
module klv_regs
  import klv_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // APB4 completer
    input  logic                                             apb_psel,
    input  logic                                             apb_penable,
    input  logic                                             apb_pwrite,
    input  logic         [  APB_ADDR_W-1:0]                  apb_paddr,
    input  logic         [  APB_DATA_W-1:0]                  apb_pwdata,
    input  logic         [APB_DATA_W/8-1:0]                  apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection type is ignored
    input  logic         [             2:0]                  apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  APB_DATA_W-1:0]                  apb_prdata,
    output logic                                             apb_pready,
    output logic                                             apb_pslverr,
    output logic                                             irq,
    // Configuration
    output cfg_global_t                                      cfg_global,
    output cfg_port_t    [   NUM_PORTS-1:0]                  cfg_port,
    output table_write_t                                     table_write,
    // Counters and events from the tiles
    output logic         [   CNT_SEL_W-1:0]                  counter_select,
    input  logic         [   NUM_PORTS-1:0][  COUNTER_W-1:0] in_counter_value,
    input  logic         [   NUM_PORTS-1:0][  COUNTER_W-1:0] out_counter_value,
    input  logic         [   NUM_PORTS-1:0][NUM_REASONS-1:0] reason_event
);

  // Address layout
  localparam int WORD_LSB = 2;
  localparam int PORT_VC_REGION_W = 11;
  localparam int COUNTER_REGION_W = 13;
  localparam int COUNTER_STRIDE_W = 7;
  localparam int VC_FIELD_W = $clog2(VC_STRIDE);
  localparam int PORT_FIELD_W = 6;
  localparam int NUM_IN_COUNTERS = 18;
  localparam int NUM_OUT_COUNTERS = 3;
  localparam int VALID_WORD_PORTS = 32;
  localparam int VALID_WORDS = 2;
  localparam int ROLE_WORD_PORTS = 16;
  localparam int ROLE_WORDS = 4;
  localparam int STROBE_W = APB_DATA_W / 8;

  // Field limits
  localparam int FIELD_WIDTH_MAX = 6;
  localparam int GROUP_WIDTH_MAX = 10;
  localparam int FIELD_WIDTH_SUM_MAX = 20;
  localparam int ALLOT_MIN = 2;
  localparam int DS_ALLOT_MAX = 256;
  localparam int ALLOT_SUM_W = ALLOT_W + VC_W;
  localparam int NUM_PAIRS = (NUM_VCS + 1) / 2;

  // Reset values
  localparam logic [2:0] TERMINAL_WIDTH_RESET = 3'd4;
  localparam logic [2:0] ROUTER_WIDTH_RESET = 3'd5;
  localparam logic [3:0] GROUP_WIDTH_RESET = 4'd10;

  typedef enum logic [4:0] {
    KIND_NONE,
    KIND_ID,
    KIND_PARAMS,
    KIND_CTRL,
    KIND_STATUS,
    KIND_ROUTER_ID,
    KIND_FIELD_WIDTHS,
    KIND_INPUT_TIMEOUT,
    KIND_INT_STATUS,
    KIND_INT_ENABLE,
    KIND_PORT_VALID,
    KIND_PORT_ROLE,
    KIND_ALLOTMENT,
    KIND_RESERVATION,
    KIND_DS_ALLOTMENT,
    KIND_GROUP_TABLE,
    KIND_INGROUP_TABLE,
    KIND_IN_COUNTER,
    KIND_OUT_COUNTER
  } access_kind_e;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DECODE,
    STEP_FETCH,
    STEP_SELECT,
    STEP_SUM,
    STEP_COMMIT,
    STEP_RESPOND
  } step_e;

  // Configuration state
  logic                                              adaptive_enable_q;
  logic                                              active_bank_q;
  logic         [GROUP_FIELD_W-1:0]                  group_id_q;
  logic         [              5:0]                  router_id_q;
  logic         [              2:0]                  terminal_width_q;
  logic         [              2:0]                  router_width_q;
  logic         [              3:0]                  group_width_q;
  logic         [    TIMEOUT_W-1:0]                  input_timeout_q;
  logic         [  NUM_REASONS-1:0]                  int_status_q;
  logic         [  NUM_REASONS-1:0]                  int_enable_q;
  logic         [    NUM_PORTS-1:0]                  port_valid_q;
  logic         [    NUM_PORTS-1:0][            1:0] port_role_q;
  allot_t       [    NUM_PORTS-1:0][    NUM_VCS-1:0] allotment_q;
  allot_t       [    NUM_PORTS-1:0][    NUM_VCS-1:0] reservation_q;
  allot_t       [    NUM_PORTS-1:0][    NUM_VCS-1:0] ds_allotment_q;
  table_write_t                                      table_write_q;
  logic         [  NUM_REASONS-1:0]                  event_any_q;

  // Transfer state
  step_e                                             step_q;
  logic         [   APB_ADDR_W-1:0]                  request_addr_q;
  logic         [   APB_DATA_W-1:0]                  request_data_q;
  logic                                              request_write_q;
  logic                                              request_strobe_ok_q;
  access_kind_e                                      kind_q;
  logic         [       PORT_W-1:0]                  port_q;
  vc_t                                               vc_q;
  logic         [              1:0]                  word_q;
  logic         [   GT_INDEX_W-1:0]                  table_index_q;
  logic                                              decode_error_q;
  logic                                              value_ok_q;
  logic         [    CNT_SEL_W-1:0]                  counter_select_q;
  logic         [   APB_DATA_W-1:0]                  global_read_q;
  allot_t       [      NUM_VCS-1:0]                  allotment_row_q;
  allot_t       [      NUM_VCS-1:0]                  other_row_q;
  allot_t                                            field_read_q;
  logic         [    NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] pair_sum_q;
  logic         [  ALLOT_SUM_W-1:0]                  allotment_sum_q;
  logic         [   APB_DATA_W-1:0]                  prdata_q;
  logic                                              pready_q;
  logic                                              pslverr_q;

  // Sequence
  logic                                              start;
  logic                                              commit;
  logic                                              commit_write;
  logic                                              refused;

  assign start = (step_q == STEP_IDLE) && apb_psel && apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
    end else begin
      unique case (step_q)
        STEP_IDLE:    if (start) step_q <= STEP_DECODE;
        STEP_DECODE:  step_q <= STEP_FETCH;
        STEP_FETCH:   step_q <= STEP_SELECT;
        STEP_SELECT:  step_q <= STEP_SUM;
        STEP_SUM:     step_q <= STEP_COMMIT;
        STEP_COMMIT:  step_q <= STEP_RESPOND;
        STEP_RESPOND: step_q <= STEP_IDLE;
        default:      step_q <= STEP_IDLE;
      endcase
    end
  end

  // Capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_addr_q      <= '0;
      request_data_q      <= '0;
      request_write_q     <= 1'b0;
      request_strobe_ok_q <= 1'b0;
    end else if (start) begin
      request_addr_q      <= apb_paddr;
      request_data_q      <= apb_pwdata;
      request_write_q     <= apb_pwrite;
      request_strobe_ok_q <= (apb_pstrb == {STROBE_W{1'b1}});
    end
  end

  // Decode
  access_kind_e                    decode_kind;
  logic         [PORT_FIELD_W-1:0] addr_port_field;
  logic         [PORT_FIELD_W-1:0] addr_counter_port_field;
  logic         [  VC_FIELD_W-1:0] addr_vc_field;
  logic         [   CNT_SEL_W-1:0] addr_counter_field;
  logic                            decode_exists;
  logic                            decode_read_only;
  logic                            decode_value_ok;
  allot_t                          write_allot;
  logic         [             2:0] write_terminal_width;
  logic         [             2:0] write_router_width;
  logic         [             3:0] write_group_width;

  assign addr_vc_field = request_addr_q[WORD_LSB+:VC_FIELD_W];
  assign addr_port_field = request_addr_q[WORD_LSB+VC_FIELD_W+:PORT_FIELD_W];
  assign addr_counter_field = request_addr_q[WORD_LSB+:CNT_SEL_W];
  assign addr_counter_port_field = request_addr_q[COUNTER_STRIDE_W+:PORT_FIELD_W];

  function automatic logic in_region(input logic [APB_ADDR_W-1:0] addr,
                                     input logic [APB_ADDR_W-1:0] base, input int region_w);
    return (addr >> region_w) == (base >> region_w);
  endfunction

  always_comb begin
    decode_kind   = KIND_NONE;
    decode_exists = 1'b1;
    unique case (request_addr_q & ~APB_ADDR_W'(3))
      REG_ID: decode_kind = KIND_ID;
      REG_PARAMS: decode_kind = KIND_PARAMS;
      REG_CTRL: decode_kind = KIND_CTRL;
      REG_STATUS: decode_kind = KIND_STATUS;
      REG_ROUTER_ID: decode_kind = KIND_ROUTER_ID;
      REG_FIELD_WIDTHS: decode_kind = KIND_FIELD_WIDTHS;
      REG_INPUT_TIMEOUT: decode_kind = KIND_INPUT_TIMEOUT;
      REG_INT_STATUS: decode_kind = KIND_INT_STATUS;
      REG_INT_ENABLE: decode_kind = KIND_INT_ENABLE;
      REG_PORT_VALID_LO: decode_kind = KIND_PORT_VALID;
      REG_PORT_VALID_HI: begin
        decode_kind   = KIND_PORT_VALID;
        decode_exists = NUM_PORTS > VALID_WORD_PORTS;
      end
      REG_PORT_ROLE_BASE, REG_PORT_ROLE_BASE + 16'h4, REG_PORT_ROLE_BASE + 16'h8,
          REG_PORT_ROLE_BASE + 16'hC: begin
        decode_kind   = KIND_PORT_ROLE;
        decode_exists = int'(request_addr_q[WORD_LSB+:2]) * ROLE_WORD_PORTS < NUM_PORTS;
      end
      default: begin
        if (in_region(request_addr_q, REG_ALLOTMENT_BASE, PORT_VC_REGION_W)) begin
          decode_kind = KIND_ALLOTMENT;
        end else if (in_region(request_addr_q, REG_RESERVATION_BASE, PORT_VC_REGION_W)) begin
          decode_kind = KIND_RESERVATION;
        end else if (in_region(request_addr_q, REG_DS_ALLOTMENT_BASE, PORT_VC_REGION_W)) begin
          decode_kind = KIND_DS_ALLOTMENT;
        end else if (in_region(request_addr_q, REG_GROUP_TABLE_BASE, GT_INDEX_W + WORD_LSB)) begin
          decode_kind = KIND_GROUP_TABLE;
        end else if (in_region(request_addr_q, REG_INGROUP_TABLE_BASE, IG_INDEX_W + WORD_LSB)) begin
          decode_kind = KIND_INGROUP_TABLE;
        end else if (in_region(request_addr_q, REG_IN_COUNTER_BASE, COUNTER_REGION_W)) begin
          decode_kind = KIND_IN_COUNTER;
        end else if (in_region(request_addr_q, REG_OUT_COUNTER_BASE, COUNTER_REGION_W)) begin
          decode_kind = KIND_OUT_COUNTER;
        end
        if (decode_kind inside {KIND_ALLOTMENT, KIND_RESERVATION, KIND_DS_ALLOTMENT}) begin
          decode_exists = (int'(addr_port_field) < NUM_PORTS) && (int'(addr_vc_field) < NUM_VCS);
        end else if (decode_kind == KIND_IN_COUNTER) begin
          decode_exists = (int'(addr_counter_port_field) < NUM_PORTS) &&
              (int'(addr_counter_field) < NUM_IN_COUNTERS);
        end else if (decode_kind == KIND_OUT_COUNTER) begin
          decode_exists = (int'(addr_counter_port_field) < NUM_PORTS) &&
              (int'(addr_counter_field) < NUM_OUT_COUNTERS);
        end
      end
    endcase
  end

  assign decode_read_only = decode_kind inside {KIND_ID, KIND_PARAMS, KIND_STATUS,
      KIND_IN_COUNTER, KIND_OUT_COUNTER};

  // Write value checks, except the allotment sum
  assign write_allot = request_data_q[ALLOT_W-1:0];
  assign write_terminal_width = request_data_q[2:0];
  assign write_router_width = request_data_q[10:8];
  assign write_group_width = request_data_q[19:16];

  always_comb begin
    unique case (decode_kind)
      KIND_FIELD_WIDTHS:
      decode_value_ok = (int'(write_terminal_width) <= FIELD_WIDTH_MAX) &&
          (int'(write_router_width) <= FIELD_WIDTH_MAX) &&
          (int'(write_group_width) <= GROUP_WIDTH_MAX) &&
          (int'(write_terminal_width) + int'(write_router_width) + int'(write_group_width) <=
           FIELD_WIDTH_SUM_MAX);
      KIND_ALLOTMENT:
      decode_value_ok = (int'(write_allot) >= ALLOT_MIN) && (int'(write_allot) <= IBUF_DEPTH);
      KIND_RESERVATION: decode_value_ok = int'(write_allot) <= IBUF_DEPTH;
      KIND_DS_ALLOTMENT: decode_value_ok = int'(write_allot) <= DS_ALLOT_MAX;
      default: decode_value_ok = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q         <= KIND_NONE;
      port_q         <= '0;
      vc_q           <= '0;
      word_q         <= '0;
      table_index_q  <= '0;
      decode_error_q <= 1'b0;
      value_ok_q     <= 1'b0;
    end else if (step_q == STEP_DECODE) begin
      kind_q <= decode_kind;
      port_q <= (decode_kind inside {KIND_IN_COUNTER, KIND_OUT_COUNTER}) ?
          PORT_W'(addr_counter_port_field) : PORT_W'(addr_port_field);
      vc_q <= VC_W'(addr_vc_field);
      word_q <= request_addr_q[WORD_LSB+:2];
      table_index_q <= request_addr_q[WORD_LSB+:GT_INDEX_W];
      decode_error_q <= (decode_kind == KIND_NONE) || !decode_exists ||
          (request_write_q && (decode_read_only || !request_strobe_ok_q));
      value_ok_q <= decode_value_ok;
    end
  end

  // The select changes at the end of decode, the tiles register their
  // counter one cycle later, and we take it at the end of sum, one cycle
  // after that. The spare cycle leaves room for a pipeline register in the
  // broadcast to the tiles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_select_q <= '0;
    end else if (step_q == STEP_DECODE &&
                 decode_kind inside {KIND_IN_COUNTER, KIND_OUT_COUNTER}) begin
      counter_select_q <= addr_counter_field;
    end
  end

  assign counter_select = counter_select_q;

  // Fetch
  logic [VALID_WORDS*APB_DATA_W-1:0] port_valid_padded;
  logic [ROLE_WORDS*APB_DATA_W-1:0] port_role_padded;
  logic [APB_DATA_W-1:0] global_read;

  assign port_valid_padded = (VALID_WORDS * APB_DATA_W)'(port_valid_q);
  assign port_role_padded  = (ROLE_WORDS * APB_DATA_W)'(port_role_q);

  always_comb begin
    global_read = '0;
    unique case (kind_q)
      KIND_ID: global_read = KLV_ID_VALUE;
      KIND_PARAMS: global_read = {16'(IBUF_DEPTH), 8'(NUM_VCS), 8'(NUM_PORTS)};
      KIND_CTRL: global_read = APB_DATA_W'(adaptive_enable_q);
      KIND_STATUS: global_read = APB_DATA_W'(active_bank_q);
      KIND_ROUTER_ID: global_read = {10'd0, router_id_q, 6'd0, group_id_q};
      KIND_FIELD_WIDTHS:
      global_read = {12'd0, group_width_q, 5'd0, router_width_q, 5'd0, terminal_width_q};
      KIND_INPUT_TIMEOUT: global_read = APB_DATA_W'(input_timeout_q);
      KIND_INT_STATUS: global_read = APB_DATA_W'(int_status_q);
      KIND_INT_ENABLE: global_read = APB_DATA_W'(int_enable_q);
      KIND_PORT_VALID: global_read = port_valid_padded[word_q[0]*APB_DATA_W+:APB_DATA_W];
      KIND_PORT_ROLE: global_read = port_role_padded[word_q*APB_DATA_W+:APB_DATA_W];
      default: global_read = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_read_q   <= '0;
      allotment_row_q <= '0;
      other_row_q     <= '0;
    end else if (step_q == STEP_FETCH) begin
      global_read_q <= global_read;
      allotment_row_q <= allotment_q[port_q];
      other_row_q <= (kind_q == KIND_RESERVATION) ? reservation_q[port_q] : ds_allotment_q[port_q];
    end
  end

  // Select, with the written allotment in place of the old one
  logic [NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] pair_sum;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_sum[pair] = '0;
      for (int lane = 2 * pair; lane < 2 * pair + 2 && lane < NUM_VCS; lane++) begin
        pair_sum[pair] = pair_sum[pair] +
            ALLOT_SUM_W'((lane == int'(vc_q)) ? write_allot : allotment_row_q[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_read_q <= '0;
      pair_sum_q   <= '0;
    end else if (step_q == STEP_SELECT) begin
      field_read_q <= (kind_q == KIND_ALLOTMENT) ? allotment_row_q[vc_q] : other_row_q[vc_q];
      pair_sum_q   <= pair_sum;
    end
  end

  // Sum as a balanced tree, and the counter read in two mux levels
  localparam int MUX_LOW_W = (PORT_W > 3) ? 3 : PORT_W;
  localparam int MUX_GROUPS = NUM_PORTS >> MUX_LOW_W;

  logic [MUX_GROUPS-1:0][COUNTER_W-1:0] counter_group_q;
  logic [APB_DATA_W-1:0] counter_read;

  function automatic logic [ALLOT_SUM_W-1:0] tree_sum(
      input logic [NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] terms);
    for (int span = 1; span < NUM_PAIRS; span = span * 2) begin
      for (int i = 0; i + span < NUM_PAIRS; i = i + 2 * span) begin
        terms[i] = terms[i] + terms[i+span];
      end
    end
    return terms[0];
  endfunction

  logic [MUX_GROUPS-1:0][COUNTER_W-1:0] counter_group;

  always_comb begin
    for (int group = 0; group < MUX_GROUPS; group++) begin
      logic [PORT_W-1:0] port;
      port = PORT_W'(group << MUX_LOW_W) | PORT_W'(port_q[MUX_LOW_W-1:0]);
      counter_group[group] = (kind_q == KIND_OUT_COUNTER) ? out_counter_value[port] :
          in_counter_value[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_sum_q <= '0;
      counter_group_q <= '0;
    end else if (step_q == STEP_SUM) begin
      allotment_sum_q <= tree_sum(pair_sum_q);
      counter_group_q <= counter_group;
    end
  end

  if (MUX_GROUPS > 1) begin : g_counter_groups
    assign counter_read = counter_group_q[port_q[PORT_W-1:MUX_LOW_W]];
  end else begin : g_counter_group
    assign counter_read = counter_group_q[0];
  end

  // Commit
  assign commit = (step_q == STEP_COMMIT);
  assign refused = !value_ok_q ||
      ((kind_q == KIND_ALLOTMENT) && (int'(allotment_sum_q) > IBUF_DEPTH));
  assign commit_write = commit && request_write_q && !decode_error_q && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      pready_q  <= 1'b0;
    end else if (commit) begin
      pready_q  <= 1'b1;
      pslverr_q <= decode_error_q || (request_write_q && refused);
      if (request_write_q || decode_error_q) begin
        prdata_q <= '0;
      end else if (kind_q inside {KIND_IN_COUNTER, KIND_OUT_COUNTER}) begin
        prdata_q <= counter_read;
      end else if (kind_q inside {KIND_ALLOTMENT, KIND_RESERVATION, KIND_DS_ALLOTMENT}) begin
        prdata_q <= APB_DATA_W'(field_read_q);
      end else begin
        prdata_q <= global_read_q;
      end
    end else if (pready_q) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;

  // Global registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adaptive_enable_q <= 1'b0;
      active_bank_q     <= 1'b0;
    end else if (commit_write && kind_q == KIND_CTRL) begin
      adaptive_enable_q <= request_data_q[0];
      active_bank_q     <= active_bank_q ^ request_data_q[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_id_q  <= '0;
      router_id_q <= '0;
    end else if (commit_write && kind_q == KIND_ROUTER_ID) begin
      group_id_q  <= request_data_q[GROUP_FIELD_W-1:0];
      router_id_q <= request_data_q[21:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_width_q <= TERMINAL_WIDTH_RESET;
      router_width_q   <= ROUTER_WIDTH_RESET;
      group_width_q    <= GROUP_WIDTH_RESET;
    end else if (commit_write && kind_q == KIND_FIELD_WIDTHS) begin
      terminal_width_q <= write_terminal_width;
      router_width_q   <= write_router_width;
      group_width_q    <= write_group_width;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_timeout_q <= TIMEOUT_W'(INPUT_TIMEOUT_RESET);
    end else if (commit_write && kind_q == KIND_INPUT_TIMEOUT) begin
      input_timeout_q <= request_data_q[TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (commit_write && kind_q == KIND_INT_ENABLE) begin
      int_enable_q <= request_data_q[NUM_REASONS-1:0];
    end
  end

  // Interrupt status, where a new event wins over a clear in the same cycle
  logic [NUM_REASONS-1:0] event_any;
  logic [NUM_REASONS-1:0] int_clear;

  always_comb begin
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      logic [NUM_PORTS-1:0] reason_ports;
      for (int port = 0; port < NUM_PORTS; port++) begin
        reason_ports[port] = reason_event[port][reason];
      end
      event_any[reason] = |reason_ports;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_any_q <= '0;
    end else begin
      event_any_q <= event_any;
    end
  end

  assign int_clear = (commit_write && kind_q == KIND_INT_STATUS) ?
      request_data_q[NUM_REASONS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else if ((|event_any_q) || (|int_clear)) begin
      int_status_q <= (int_status_q & ~int_clear) | event_any_q;
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // Port valid mask and roles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (commit_write && kind_q == KIND_PORT_VALID &&
            int'(word_q[0]) == port / VALID_WORD_PORTS) begin
          port_valid_q[port] <= request_data_q[port%VALID_WORD_PORTS];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_role_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (commit_write && kind_q == KIND_PORT_ROLE && int'(word_q) == port / ROLE_WORD_PORTS)
        begin
          port_role_q[port] <= request_data_q[2*(port%ROLE_WORD_PORTS)+:2];
        end
      end
    end
  end

  // Per-port, per-VC registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          allotment_q[port][vc]    <= ALLOT_W'(ALLOTMENT_RESET);
          reservation_q[port][vc]  <= ALLOT_W'(RESERVATION_RESET);
          ds_allotment_q[port][vc] <= ALLOT_W'(DS_ALLOTMENT_RESET);
        end
      end
    end else if (commit_write) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (int'(port_q) == port && int'(vc_q) == vc) begin
            if (kind_q == KIND_ALLOTMENT) begin
              allotment_q[port][vc] <= write_allot;
            end
            if (kind_q == KIND_RESERVATION) begin
              reservation_q[port][vc] <= write_allot;
            end
            if (kind_q == KIND_DS_ALLOTMENT) begin
              ds_allotment_q[port][vc] <= write_allot;
            end
          end
        end
      end
    end
  end

  // Table writes, one cycle after the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_q <= '0;
    end else begin
      table_write_q.valid <= commit_write && (kind_q inside {KIND_GROUP_TABLE, KIND_INGROUP_TABLE});
      table_write_q.ingroup <= (kind_q == KIND_INGROUP_TABLE);
      table_write_q.index   <= (kind_q == KIND_INGROUP_TABLE) ?
          GT_INDEX_W'(table_index_q[IG_INDEX_W-1:0]) : table_index_q;
      table_write_q.data    <= (kind_q == KIND_INGROUP_TABLE) ?
          TABLE_ENTRY_W'(request_data_q[INGROUP_ENTRY_W-1:0]) :
          request_data_q[TABLE_ENTRY_W-1:0];
    end
  end

  assign table_write = table_write_q;

  // Configuration outputs
  always_comb begin
    cfg_global.group_id        = group_id_q;
    cfg_global.router_id       = router_id_q;
    cfg_global.terminal_width  = terminal_width_q;
    cfg_global.router_width    = router_width_q;
    cfg_global.group_width     = group_width_q;
    cfg_global.adaptive_enable = adaptive_enable_q;
    cfg_global.active_bank     = active_bank_q;
    cfg_global.input_timeout   = input_timeout_q;
    cfg_global.port_role       = port_role_q;
    cfg_global.port_valid      = port_valid_q;
    cfg_global.cong_filter_shift = CONG_SHIFT_W'(2);
    cfg_global.cong_scale        = CONG_SHIFT_W'(0);
    cfg_global.ugal_bias         = '0;
    cfg_global.group_count       = GROUP_COUNT_W'(GROUP_COUNT_RESET);
    cfg_global.class_weight      = {WEIGHT_W'(1), WEIGHT_W'(2), WEIGHT_W'(4), WEIGHT_W'(8)};
    cfg_global.age_threshold     = '1;
    cfg_global.watchdog_interval = '0;
    cfg_global.reset_min_time    = '1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_port[port].allotment    = allotment_q[port];
      cfg_port[port].reservation  = reservation_q[port];
      cfg_port[port].ds_allotment = ds_allotment_q[port];
    end
  end

endmodule
