// Kelvin-RTR shared parameters, types and encodings
package klv_pkg;

  // Build sizes
`ifdef KLV_SMALL
  localparam int TILE_ROWS = 2;
  localparam int TILE_COLS = 2;
  localparam int NUM_VCS = 2;
  localparam int FLIT_W = 128;
`ifdef KLV_LAYOUT
  // The layout build deepens the input buffer past the RAM wrapper's
  // 4,096-bit threshold, so that the buffer is placed and routed as macros
  localparam int IBUF_DEPTH = 32;
`else
  localparam int IBUF_DEPTH = 4;
`endif
  localparam int RBUF_DEPTH = 4;
  localparam int CBUF_DEPTH = 4;
  localparam int GROUP_TABLE_DEPTH = 16;
  localparam int INGROUP_TABLE_DEPTH = 4;
`else
  localparam int TILE_ROWS = 8;
  localparam int TILE_COLS = 8;
  localparam int NUM_VCS = 8;
  localparam int FLIT_W = 512;
  localparam int IBUF_DEPTH = 256;
  localparam int RBUF_DEPTH = 16;
  localparam int CBUF_DEPTH = 16;
  localparam int GROUP_TABLE_DEPTH = 1024;
  localparam int INGROUP_TABLE_DEPTH = 64;
`endif

  // Derived sizes
  localparam int NUM_PORTS = TILE_ROWS * TILE_COLS;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam int COL_W = (TILE_COLS > 1) ? $clog2(TILE_COLS) : 1;
  localparam int VC_W = $clog2(NUM_VCS);
  localparam int NUM_MCLASSES = 2;
  localparam int NUM_LEVELS = NUM_VCS / NUM_MCLASSES;
  localparam int LEVEL_W = 2;
  localparam int NUM_SCLASSES = 4;
  localparam int SCLASS_W = 2;
  localparam int NUM_QUEUES = NUM_VCS * NUM_SCLASSES;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);

  // Input column queues: a pair is {column, VC}, a list is {column, VC, class}
  localparam int NUM_INPUT_PAIRS = TILE_COLS * NUM_VCS;
  localparam int INPUT_PAIR_W = $clog2(NUM_INPUT_PAIRS);
  localparam int NUM_LISTS = NUM_INPUT_PAIRS * NUM_SCLASSES;
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int IBUF_ADDR_W = $clog2(IBUF_DEPTH);
  localparam int RBUF_ADDR_W = $clog2(RBUF_DEPTH);
  localparam int CBUF_ADDR_W = $clog2(CBUF_DEPTH);
  localparam int IBUF_CNT_W = $clog2(IBUF_DEPTH + 1);
  localparam int RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);
  localparam int CBUF_CNT_W = $clog2(CBUF_DEPTH + 1);
  localparam int GT_INDEX_W = $clog2(GROUP_TABLE_DEPTH);
  localparam int IG_INDEX_W = $clog2(INGROUP_TABLE_DEPTH);
  localparam int REQCOUNT_W = $clog2(TILE_COLS + 1);

  // RAM macro selection for the wrappers
  localparam int MACRO_MAX_TYPES = 4;
  localparam longint MACRO_HALO_NM = 2000;

  typedef longint macro_table_t[MACRO_MAX_TYPES];

  // Index of the macro type whose tiling of a depth x width array takes the
  // least area, the placement halo around each macro included
  function automatic int macro_pick(input int depth, input int width, input int num_types,
                                    input macro_table_t type_depth, input macro_table_t type_width,
                                    input macro_table_t type_x_nm, input macro_table_t type_y_nm);
    longint best_area;
    int best;
    best = 0;
    best_area = 0;
    for (int kind = 0; kind < num_types; kind++) begin
      longint rows;
      longint columns;
      longint area;
      rows = (longint'(depth) + type_depth[kind] - 1) / type_depth[kind];
      columns = (longint'(width) + type_width[kind] - 1) / type_width[kind];
      area = rows * columns * (type_x_nm[kind] + 2 * MACRO_HALO_NM)
           * (type_y_nm[kind] + 2 * MACRO_HALO_NM);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Packet and header
  localparam int HEADER_W = 128;
  localparam int MAX_PKT_LEN = 33;
  localparam int LEN_W = 6;
  localparam int ADDR_W = 20;
  localparam int GROUP_FIELD_W = 10;
  localparam int TABLE_ENTRY_W = 16;
  localparam int INGROUP_ENTRY_W = 7;

  // Register widths that do not change with the build
  localparam int ALLOT_W = 9;
  localparam int TIMEOUT_W = 16;
  localparam int COUNTER_W = 32;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int VC_STRIDE = 8;

  // Congestion estimate, adaptive routing, arbitration and fault handling
  localparam int CONG_W = 6;
  localparam int CONG_SHIFT_W = 4;
  localparam int BIAS_W = 8;
  localparam int WEIGHT_W = 8;
  localparam int AGE_W = 16;
`ifdef KLV_NARROW_STAMP
  // Test build only: stamps that wrap within a test, for thresholds below 4,096
  localparam int STAMP_W = 13;
  localparam int VTIME_W = 14;
`else
  localparam int STAMP_W = AGE_W + 1;
  localparam int VTIME_W = 20;
`endif
  localparam int VRANK_W = 10;
  localparam int VRANK_SHIFT = 3;
  localparam int VTIME_LEAD_MAX = 4096;
  localparam int VTIME_SCALE_W = 7;
  localparam int WATCHDOG_W = 20;
  localparam int RESET_TIME_W = 16;
  localparam int GROUP_COUNT_W = GT_INDEX_W + 1;
  localparam int CONG_FRAC_W = 15;
  localparam int CONG_LOAD_W = $clog2(NUM_VCS * 256 + TILE_ROWS * CBUF_DEPTH + 1);

  typedef logic [VC_W-1:0] vc_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [SCLASS_W-1:0] sclass_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [ALLOT_W-1:0] allot_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [VTIME_W-1:0] vtime_t;
  typedef logic signed [VRANK_W-1:0] vrank_t;

  // Header in the low 128 bits of a head flit
  typedef struct packed {
    logic [63:0] reserved_high;
    logic [2:0] reserved_low;
    logic [GROUP_FIELD_W-1:0] inter_group;
    logic nonminimal;
    logic ordered;
    sclass_t sclass;
    logic mclass;
    logic [LEN_W-1:0] length;
    logic [ADDR_W-1:0] src;
    logic [ADDR_W-1:0] dst;
  } header_t;

  // Flit inside the router, from the input buffer to the output port
  typedef struct packed {
    logic head;
    logic tail;
    logic poison;
    vc_t vc;
    vc_t out_vc;
    port_t out_port;
    sclass_t sclass;
    logic [FLIT_W-1:0] data;
  } int_flit_t;

  // Adaptive decision kinds, from the lookup to the decision at enqueue
  typedef enum logic [1:0] {
    ADAPT_NONE = 2'd0,
    ADAPT_SOURCE = 2'd1,
    ADAPT_PROGRESSIVE = 2'd2
  } adapt_kind_e;

  // Candidates of a head that may take a UGAL decision, with the roles the
  // head was routed with
  typedef struct packed {
    adapt_kind_e kind;
    port_t min_port;
    logic min_global;
    port_t nm_port;
    logic nm_global;
    logic [GROUP_FIELD_W-1:0] inter_group;
  } adapt_side_t;

  // Route of a packet after its decision
  typedef struct packed {
    port_t port;
    vc_t vc;
    logic nonminimal;
    logic [GROUP_FIELD_W-1:0] inter_group;
  } adapt_route_t;

  // Port roles
  typedef enum logic [1:0] {
    ROLE_DISABLED = 2'd0,
    ROLE_TERMINAL = 2'd1,
    ROLE_LOCAL = 2'd2,
    ROLE_GLOBAL = 2'd3
  } port_role_e;

  // Drop and poison reasons, also the index of the input counter
  localparam int NUM_REASONS = 16;
  localparam int REASON_W = 4;
  typedef enum logic [REASON_W-1:0] {
    REASON_NO_CREDIT = 4'd0,
    REASON_ORPHAN_FLIT = 4'd1,
    REASON_HEAD_IN_PACKET = 4'd2,
    REASON_BAD_LENGTH = 4'd3,
    REASON_BAD_VC = 4'd4,
    REASON_CLASS_MISMATCH = 4'd5,
    REASON_SHORT_PACKET = 4'd6,
    REASON_LONG_PACKET = 4'd7,
    REASON_UNROUTABLE = 4'd8,
    REASON_ROUTE_ERROR = 4'd9,
    REASON_POISON_IN = 4'd10,
    REASON_INPUT_TIMEOUT = 4'd11,
    REASON_LINK_DOWN = 4'd12,
    REASON_DRAIN_DISCARD = 4'd13,
    REASON_ORDERED_DEAD = 4'd14,
    REASON_PORT_FLUSH = 4'd15
  } reason_e;

  // Input counter selects beyond the reasons
  localparam int CNT_IN_FLITS = 16;
  localparam int CNT_IN_PACKETS = 17;
  localparam int CNT_IN_NONMINIMAL = 18;
  localparam int NUM_IN_COUNTERS = 19;

  // Output counter selects
  localparam int CNT_OUT_FLITS = 0;
  localparam int CNT_OUT_PACKETS = 1;
  localparam int CNT_OUT_LINK_DOWN = 2;
  localparam int CNT_OUT_DRAIN = 3;
  localparam int CNT_OUT_STALL = 4;
  localparam int NUM_OUT_COUNTERS = 5;

  // Per-VC counter kinds
  localparam int CNT_VC_IN_DISCARD = 0;
  localparam int CNT_VC_OUT_FLITS = 1;
  localparam int CNT_VC_OUT_PACKETS = 2;
  localparam int CNT_VC_OUT_STALL = 3;
  localparam int CNT_VC_OUT_DISCARD = 4;
  localparam int NUM_VC_COUNTER_KINDS = 5;

  // Counter bank of one tile: input selects, then output selects, then the
  // per-VC kinds with the VC in the low bits
  localparam int BANK_OUT_BASE = NUM_IN_COUNTERS;
  localparam int BANK_VC_BASE = NUM_IN_COUNTERS + NUM_OUT_COUNTERS;
  localparam int NUM_BANK_COUNTERS = BANK_VC_BASE + NUM_VC_COUNTER_KINDS * NUM_VCS;
  localparam int BANK_INDEX_W = $clog2(NUM_BANK_COUNTERS);

  // Configuration seen by every tile
  typedef struct packed {
    logic [GROUP_FIELD_W-1:0] group_id;
    logic [5:0] router_id;
    logic [2:0] terminal_width;
    logic [2:0] router_width;
    logic [3:0] group_width;
    logic adaptive_enable;
    logic active_bank;
    logic [TIMEOUT_W-1:0] input_timeout;
    logic [NUM_PORTS-1:0][1:0] port_role;
    logic [NUM_PORTS-1:0] port_valid;
    logic [CONG_SHIFT_W-1:0] cong_filter_shift;
    logic [CONG_SHIFT_W-1:0] cong_scale;
    logic [BIAS_W-1:0] ugal_bias;
    logic [GROUP_COUNT_W-1:0] group_count;
    logic [NUM_SCLASSES-1:0][WEIGHT_W-1:0] class_weight;
    logic [AGE_W-1:0] age_threshold;
    logic [VTIME_SCALE_W-1:0] vtime_scale;
    logic [WATCHDOG_W-1:0] watchdog_interval;
    logic [RESET_TIME_W-1:0] reset_min_time;
  } cfg_global_t;

  // Port control from the register block
  typedef struct packed {
    logic reset_hold;
    logic dead_clear;
  } port_ctrl_t;

  // Port status to the register block
  typedef struct packed {
    logic link_dead;
    logic drain_done;
    logic reset_done;
  } port_status_t;

  // Counter events of one input, one pulse per event
  typedef struct packed {
    logic [NUM_REASONS-1:0] reason;
    logic drop;
    vc_t drop_vc;
    logic flit;
    logic packet;
  } in_event_t;

  // Counter events of one output, per link VC
  typedef struct packed {
    logic [NUM_VCS-1:0] flit;
    logic [NUM_VCS-1:0] packet;
    logic [NUM_VCS-1:0] stall;
    logic [NUM_VCS-1:0] link_down_discard;
    logic [NUM_VCS-1:0] drain_discard;
  } out_event_t;

  // Flits and complete packets that a port-reset flush discards, per VC for
  // the flits, counted in one cycle
  typedef struct packed {
    logic valid;
    logic [IBUF_CNT_W-1:0] packets;
    logic [NUM_VCS-1:0][IBUF_CNT_W-1:0] flits;
  } flush_event_t;

  // Counters that take a flush count at once: reason port reset flush, then
  // input discards (kind 0) of each VC
  localparam int NUM_BANK_BULK = 1 + NUM_VCS;
  localparam int BANK_BULK_W = IBUF_CNT_W;

  function automatic int bank_bulk_counter(input int lane);
    if (lane == 0) begin
      return int'(REASON_PORT_FLUSH);
    end
    return BANK_VC_BASE + CNT_VC_IN_DISCARD * NUM_VCS + lane - 1;
  endfunction

  // Counter read or clear, broadcast from the register block to every tile
  typedef struct packed {
    logic valid;
    logic clear;
    port_t port;
    logic [BANK_INDEX_W-1:0] index;
  } counter_request_t;

  // Configuration of one port
  typedef struct packed {
    logic [NUM_VCS-1:0][ALLOT_W-1:0] allotment;
    logic [NUM_VCS-1:0][ALLOT_W-1:0] reservation;
    logic [NUM_VCS-1:0][ALLOT_W-1:0] ds_allotment;
  } cfg_port_t;

  // Table write broadcast to the inactive bank of every input
  typedef struct packed {
    logic valid;
    logic ingroup;
    logic [GT_INDEX_W-1:0] index;
    logic [TABLE_ENTRY_W-1:0] data;
  } table_write_t;

  // Group table entry
  typedef struct packed {
    logic valid;
    logic [2:0] reserved;
    logic [5:0] count;
    logic [5:0] base;
  } group_entry_t;

  // In-group table entry
  typedef struct packed {
    logic valid;
    logic [5:0] port;
  } ingroup_entry_t;

  // VC number is {message class, level}, levels clamp to what the build has
  function automatic level_t level_clamp(input level_t level);
    if (int'(level) > NUM_LEVELS - 1) begin
      return level_t'(NUM_LEVELS - 1);
    end
    return level;
  endfunction

  function automatic vc_t vc_encode(input logic mclass, input level_t level);
    return vc_t'(int'(mclass) * NUM_LEVELS + int'(level_clamp(level)));
  endfunction

  function automatic level_t vc_level(input vc_t vc);
    return level_t'(int'(vc) % NUM_LEVELS);
  endfunction

  function automatic logic vc_mclass(input vc_t vc);
    return (int'(vc) >= NUM_LEVELS);
  endfunction

  // A head stamped at or before the cutoff has waited the age threshold. The
  // stamp clock is one bit wider than the threshold, so the sign of the
  // difference decides for any head less than 2^AGE_W cycles past it.
  function automatic logic stamp_reached(input stamp_t cutoff, input stamp_t stamp);
    stamp_t difference;
    difference = cutoff - stamp;
    return !difference[STAMP_W-1];
  endfunction

  // Rank of a virtual stamp: its signed distance from the clock in units of
  // 2^VRANK_SHIFT cycles, saturated, so lower is older
  function automatic vrank_t vtime_rank(input vtime_t vtime, input vtime_t clock);
    logic signed [VTIME_W-1:0] distance;
    logic signed [VTIME_W-1:0] scaled;
    distance = $signed(vtime - clock);
    scaled   = distance >>> VRANK_SHIFT;
    if (scaled > $signed(VTIME_W'(2 ** (VRANK_W - 1) - 1))) begin
      return vrank_t'(2 ** (VRANK_W - 1) - 1);
    end
    if (scaled < -$signed(VTIME_W'(2 ** (VRANK_W - 1)))) begin
      return vrank_t'(-(2 ** (VRANK_W - 1)));
    end
    return vrank_t'(scaled);
  endfunction

  // Payload bits above the header are not part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic header_t flit_header(input logic [FLIT_W-1:0] data);
    return header_t'(data[HEADER_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Header of a head flit with its routing state replaced
  function automatic logic [FLIT_W-1:0] flit_set_route(input logic [FLIT_W-1:0] data,
                                                       input logic nonminimal,
                                                       input logic [GROUP_FIELD_W-1:0] inter_group);
    header_t header;
    logic [FLIT_W-1:0] result;
    header = flit_header(data);
    header.nonminimal = nonminimal;
    header.inter_group = inter_group;
    result = data;
    result[HEADER_W-1:0] = header;
    return result;
  endfunction

  // Flow hash, the XOR of the five bytes of {src, dst}
  function automatic logic [7:0] flow_hash(input logic [ADDR_W-1:0] src,
                                           input logic [ADDR_W-1:0] dst);
    logic [39:0] key;
    key = {src, dst};
    return key[7:0] ^ key[15:8] ^ key[23:16] ^ key[31:24] ^ key[39:32];
  endfunction

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAMS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_ROUTER_ID = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_FIELD_WIDTHS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_INPUT_TIMEOUT = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_VALID_LO = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_VALID_HI = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_VTIME_SCALE = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_ROLE_BASE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_CONG_CTRL = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_UGAL_BIAS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_COUNT = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_WEIGHT = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_AGE_THRESHOLD = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_WATCHDOG = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_MIN_TIME = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_RESET_LO = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_RESET_HI = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_DEAD_LO = 16'h0068;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_DEAD_HI = 16'h006C;
  localparam logic [APB_ADDR_W-1:0] REG_DRAIN_DONE_LO = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] REG_DRAIN_DONE_HI = 16'h0074;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_DONE_LO = 16'h0078;
  localparam logic [APB_ADDR_W-1:0] REG_RESET_DONE_HI = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] REG_ALLOTMENT_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_RESERVATION_BASE = 16'h1800;
  localparam logic [APB_ADDR_W-1:0] REG_DS_ALLOTMENT_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] REG_GROUP_TABLE_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] REG_INGROUP_TABLE_BASE = 16'h6000;
  localparam logic [APB_ADDR_W-1:0] REG_IN_COUNTER_BASE = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] REG_OUT_COUNTER_BASE = 16'hA000;
  localparam logic [APB_ADDR_W-1:0] REG_VC_COUNTER_BASE = 16'hC000;
  localparam logic [31:0] KLV_ID_VALUE = 32'h4B4C_5652;

  // Register kinds, from the address decode of the register block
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
  } reg_kind_e;

  // Reset values
  localparam int ALLOTMENT_RESET = IBUF_DEPTH / NUM_VCS;
  localparam int RESERVATION_RESET = 2;
  localparam int DS_ALLOTMENT_RESET = IBUF_DEPTH / NUM_VCS;
  localparam int INPUT_TIMEOUT_RESET = 4096;
  localparam int CONG_FILTER_SHIFT_RESET = 2;
  localparam int CONG_SCALE_RESET = 0;
  localparam int UGAL_BIAS_RESET = 0;
  localparam int GROUP_COUNT_RESET = GROUP_TABLE_DEPTH;
  localparam int CLASS_WEIGHT_RESET[NUM_SCLASSES] = '{8, 4, 2, 1};
  localparam int AGE_THRESHOLD_RESET = 32768;
  localparam int AGE_THRESHOLD_MIN = 2176;
  localparam int VTIME_SCALE_RESET = 63;
  localparam int WATCHDOG_RESET = 0;
  localparam int RESET_MIN_TIME_RESET = 512;

  // Configuration at reset, also held by the distribution registers
  localparam cfg_global_t CFG_GLOBAL_RESET = '{
      group_id: '0,
      router_id: '0,
      terminal_width: 3'd4,
      router_width: 3'd5,
      group_width: 4'd10,
      adaptive_enable: 1'b0,
      active_bank: 1'b0,
      input_timeout: TIMEOUT_W'(INPUT_TIMEOUT_RESET),
      port_role: '0,
      port_valid: '1,
      cong_filter_shift: CONG_SHIFT_W'(CONG_FILTER_SHIFT_RESET),
      cong_scale: CONG_SHIFT_W'(CONG_SCALE_RESET),
      ugal_bias: BIAS_W'(UGAL_BIAS_RESET),
      group_count: GROUP_COUNT_W'(GROUP_COUNT_RESET),
      class_weight: {
        WEIGHT_W'(CLASS_WEIGHT_RESET[3]),
        WEIGHT_W'(CLASS_WEIGHT_RESET[2]),
        WEIGHT_W'(CLASS_WEIGHT_RESET[1]),
        WEIGHT_W'(CLASS_WEIGHT_RESET[0])
      },
      age_threshold: AGE_W'(AGE_THRESHOLD_RESET),
      vtime_scale: VTIME_SCALE_W'(VTIME_SCALE_RESET),
      watchdog_interval: WATCHDOG_W'(WATCHDOG_RESET),
      reset_min_time: RESET_TIME_W'(RESET_MIN_TIME_RESET)
  };

  // Interrupt causes above the input reasons
  localparam int INT_LINK_DEAD = 16;
  localparam int INT_DRAIN_DONE = 17;
  localparam int INT_RESET_DONE = 18;
  localparam int NUM_INT_CAUSES = 19;

endpackage
