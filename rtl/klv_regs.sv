// APB4 register block
//
// Every APB transfer runs through the same fixed sequence, one step per cycle
// (capture, decode, fetch, select, sum, gather, commit and respond), so each
// step holds at most one narrow add or one wide mux. The global registers sit
// in klv_regs_global and the per-port VC registers in klv_regs_allotment, and
// a counter access is sent at capture so that the bank's reply is back for
// commit. apb_pready comes from a flop that is clear in reset, which holds off
// any transfer until the block is out of reset.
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
  localparam int ROLE_WORD_PORTS = 16;
  localparam int STROBE_W = APB_DATA_W / 8;

  // Field limits
  localparam int FIELD_WIDTH_MAX = 6;
  localparam int GROUP_WIDTH_MAX = 10;
  localparam int FIELD_WIDTH_SUM_MAX = 20;
  localparam int ALLOT_MIN = 2;
  localparam int DS_ALLOT_MAX = 256;
  localparam int GROUP_COUNT_FIELD_W = 11;
  localparam int GROUP_COUNT_MIN = 2;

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

  // Transfer state
  step_e                             step_q;
  logic             [APB_ADDR_W-1:0] request_addr_q;
  logic             [APB_DATA_W-1:0] request_data_q;
  logic                              request_write_q;
  logic                              request_strobe_ok_q;
  reg_kind_e                         kind_q;
  logic             [    PORT_W-1:0] port_q;
  vc_t                               vc_q;
  logic             [           1:0] word_q;
  logic             [GT_INDEX_W-1:0] table_index_q;
  logic                              decode_error_q;
  logic                              value_ok_q;
  counter_request_t                  counter_request_q;
  logic             [APB_DATA_W-1:0] global_read_q;
  table_write_t                      table_write_q;
  logic             [APB_DATA_W-1:0] prdata_q;
  logic                              pready_q;
  logic                              pslverr_q;

  // Sequence
  logic                              start;
  logic                              commit;
  logic                              commit_write;
  logic                              early_write;
  logic                              refused;
  logic                              read_clears;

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
  reg_kind_e                    decode_kind;
  logic      [PORT_FIELD_W-1:0] addr_port_field;
  logic      [  VC_FIELD_W-1:0] addr_vc_field;
  logic                         decode_exists;
  logic                         decode_read_only;
  logic                         decode_value_ok;
  logic                         decode_error;
  allot_t                       write_allot;
  logic      [             2:0] write_terminal_width;
  logic      [             2:0] write_router_width;
  logic      [             3:0] write_group_width;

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
        counter_request_q.clear <= apb_pwrite || read_clears;
        counter_request_q.port  <= capture_counter.port;
        counter_request_q.index <= capture_counter.index;
      end
    end
  end

  assign counter_request = counter_request_q;

  // Global registers and their read value
  logic [    APB_DATA_W-1:0] global_read;
  logic [NUM_INT_CAUSES-1:0] int_status;
  logic [NUM_INT_CAUSES-1:0] int_enable;
  logic [     NUM_PORTS-1:0] port_reset;
  logic [     NUM_PORTS-1:0] link_dead;
  logic [     NUM_PORTS-1:0] drain_done;
  logic [     NUM_PORTS-1:0] reset_done;

  klv_regs_global u_global (
      .clk        (clk),
      .rst_n      (rst_n),
      .kind       (kind_q),
      .word       (word_q),
      .write_valid(early_write),
      .write_data (request_data_q),
      .int_status (int_status),
      .int_enable (int_enable),
      .port_reset (port_reset),
      .link_dead  (link_dead),
      .drain_done (drain_done),
      .reset_done (reset_done),
      .read_data  (global_read),
      .read_clears(read_clears),
      .cfg_global (cfg_global),
      .cfg_update (cfg_update)
  );

  // Fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_read_q <= '0;
    end else if (step_q == STEP_FETCH) begin
      global_read_q <= global_read;
    end
  end

  // Per-port VC registers, fetched, selected and summed in their own steps
  allot_t field_read;
  logic   allotment_over;

  klv_regs_allotment u_allotment (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch         (step_q == STEP_FETCH),
      .select        (step_q == STEP_SELECT),
      .sum           (step_q == STEP_SUM),
      .kind          (kind_q),
      .port          (port_q),
      .vc            (vc_q),
      .write_allot   (write_allot),
      .write_valid   (commit_write),
      .read_data     (field_read),
      .allotment_over(allotment_over),
      .cfg_port      (cfg_port)
  );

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
  assign refused = !value_ok_q || allotment_over;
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
        prdata_q <= APB_DATA_W'(field_read);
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

endmodule
