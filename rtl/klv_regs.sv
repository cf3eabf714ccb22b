// APB4 register block
//
// Every APB transfer runs through the same fixed sequence, one step per
// cycle: capture, decode, fetch, select, sum, gather, commit and respond, so
// each step holds at most one narrow add or one wide mux. The tiles see the
// configuration and table writes through two distribution registers, so we
// apply those writes two steps before commit, which their checks allow. A
// counter access is decoded from the APB address and sent at capture, and
// the bank's reply comes back through a row register in time for commit.
// apb_pready comes from a flop that is clear in reset, which holds off any
// transfer until the block is out of reset.
module klv_regs
  import klv_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // APB4 completer
    input  logic                                                 apb_psel,
    input  logic                                                 apb_penable,
    input  logic                                                 apb_pwrite,
    input  logic             [  APB_ADDR_W-1:0]                  apb_paddr,
    input  logic             [  APB_DATA_W-1:0]                  apb_pwdata,
    input  logic             [APB_DATA_W/8-1:0]                  apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection type is ignored
    input  logic             [             2:0]                  apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [  APB_DATA_W-1:0]                  apb_prdata,
    output logic                                                 apb_pready,
    output logic                                                 apb_pslverr,
    output logic                                                 irq,
    // Configuration
    output cfg_global_t                                          cfg_global,
    output logic                                                 cfg_update,
    output cfg_port_t        [   NUM_PORTS-1:0]                  cfg_port,
    output table_write_t                                         table_write,
    // Port control and status
    output port_ctrl_t       [   NUM_PORTS-1:0]                  port_ctrl,
    input  port_status_t     [   NUM_PORTS-1:0]                  port_status,
    // Counters and events from the tiles
    output counter_request_t                                     counter_request,
    input  logic             [   TILE_ROWS-1:0][  COUNTER_W-1:0] counter_row_value,
    input  logic             [   NUM_PORTS-1:0][NUM_REASONS-1:0] reason_event
);

  // Address layout
  localparam int WORD_LSB = 2;
  localparam int PORT_VC_REGION_W = 11;
  localparam int COUNTER_REGION_W = 13;
  localparam int VC_COUNTER_REGION_W = 14;
  localparam int COUNTER_STRIDE_W = 7;
  localparam int VC_COUNTER_STRIDE_W = 8;
  localparam int COUNTER_SEL_W = 5;
  localparam int KIND_SEL_W = 3;
  localparam int VC_FIELD_W = $clog2(VC_STRIDE);
  localparam int PORT_FIELD_W = 6;
  localparam int PORT_WORD_BITS = 32;
  localparam int PORT_WORDS = 2;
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
  localparam int GROUP_COUNT_FIELD_W = 11;
  localparam int GROUP_COUNT_MIN = 2;


  typedef enum logic [4:0] {
    KIND_NONE,
    KIND_ID,
    KIND_PARAMS,
    KIND_CTRL,
    KIND_STATUS,
    KIND_ROUTER_ID,
    KIND_FIELD_WIDTHS,
    KIND_INPUT_TIMEOUT,
    KIND_CONG_CTRL,
    KIND_INT_STATUS,
    KIND_INT_ENABLE,
    KIND_UGAL_BIAS,
    KIND_GROUP_COUNT,
    KIND_PORT_VALID,
    KIND_PORT_ROLE,
    KIND_CLASS_WEIGHT,
    KIND_AGE_THRESHOLD,
    KIND_VTIME_SCALE,
    KIND_WATCHDOG,
    KIND_RESET_MIN_TIME,
    KIND_PORT_RESET,
    KIND_LINK_DEAD,
    KIND_DRAIN_DONE,
    KIND_RESET_DONE,
    KIND_ALLOTMENT,
    KIND_RESERVATION,
    KIND_DS_ALLOTMENT,
    KIND_GROUP_TABLE,
    KIND_INGROUP_TABLE,
    KIND_COUNTER
  } access_kind_e;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DECODE,
    STEP_FETCH,
    STEP_SELECT,
    STEP_SUM,
    STEP_GATHER,
    STEP_COMMIT,
    STEP_RESPOND
  } step_e;

  // Configuration state
  logic                                                  adaptive_enable_q;
  logic                                                  read_clears_q;
  logic                                                  active_bank_q;
  logic             [GROUP_FIELD_W-1:0]                  group_id_q;
  logic             [              5:0]                  router_id_q;
  logic             [              2:0]                  terminal_width_q;
  logic             [              2:0]                  router_width_q;
  logic             [              3:0]                  group_width_q;
  logic             [    TIMEOUT_W-1:0]                  input_timeout_q;
  logic             [ CONG_SHIFT_W-1:0]                  cong_filter_shift_q;
  logic             [ CONG_SHIFT_W-1:0]                  cong_scale_q;
  logic             [       BIAS_W-1:0]                  ugal_bias_q;
  logic             [GROUP_COUNT_W-1:0]                  group_count_q;
  logic             [ NUM_SCLASSES-1:0][   WEIGHT_W-1:0] class_weight_q;
  logic             [        AGE_W-1:0]                  age_threshold_q;
  logic             [VTIME_SCALE_W-1:0]                  vtime_scale_q;
  logic             [   WATCHDOG_W-1:0]                  watchdog_q;
  logic             [ RESET_TIME_W-1:0]                  reset_min_time_q;
  logic             [    NUM_PORTS-1:0]                  port_valid_q;
  logic             [    NUM_PORTS-1:0][            1:0] port_role_q;
  allot_t           [    NUM_PORTS-1:0][    NUM_VCS-1:0] allotment_q;
  allot_t           [    NUM_PORTS-1:0][    NUM_VCS-1:0] reservation_q;
  allot_t           [    NUM_PORTS-1:0][    NUM_VCS-1:0] ds_allotment_q;
  table_write_t                                          table_write_q;

  // Transfer state
  step_e                                                 step_q;
  logic             [   APB_ADDR_W-1:0]                  request_addr_q;
  logic             [   APB_DATA_W-1:0]                  request_data_q;
  logic                                                  request_write_q;
  logic                                                  request_strobe_ok_q;
  access_kind_e                                          kind_q;
  logic             [       PORT_W-1:0]                  port_q;
  vc_t                                                   vc_q;
  logic             [              1:0]                  word_q;
  logic             [   GT_INDEX_W-1:0]                  table_index_q;
  logic                                                  decode_error_q;
  logic                                                  value_ok_q;
  counter_request_t                                      counter_request_q;
  logic             [   APB_DATA_W-1:0]                  global_read_q;
  allot_t           [      NUM_VCS-1:0]                  allotment_row_q;
  allot_t           [      NUM_VCS-1:0]                  other_row_q;
  allot_t                                                field_read_q;
  logic             [    NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] pair_sum_q;
  logic             [  ALLOT_SUM_W-1:0]                  allotment_sum_q;
  logic             [   APB_DATA_W-1:0]                  prdata_q;
  logic                                                  pready_q;
  logic                                                  pslverr_q;

  // Sequence
  logic                                                  start;
  logic                                                  commit;
  logic                                                  commit_write;
  logic                                                  early_write;
  logic                                                  refused;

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
        STEP_SUM:     step_q <= STEP_GATHER;
        STEP_GATHER:  step_q <= STEP_COMMIT;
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
  logic         [  VC_FIELD_W-1:0] addr_vc_field;
  logic                            decode_exists;
  logic                            decode_read_only;
  logic                            decode_value_ok;
  logic                            decode_error;
  allot_t                          write_allot;
  logic         [             2:0] write_terminal_width;
  logic         [             2:0] write_router_width;
  logic         [             3:0] write_group_width;

  assign addr_vc_field   = request_addr_q[WORD_LSB+:VC_FIELD_W];
  assign addr_port_field = request_addr_q[WORD_LSB+VC_FIELD_W+:PORT_FIELD_W];

  function automatic logic in_region(input logic [APB_ADDR_W-1:0] addr,
                                     input logic [APB_ADDR_W-1:0] base, input int region_w);
    return (addr >> region_w) == (base >> region_w);
  endfunction

  // Counter address to the bank index of its tile. It is decoded from the
  // APB address at capture as well as in decode.
  typedef struct packed {
    logic                    hit;
    logic                    exists;
    port_t                   port;
    logic [BANK_INDEX_W-1:0] index;
  } counter_decode_t;

  function automatic counter_decode_t counter_decode(input logic [APB_ADDR_W-1:0] addr);
    logic            [ PORT_FIELD_W-1:0] port_field;
    logic            [ PORT_FIELD_W-1:0] vc_port_field;
    logic            [COUNTER_SEL_W-1:0] select_field;
    logic            [   KIND_SEL_W-1:0] kind_field;
    logic            [   VC_FIELD_W-1:0] vc_field;
    counter_decode_t                     result;
    port_field = addr[COUNTER_STRIDE_W+:PORT_FIELD_W];
    vc_port_field = addr[VC_COUNTER_STRIDE_W+:PORT_FIELD_W];
    select_field = addr[WORD_LSB+:COUNTER_SEL_W];
    kind_field = addr[WORD_LSB+VC_FIELD_W+:KIND_SEL_W];
    vc_field = addr[WORD_LSB+:VC_FIELD_W];
    result = '0;
    if (in_region(addr, REG_VC_COUNTER_BASE, VC_COUNTER_REGION_W)) begin
      result.hit = 1'b1;
      result.exists = (int'(vc_port_field) < NUM_PORTS) &&
          (int'(kind_field) < NUM_VC_COUNTER_KINDS) && (int'(vc_field) < NUM_VCS);
      result.port = PORT_W'(vc_port_field);
      result.index = BANK_INDEX_W'(BANK_VC_BASE) +
          BANK_INDEX_W'(int'(kind_field) * NUM_VCS + int'(vc_field));
    end else if (in_region(addr, REG_OUT_COUNTER_BASE, COUNTER_REGION_W)) begin
      result.hit = 1'b1;
      result.exists = (int'(port_field) < NUM_PORTS) && (int'(select_field) < NUM_OUT_COUNTERS);
      result.port = PORT_W'(port_field);
      result.index = BANK_INDEX_W'(BANK_OUT_BASE) + BANK_INDEX_W'(select_field);
    end else if (in_region(addr, REG_IN_COUNTER_BASE, COUNTER_REGION_W)) begin
      result.hit = 1'b1;
      result.exists = (int'(port_field) < NUM_PORTS) && (int'(select_field) < NUM_IN_COUNTERS);
      result.port = PORT_W'(port_field);
      result.index = BANK_INDEX_W'(select_field);
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the index went out at capture
  counter_decode_t decode_counter;
  /* verilator lint_on UNUSEDSIGNAL */

  assign decode_counter = counter_decode(request_addr_q);

  function automatic logic port_word_exists(input logic [APB_ADDR_W-1:0] addr);
    return int'(addr[WORD_LSB]) * PORT_WORD_BITS < NUM_PORTS;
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
      REG_CONG_CTRL: decode_kind = KIND_CONG_CTRL;
      REG_INT_STATUS: decode_kind = KIND_INT_STATUS;
      REG_INT_ENABLE: decode_kind = KIND_INT_ENABLE;
      REG_UGAL_BIAS: decode_kind = KIND_UGAL_BIAS;
      REG_GROUP_COUNT: decode_kind = KIND_GROUP_COUNT;
      REG_CLASS_WEIGHT: decode_kind = KIND_CLASS_WEIGHT;
      REG_AGE_THRESHOLD: decode_kind = KIND_AGE_THRESHOLD;
      REG_VTIME_SCALE: decode_kind = KIND_VTIME_SCALE;
      REG_WATCHDOG: decode_kind = KIND_WATCHDOG;
      REG_RESET_MIN_TIME: decode_kind = KIND_RESET_MIN_TIME;
      REG_PORT_VALID_LO, REG_PORT_VALID_HI: begin
        decode_kind   = KIND_PORT_VALID;
        decode_exists = port_word_exists(request_addr_q);
      end
      REG_PORT_RESET_LO, REG_PORT_RESET_HI: begin
        decode_kind   = KIND_PORT_RESET;
        decode_exists = port_word_exists(request_addr_q);
      end
      REG_LINK_DEAD_LO, REG_LINK_DEAD_HI: begin
        decode_kind   = KIND_LINK_DEAD;
        decode_exists = port_word_exists(request_addr_q);
      end
      REG_DRAIN_DONE_LO, REG_DRAIN_DONE_HI: begin
        decode_kind   = KIND_DRAIN_DONE;
        decode_exists = port_word_exists(request_addr_q);
      end
      REG_RESET_DONE_LO, REG_RESET_DONE_HI: begin
        decode_kind   = KIND_RESET_DONE;
        decode_exists = port_word_exists(request_addr_q);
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
        end else if (decode_counter.hit) begin
          decode_kind   = KIND_COUNTER;
          decode_exists = decode_counter.exists;
        end
        if (decode_kind inside {KIND_ALLOTMENT, KIND_RESERVATION, KIND_DS_ALLOTMENT}) begin
          decode_exists = (int'(addr_port_field) < NUM_PORTS) && (int'(addr_vc_field) < NUM_VCS);
        end
      end
    endcase
  end

  assign decode_read_only = decode_kind inside {KIND_ID, KIND_PARAMS, KIND_STATUS,
      KIND_DRAIN_DONE, KIND_RESET_DONE};

  assign decode_error = (decode_kind == KIND_NONE) || !decode_exists ||
      (request_write_q && (decode_read_only || !request_strobe_ok_q));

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
      KIND_AGE_THRESHOLD: decode_value_ok = int'(request_data_q[AGE_W-1:0]) >= AGE_THRESHOLD_MIN;
      KIND_VTIME_SCALE: decode_value_ok = request_data_q[VTIME_SCALE_W-1:0] != '0;
      KIND_GROUP_COUNT:
      decode_value_ok = (int'(request_data_q[GROUP_COUNT_FIELD_W-1:0]) >= GROUP_COUNT_MIN) &&
          (int'(request_data_q[GROUP_COUNT_FIELD_W-1:0]) <= GROUP_TABLE_DEPTH);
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
      port_q <= (decode_kind == KIND_COUNTER) ? decode_counter.port : PORT_W'(addr_port_field);
      vc_q <= VC_W'(addr_vc_field);
      word_q <= request_addr_q[WORD_LSB+:2];
      table_index_q <= request_addr_q[WORD_LSB+:GT_INDEX_W];
      decode_error_q <= decode_error;
      value_ok_q <= decode_value_ok;
    end
  end

  // The request leaves at capture, the router registers it per row in
  // decode, its bank takes it at the end of fetch and samples the counter in
  // select, the sum is registered at the end of sum, and the router's row
  // register holds it for commit. A write with a bad strobe sends nothing.
  counter_decode_t capture_counter;

  assign capture_counter = counter_decode(apb_paddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_request_q <= '0;
    end else begin
      counter_request_q.valid <= start && capture_counter.hit && capture_counter.exists &&
          (!apb_pwrite || (apb_pstrb == {STROBE_W{1'b1}}));
      if (start && capture_counter.hit) begin
        counter_request_q.clear <= apb_pwrite || read_clears_q;
        counter_request_q.port  <= capture_counter.port;
        counter_request_q.index <= capture_counter.index;
      end
    end
  end

  assign counter_request = counter_request_q;

  // Fetch
  logic [ROLE_WORDS*APB_DATA_W-1:0] port_role_padded;
  logic [NUM_PORTS-1:0] port_bits;
  logic [PORT_WORDS*APB_DATA_W-1:0] port_bits_padded;
  logic [APB_DATA_W-1:0] global_read;
  logic [NUM_INT_CAUSES-1:0] int_status;
  logic [NUM_INT_CAUSES-1:0] int_enable;
  logic [NUM_PORTS-1:0] port_reset;
  logic [NUM_PORTS-1:0] link_dead;
  logic [NUM_PORTS-1:0] drain_done;
  logic [NUM_PORTS-1:0] reset_done;

  assign port_role_padded = (ROLE_WORDS * APB_DATA_W)'(port_role_q);
  assign port_bits_padded = (PORT_WORDS * APB_DATA_W)'(port_bits);

  always_comb begin
    unique case (kind_q)
      KIND_PORT_RESET: port_bits = port_reset;
      KIND_LINK_DEAD:  port_bits = link_dead;
      KIND_DRAIN_DONE: port_bits = drain_done;
      KIND_RESET_DONE: port_bits = reset_done;
      default:         port_bits = port_valid_q;
    endcase
  end

  always_comb begin
    global_read = '0;
    unique case (kind_q)
      KIND_ID: global_read = KLV_ID_VALUE;
      KIND_PARAMS: global_read = {16'(IBUF_DEPTH), 8'(NUM_VCS), 8'(NUM_PORTS)};
      KIND_CTRL: global_read = APB_DATA_W'({read_clears_q, adaptive_enable_q});
      KIND_STATUS: global_read = APB_DATA_W'(active_bank_q);
      KIND_ROUTER_ID: global_read = {10'd0, router_id_q, 6'd0, group_id_q};
      KIND_FIELD_WIDTHS:
      global_read = {12'd0, group_width_q, 5'd0, router_width_q, 5'd0, terminal_width_q};
      KIND_INPUT_TIMEOUT: global_read = APB_DATA_W'(input_timeout_q);
      KIND_CONG_CTRL: global_read = APB_DATA_W'({cong_scale_q, 4'd0, cong_filter_shift_q});
      KIND_INT_STATUS: global_read = APB_DATA_W'(int_status);
      KIND_INT_ENABLE: global_read = APB_DATA_W'(int_enable);
      KIND_UGAL_BIAS: global_read = APB_DATA_W'(ugal_bias_q);
      KIND_GROUP_COUNT: global_read = APB_DATA_W'(group_count_q);
      KIND_CLASS_WEIGHT: global_read = APB_DATA_W'(class_weight_q);
      KIND_AGE_THRESHOLD: global_read = APB_DATA_W'(age_threshold_q);
      KIND_VTIME_SCALE: global_read = APB_DATA_W'(vtime_scale_q);
      KIND_WATCHDOG: global_read = APB_DATA_W'(watchdog_q);
      KIND_RESET_MIN_TIME: global_read = APB_DATA_W'(reset_min_time_q);
      KIND_PORT_VALID, KIND_PORT_RESET, KIND_LINK_DEAD, KIND_DRAIN_DONE, KIND_RESET_DONE:
      global_read = port_bits_padded[word_q[0]*APB_DATA_W+:APB_DATA_W];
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

  // Sum as a balanced tree
  function automatic logic [ALLOT_SUM_W-1:0] tree_sum(
      input logic [NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] terms);
    for (int span = 1; span < NUM_PAIRS; span = span * 2) begin
      for (int i = 0; i + span < NUM_PAIRS; i = i + 2 * span) begin
        terms[i] = terms[i] + terms[i+span];
      end
    end
    return terms[0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_sum_q <= '0;
    end else if (step_q == STEP_SUM) begin
      allotment_sum_q <= tree_sum(pair_sum_q);
    end
  end

  // The router's row registers hold the reply of the requested column, so
  // commit only picks the row
  logic [APB_DATA_W-1:0] counter_read;

  if (TILE_ROWS > 1) begin : g_counter_rows
    assign counter_read = counter_row_value[port_q[PORT_W-1:COL_W]];
  end else begin : g_counter_row
    assign counter_read = counter_row_value[0];
  end

  // Commit
  assign commit = (step_q == STEP_COMMIT);
  assign refused = !value_ok_q ||
      ((kind_q == KIND_ALLOTMENT) && (int'(allotment_sum_q) > IBUF_DEPTH));
  assign commit_write = commit && request_write_q && !decode_error_q && !refused;

  // Writes whose checks are all made in decode take effect at sum, so that
  // they reach the tiles through the distribution registers on the cycle a
  // commit would reach them directly. Only the allotment sum needs commit.
  assign early_write = (step_q == STEP_SUM) && request_write_q && !decode_error_q && value_ok_q;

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
      end else if (kind_q == KIND_COUNTER) begin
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
      read_clears_q     <= 1'b0;
      active_bank_q     <= 1'b0;
    end else if (early_write && kind_q == KIND_CTRL) begin
      adaptive_enable_q <= request_data_q[0];
      read_clears_q     <= request_data_q[1];
      active_bank_q     <= active_bank_q ^ request_data_q[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_id_q  <= '0;
      router_id_q <= '0;
    end else if (early_write && kind_q == KIND_ROUTER_ID) begin
      group_id_q  <= request_data_q[GROUP_FIELD_W-1:0];
      router_id_q <= request_data_q[21:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_width_q <= CFG_GLOBAL_RESET.terminal_width;
      router_width_q   <= CFG_GLOBAL_RESET.router_width;
      group_width_q    <= CFG_GLOBAL_RESET.group_width;
    end else if (early_write && kind_q == KIND_FIELD_WIDTHS) begin
      terminal_width_q <= write_terminal_width;
      router_width_q   <= write_router_width;
      group_width_q    <= write_group_width;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_timeout_q <= TIMEOUT_W'(INPUT_TIMEOUT_RESET);
    end else if (early_write && kind_q == KIND_INPUT_TIMEOUT) begin
      input_timeout_q <= request_data_q[TIMEOUT_W-1:0];
    end
  end

  // Routing, arbitration and fault registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cong_filter_shift_q <= CONG_SHIFT_W'(CONG_FILTER_SHIFT_RESET);
      cong_scale_q        <= CONG_SHIFT_W'(CONG_SCALE_RESET);
    end else if (early_write && kind_q == KIND_CONG_CTRL) begin
      cong_filter_shift_q <= request_data_q[CONG_SHIFT_W-1:0];
      cong_scale_q        <= request_data_q[8+:CONG_SHIFT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ugal_bias_q <= BIAS_W'(UGAL_BIAS_RESET);
    end else if (early_write && kind_q == KIND_UGAL_BIAS) begin
      ugal_bias_q <= request_data_q[BIAS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= GROUP_COUNT_W'(GROUP_COUNT_RESET);
    end else if (early_write && kind_q == KIND_GROUP_COUNT) begin
      group_count_q <= request_data_q[GROUP_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_SCLASSES; class_index++) begin
        class_weight_q[class_index] <= WEIGHT_W'(CLASS_WEIGHT_RESET[class_index]);
      end
    end else if (early_write && kind_q == KIND_CLASS_WEIGHT) begin
      for (int class_index = 0; class_index < NUM_SCLASSES; class_index++) begin
        class_weight_q[class_index] <= request_data_q[class_index*8+:WEIGHT_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_threshold_q <= AGE_W'(AGE_THRESHOLD_RESET);
    end else if (early_write && kind_q == KIND_AGE_THRESHOLD) begin
      age_threshold_q <= request_data_q[AGE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_scale_q <= VTIME_SCALE_W'(VTIME_SCALE_RESET);
    end else if (early_write && kind_q == KIND_VTIME_SCALE) begin
      vtime_scale_q <= request_data_q[VTIME_SCALE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= WATCHDOG_W'(WATCHDOG_RESET);
    end else if (early_write && kind_q == KIND_WATCHDOG) begin
      watchdog_q <= request_data_q[WATCHDOG_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_min_time_q <= RESET_TIME_W'(RESET_MIN_TIME_RESET);
    end else if (early_write && kind_q == KIND_RESET_MIN_TIME) begin
      reset_min_time_q <= request_data_q[RESET_TIME_W-1:0];
    end
  end

  // Interrupt, port control and port status
  klv_regs_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_valid     (commit_write),
      .write_int_status(kind_q == KIND_INT_STATUS),
      .write_int_enable(kind_q == KIND_INT_ENABLE),
      .write_port_reset(kind_q == KIND_PORT_RESET),
      .write_link_dead (kind_q == KIND_LINK_DEAD),
      .write_word      (word_q[0]),
      .write_data      (request_data_q),
      .reason_event    (reason_event),
      .port_status     (port_status),
      .port_ctrl       (port_ctrl),
      .int_status      (int_status),
      .int_enable      (int_enable),
      .port_reset      (port_reset),
      .link_dead       (link_dead),
      .drain_done      (drain_done),
      .reset_done      (reset_done),
      .irq             (irq)
  );

  // Port valid mask and roles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (early_write && kind_q == KIND_PORT_VALID &&
            int'(word_q[0]) == port / PORT_WORD_BITS) begin
          port_valid_q[port] <= request_data_q[port%PORT_WORD_BITS];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_role_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (early_write && kind_q == KIND_PORT_ROLE && int'(word_q) == port / ROLE_WORD_PORTS) begin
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

  // Table writes, one cycle after they take effect
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_q <= '0;
    end else begin
      table_write_q.valid <= early_write && (kind_q inside {KIND_GROUP_TABLE, KIND_INGROUP_TABLE});
      table_write_q.ingroup <= (kind_q == KIND_INGROUP_TABLE);
      table_write_q.index   <= (kind_q == KIND_INGROUP_TABLE) ?
          GT_INDEX_W'(table_index_q[IG_INDEX_W-1:0]) : table_index_q;
      table_write_q.data    <= (kind_q == KIND_INGROUP_TABLE) ?
          TABLE_ENTRY_W'(request_data_q[INGROUP_ENTRY_W-1:0]) :
          request_data_q[TABLE_ENTRY_W-1:0];
    end
  end

  assign table_write = table_write_q;

  // Marks the cycle a global register changes, for the distribution registers
  logic cfg_update_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_update_q <= 1'b0;
    end else begin
      cfg_update_q <= early_write && (kind_q inside {KIND_CTRL, KIND_ROUTER_ID, KIND_FIELD_WIDTHS,
          KIND_INPUT_TIMEOUT, KIND_CONG_CTRL, KIND_UGAL_BIAS, KIND_GROUP_COUNT, KIND_CLASS_WEIGHT,
          KIND_AGE_THRESHOLD, KIND_VTIME_SCALE, KIND_WATCHDOG, KIND_RESET_MIN_TIME, KIND_PORT_VALID, KIND_PORT_ROLE});
    end
  end

  assign cfg_update = cfg_update_q;

  // Configuration outputs
  always_comb begin
    cfg_global.group_id          = group_id_q;
    cfg_global.router_id         = router_id_q;
    cfg_global.terminal_width    = terminal_width_q;
    cfg_global.router_width      = router_width_q;
    cfg_global.group_width       = group_width_q;
    cfg_global.adaptive_enable   = adaptive_enable_q;
    cfg_global.active_bank       = active_bank_q;
    cfg_global.input_timeout     = input_timeout_q;
    cfg_global.port_role         = port_role_q;
    cfg_global.port_valid        = port_valid_q;
    cfg_global.cong_filter_shift = cong_filter_shift_q;
    cfg_global.cong_scale        = cong_scale_q;
    cfg_global.ugal_bias         = ugal_bias_q;
    cfg_global.group_count       = group_count_q;
    cfg_global.class_weight      = class_weight_q;
    cfg_global.age_threshold     = age_threshold_q;
    cfg_global.vtime_scale       = vtime_scale_q;
    cfg_global.watchdog_interval = watchdog_q;
    cfg_global.reset_min_time    = reset_min_time_q;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_port[port].allotment    = allotment_q[port];
      cfg_port[port].reservation  = reservation_q[port];
      cfg_port[port].ds_allotment = ds_allotment_q[port];
    end
  end

endmodule
