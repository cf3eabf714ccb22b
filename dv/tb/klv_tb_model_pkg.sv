// Reference model of the router from the interface specification
package klv_tb_model_pkg;
  import klv_pkg::*;

  // Counter selects and kinds by name, for the fault and counter tests
  localparam int SEL_IN_NONMINIMAL = 18;
  localparam int SEL_OUT_DRAIN = 3;
  localparam int SEL_OUT_STALL = 4;
  localparam int REG_VC_COUNTERS = 'hC000;
  localparam int KIND_IN_DISCARD = 0;
  localparam int KIND_OUT_FLITS = 1;
  localparam int KIND_OUT_PACKETS = 2;
  localparam int KIND_OUT_STALL = 3;
  localparam int KIND_OUT_DISCARD = 4;

  // Route result kinds
  localparam int ROUTE_OK = 0;
  localparam int ROUTE_DROP = 1;
  localparam int ROUTE_UNDEFINED = 2;

  // A route gives the minimal exit (port and vc with adaptive routing off, legal with it on)
  // and whether the adaptive decision may send the packet through an intermediate group
  typedef struct {
    int kind;
    int port;
    int vc;
    int reason;
    logic [NUM_PORTS-1:0] legal;
    int role_vc[4];
    bit adaptive;
    bit progressive;
  } route_t;

  // Register mirror
  logic [9:0] m_group;
  logic [5:0] m_router;
  int m_tw;
  int m_rw;
  int m_gw;
  logic m_adaptive;
  logic m_read_clear;
  logic m_bank;
  int m_cong_shift;
  int m_cong_scale;
  int m_ugal_bias;
  int m_group_count;
  logic [31:0] m_class_weight;
  int m_age_threshold;
  int m_vtime_scale;
  int m_watchdog;
  int m_reset_min_time;
  logic [NUM_PORTS-1:0] m_port_reset;
  logic [15:0] m_input_timeout;
  logic [NUM_INT_CAUSES-1:0] m_int_enable;
  logic [NUM_PORTS-1:0] m_port_valid;
  logic [NUM_PORTS-1:0] m_link_dead;
  logic [NUM_PORTS-1:0] m_port_in_reset;
  bit m_adaptive_used;
  logic [1:0] m_role[NUM_PORTS];
  int m_allotment[NUM_PORTS][NUM_VCS];
  int m_reservation[NUM_PORTS][NUM_VCS];
  int m_ds_allotment[NUM_PORTS][NUM_VCS];
  logic [15:0] m_group_table[2][GROUP_TABLE_DEPTH];
  bit m_group_written[2][GROUP_TABLE_DEPTH];
  logic [6:0] m_ingroup_table[2][INGROUP_TABLE_DEPTH];

  function automatic void model_reset();
    m_group = '0;
    m_router = '0;
    m_tw = 4;
    m_rw = 5;
    m_gw = 10;
    m_adaptive = 1'b0;
    m_read_clear = 1'b0;
    m_bank = 1'b0;
    m_cong_shift = CONG_FILTER_SHIFT_RESET;
    m_cong_scale = CONG_SCALE_RESET;
    m_ugal_bias = UGAL_BIAS_RESET;
    m_group_count = GROUP_TABLE_DEPTH;
    for (int c = 0; c < NUM_SCLASSES; c++) m_class_weight[8*c+:8] = 8'(CLASS_WEIGHT_RESET[c]);
    m_age_threshold = AGE_THRESHOLD_RESET;
    m_vtime_scale = VTIME_SCALE_RESET;
    m_watchdog = WATCHDOG_RESET;
    m_reset_min_time = RESET_MIN_TIME_RESET;
    m_port_reset = '0;
    m_link_dead = '0;
    m_port_in_reset = '0;
    m_input_timeout = 16'(INPUT_TIMEOUT_RESET);
    m_int_enable = '0;
    m_port_valid = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_role[p] = 2'(ROLE_DISABLED);
      for (int v = 0; v < NUM_VCS; v++) begin
        m_allotment[p][v] = ALLOTMENT_RESET;
        m_reservation[p][v] = RESERVATION_RESET;
        m_ds_allotment[p][v] = DS_ALLOTMENT_RESET;
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < INGROUP_TABLE_DEPTH; i++) m_ingroup_table[b][i] = '0;
    end
  endfunction

  // Group table contents survive a global reset, only their known state is kept here
  function automatic void model_forget_group_table();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < GROUP_TABLE_DEPTH; i++) begin
        m_group_written[b][i] = 1'b0;
        m_group_table[b][i] = '0;
      end
    end
  endfunction

  // Registers that the package does not name
  localparam int REG_VC_COUNTER_ADDRESS = 'hC000;
  localparam int NUM_IN_COUNTERS = 19;
  localparam int NUM_OUT_COUNTERS = 5;
  localparam int NUM_VC_COUNTER_KINDS = 5;

  // Address decode
  function automatic bit addr_in(int addr, int base, int count);
    return addr >= base && addr < base + 4 * count;
  endfunction

  // A counter of a port and, for the per-VC counters, a VC that the build has
  function automatic bit counter_address(int addr);
    int offset;
    if (addr_in(addr, REG_IN_COUNTER_BASE, NUM_PORTS * 32)) begin
      return (addr - REG_IN_COUNTER_BASE) % 128 / 4 < NUM_IN_COUNTERS;
    end
    if (addr_in(addr, REG_OUT_COUNTER_BASE, NUM_PORTS * 32)) begin
      return (addr - REG_OUT_COUNTER_BASE) % 128 / 4 < NUM_OUT_COUNTERS;
    end
    if (addr_in(addr, REG_VC_COUNTER_ADDRESS, NUM_PORTS * 64)) begin
      offset = (addr - REG_VC_COUNTER_ADDRESS) % 256;
      return offset / 32 < NUM_VC_COUNTER_KINDS && offset % 32 / 4 < NUM_VCS;
    end
    return 1'b0;
  endfunction

  // Per-port per-VC register index, or -1 for a port or VC the build lacks
  function automatic int port_vc_index(int addr, int base);
    int index;
    index = (addr - base) / 4;
    if (index / VC_STRIDE >= NUM_PORTS || index % VC_STRIDE >= NUM_VCS) return -1;
    return index;
  endfunction

  // The words of the per-port bit registers that hold only ports the build lacks (the
  // higher word and the upper role words of the reduced build) are not mapped
  function automatic bit port_word_exists(int addr);
    if (addr == REG_PORT_VALID_HI || addr == REG_PORT_RESET_HI || addr == REG_LINK_DEAD_HI ||
        addr == REG_DRAIN_DONE_HI || addr == REG_RESET_DONE_HI) begin
      return NUM_PORTS > 32;
    end
    if (addr_in(addr, REG_PORT_ROLE_BASE, 4)) begin
      return 16 * ((addr - REG_PORT_ROLE_BASE) / 4) < NUM_PORTS;
    end
    return 1'b1;
  endfunction

  // Bodies of the heavy functions; class methods are compiled once, not inlined per call
  class model_core;

    // Register write: returns the expected PSLVERR and updates the mirror when accepted
    static function bit model_reg_write(int addr_in_bytes, logic [31:0] data, logic [3:0] strb);
      int addr;
      int index;
      int port;
      int vc;
      int sum;
      addr = addr_in_bytes & 16'hFFFC;
      if (strb != 4'hF) return 1'b1;
      if (!port_word_exists(addr)) return 1'b1;
      if (addr == REG_CTRL) begin
        m_adaptive = data[0];
        m_read_clear = data[1];
        if (data[0]) m_adaptive_used = 1'b1;
        if (data[8]) m_bank = ~m_bank;
        return 1'b0;
      end
      if (addr == REG_CONG_CTRL) begin
        m_cong_shift = int'(data[3:0]);
        m_cong_scale = int'(data[11:8]);
        return 1'b0;
      end
      if (addr == REG_UGAL_BIAS) begin
        m_ugal_bias = int'(data[7:0]);
        return 1'b0;
      end
      if (addr == REG_GROUP_COUNT) begin
        if (data[10:0] < 2 || int'(data[10:0]) > GROUP_TABLE_DEPTH) return 1'b1;
        m_group_count = int'(data[10:0]);
        return 1'b0;
      end
      if (addr == REG_CLASS_WEIGHT) begin
        m_class_weight = data;
        return 1'b0;
      end
      if (addr == REG_AGE_THRESHOLD) begin
        if (int'(data[15:0]) < AGE_THRESHOLD_MIN) return 1'b1;
        m_age_threshold = int'(data[15:0]);
        return 1'b0;
      end
      if (addr == REG_VTIME_SCALE) begin
        if (data[VTIME_SCALE_W-1:0] == '0) return 1'b1;
        m_vtime_scale = int'(data[VTIME_SCALE_W-1:0]);
        return 1'b0;
      end
      if (addr == REG_WATCHDOG) begin
        m_watchdog = int'(data[19:0]);
        return 1'b0;
      end
      if (addr == REG_RESET_MIN_TIME) begin
        m_reset_min_time = int'(data[15:0]);
        return 1'b0;
      end
      if (addr == REG_PORT_RESET_LO || addr == REG_PORT_RESET_HI) begin
        for (int i = 0; i < 32; i++) begin
          port = (addr == REG_PORT_RESET_LO) ? i : 32 + i;
          if (port < NUM_PORTS) m_port_reset[port] = data[i];
        end
        return 1'b0;
      end
      // Writing 1 re-enables a dead port; the dead state itself is the controller's
      if (addr == REG_LINK_DEAD_LO || addr == REG_LINK_DEAD_HI) begin
        for (int i = 0; i < 32; i++) begin
          port = (addr == REG_LINK_DEAD_LO) ? i : 32 + i;
          if (port < NUM_PORTS && data[i]) m_link_dead[port] = 1'b0;
        end
        return 1'b0;
      end
      if (addr == REG_ROUTER_ID) begin
        m_group = data[9:0];
        m_router = data[21:16];
        return 1'b0;
      end
      if (addr == REG_FIELD_WIDTHS) begin
        if (data[2:0] > 6 || data[10:8] > 6 || data[19:16] > 10 ||
            int'(data[2:0]) + int'(data[10:8]) + int'(data[19:16]) > 20) return 1'b1;
        m_tw = int'(data[2:0]);
        m_rw = int'(data[10:8]);
        m_gw = int'(data[19:16]);
        return 1'b0;
      end
      if (addr == REG_INPUT_TIMEOUT) begin
        m_input_timeout = data[15:0];
        return 1'b0;
      end
      if (addr == REG_INT_STATUS) return 1'b0;
      if (addr == REG_INT_ENABLE) begin
        m_int_enable = data[NUM_INT_CAUSES-1:0];
        return 1'b0;
      end
      if (addr == REG_PORT_VALID_LO || addr == REG_PORT_VALID_HI) begin
        for (int i = 0; i < 32; i++) begin
          port = (addr == REG_PORT_VALID_LO) ? i : 32 + i;
          if (port < NUM_PORTS) m_port_valid[port] = data[i];
        end
        return 1'b0;
      end
      if (addr_in(addr, REG_PORT_ROLE_BASE, 4)) begin
        for (int i = 0; i < 16; i++) begin
          port = 16 * ((addr - REG_PORT_ROLE_BASE) / 4) + i;
          if (port < NUM_PORTS) m_role[port] = data[2*i+:2];
        end
        return 1'b0;
      end
      if (addr_in(addr, REG_ALLOTMENT_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_ALLOTMENT_BASE);
        if (index < 0) return 1'b1;
        port = index / VC_STRIDE;
        vc = index % VC_STRIDE;
        sum = 0;
        for (int v = 0; v < NUM_VCS; v++) sum += (v == vc) ? int'(data[8:0]) : m_allotment[port][v];
        if (sum > IBUF_DEPTH) return 1'b1;
        m_allotment[port][vc] = int'(data[8:0]);
        return 1'b0;
      end
      if (addr_in(addr, REG_RESERVATION_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_RESERVATION_BASE);
        if (index < 0) return 1'b1;
        m_reservation[index/VC_STRIDE][index%VC_STRIDE] = int'(data[8:0]);
        return 1'b0;
      end
      if (addr_in(addr, REG_DS_ALLOTMENT_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_DS_ALLOTMENT_BASE);
        if (index < 0) return 1'b1;
        m_ds_allotment[index/VC_STRIDE][index%VC_STRIDE] = int'(data[8:0]);
        return 1'b0;
      end
      if (addr_in(addr, REG_GROUP_TABLE_BASE, GROUP_TABLE_DEPTH)) begin
        index = (addr - REG_GROUP_TABLE_BASE) / 4;
        m_group_table[~m_bank][index] = data[15:0];
        m_group_written[~m_bank][index] = 1'b1;
        return 1'b0;
      end
      if (addr_in(addr, REG_INGROUP_TABLE_BASE, INGROUP_TABLE_DEPTH)) begin
        index = (addr - REG_INGROUP_TABLE_BASE) / 4;
        m_ingroup_table[~m_bank][index] = data[6:0];
        return 1'b0;
      end
      if (counter_address(addr)) return 1'b0;
      // Read-only and unmapped addresses
      return 1'b1;
    endfunction

    // Register read: expected PSLVERR, and the value when the mirror knows it
    static function bit model_reg_read(int addr_in_bytes, output logic [31:0] data,
                                          output bit known);
      int addr;
      int index;
      int port;
      addr = addr_in_bytes & 16'hFFFC;
      data = '0;
      known = 1'b1;
      if (!port_word_exists(addr)) return 1'b1;
      if (addr == REG_ID) data = KLV_ID_VALUE;
      else if (addr == REG_PARAMS) data = {16'(IBUF_DEPTH), 8'(NUM_VCS), 8'(NUM_PORTS)};
      else if (addr == REG_CTRL) data = {30'b0, m_read_clear, m_adaptive};
      else if (addr == REG_STATUS) data = {31'b0, m_bank};
      else if (addr == REG_CONG_CTRL) data = {20'b0, 4'(m_cong_scale), 4'b0, 4'(m_cong_shift)};
      else if (addr == REG_UGAL_BIAS) data = {24'b0, 8'(m_ugal_bias)};
      else if (addr == REG_GROUP_COUNT) data = {21'b0, 11'(m_group_count)};
      else if (addr == REG_CLASS_WEIGHT) data = m_class_weight;
      else if (addr == REG_AGE_THRESHOLD) data = {16'b0, 16'(m_age_threshold)};
      else if (addr == REG_VTIME_SCALE) data = 32'(m_vtime_scale);
      else if (addr == REG_WATCHDOG) data = {12'b0, 20'(m_watchdog)};
      else if (addr == REG_RESET_MIN_TIME) data = {16'b0, 16'(m_reset_min_time)};
      else if (addr == REG_PORT_RESET_LO || addr == REG_PORT_RESET_HI) begin
        for (int i = 0; i < 32; i++) begin
          port = (addr == REG_PORT_RESET_LO) ? i : 32 + i;
          if (port < NUM_PORTS) data[i] = m_port_reset[port];
        end
      end else if (addr == REG_LINK_DEAD_LO || addr == REG_LINK_DEAD_HI ||
                   addr == REG_DRAIN_DONE_LO || addr == REG_DRAIN_DONE_HI ||
                   addr == REG_RESET_DONE_LO || addr == REG_RESET_DONE_HI) begin
        known = 1'b0;
      end
      else if (addr == REG_ROUTER_ID) data = {10'b0, m_router, 6'b0, m_group};
      else if (addr == REG_FIELD_WIDTHS) data = {12'b0, 4'(m_gw), 5'b0, 3'(m_rw), 5'b0, 3'(m_tw)};
      else if (addr == REG_INPUT_TIMEOUT) data = {16'b0, m_input_timeout};
      else if (addr == REG_INT_STATUS) known = 1'b0;
      else if (addr == REG_INT_ENABLE) data = {13'b0, m_int_enable};
      else if (addr == REG_PORT_VALID_LO || addr == REG_PORT_VALID_HI) begin
        for (int i = 0; i < 32; i++) begin
          port = (addr == REG_PORT_VALID_LO) ? i : 32 + i;
          if (port < NUM_PORTS) data[i] = m_port_valid[port];
        end
      end else if (addr_in(addr, REG_PORT_ROLE_BASE, 4)) begin
        for (int i = 0; i < 16; i++) begin
          port = 16 * ((addr - REG_PORT_ROLE_BASE) / 4) + i;
          if (port < NUM_PORTS) data[2*i+:2] = m_role[port];
        end
      end else if (addr_in(addr, REG_ALLOTMENT_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_ALLOTMENT_BASE);
        if (index < 0) return 1'b1;
        data = 32'(m_allotment[index/VC_STRIDE][index%VC_STRIDE]);
      end else if (addr_in(addr, REG_RESERVATION_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_RESERVATION_BASE);
        if (index < 0) return 1'b1;
        data = 32'(m_reservation[index/VC_STRIDE][index%VC_STRIDE]);
      end else if (addr_in(addr, REG_DS_ALLOTMENT_BASE, NUM_PORTS * VC_STRIDE)) begin
        index = port_vc_index(addr, REG_DS_ALLOTMENT_BASE);
        if (index < 0) return 1'b1;
        data = 32'(m_ds_allotment[index/VC_STRIDE][index%VC_STRIDE]);
      end else if (addr_in(addr, REG_GROUP_TABLE_BASE, GROUP_TABLE_DEPTH) ||
                   addr_in(addr, REG_INGROUP_TABLE_BASE, INGROUP_TABLE_DEPTH)) begin
        data = '0;
      end else if (counter_address(addr)) begin
        known = 1'b0;
      end else if (addr_in(addr, REG_IN_COUNTER_BASE, NUM_PORTS * 32) ||
                   addr_in(addr, REG_OUT_COUNTER_BASE, NUM_PORTS * 32) ||
                   addr_in(addr, REG_VC_COUNTER_ADDRESS, NUM_PORTS * 64)) begin
        return 1'b1;
      end else begin
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Output level of an exit through a port of out_role, or -1 when the level table forbids it
    static function int exit_level(int arrival_role, int arrival_level, bit in_dest, bit in_inter,
                                   int out_role);
      int level;
      if (out_role == ROLE_TERMINAL) level = arrival_level;
      else if (in_dest) level = (arrival_role == ROLE_TERMINAL) ? 0 : 3;
      else if (in_inter) level = 2;
      else if (out_role == ROLE_GLOBAL) level = 1;
      else if (arrival_role == ROLE_TERMINAL) level = 0;
      else return -1;
      level = clamp_level(level);
      return (level < arrival_level) ? -1 : level;
    endfunction

    // Routing function. With adaptive routing off, or for an ordered packet, port and vc are
    // the exit. With it on, an unordered packet may leave on any port of legal at the vc that
    // role_vc gives for that port's role, and a packet with adaptive set may instead leave
    // through an intermediate group (see model_nonminimal_exit).
    static function route_t model_route(header_t header, int in_port, int in_vc, bit bank);
      route_t result;
      int arrival_level;
      int arrival_role;
      int dest_group;
      int target;
      int out_port;
      int count;
      int base;
      int offset;
      int hash;
      int level;
      int reason;
      int role;
      int bad_reason;
      bit in_dest;
      bit in_inter;
      bit group_hop;
      bit in_group_hop;
      bit spread;
      bit mixed;
      logic [NUM_PORTS-1:0] live;
      logic [15:0] entry;
      logic [6:0] ingroup_entry;

      result = route_drop(-1);
      result.kind = ROUTE_OK;
      arrival_level = in_vc % NUM_LEVELS;
      arrival_role = int'(m_role[in_port]);
      if (arrival_role == ROLE_DISABLED) return route_drop(REASON_UNROUTABLE);

      // Position of the packet
      dest_group = dst_group(header.dst);
      in_dest = dest_group == int'(m_group);
      in_inter = !in_dest && header.nonminimal && header.inter_group == m_group;
      target = (header.nonminimal && !in_dest && !in_inter) ? int'(header.inter_group) : dest_group;
      group_hop = target != int'(m_group);
      in_group_hop = !group_hop && dst_router(header.dst) != int'(m_router);
      spread = m_adaptive && !header.ordered && group_hop;

      // Adaptive decision points: at the source router, and at the first local hop of the
      // source group while the packet is still minimal
      if (m_adaptive && !header.ordered && !in_dest && !header.nonminimal) begin
        if (arrival_role == ROLE_TERMINAL) result.adaptive = 1'b1;
        if (arrival_role == ROLE_LOCAL && arrival_level == 0) begin
          result.adaptive = 1'b1;
          result.progressive = 1'b1;
        end
      end

      // Live candidates and the hashed pick
      live = '0;
      if (group_hop) begin
        if (target >= GROUP_TABLE_DEPTH) return route_drop(REASON_UNROUTABLE);
        if (!m_group_written[bank][target]) return route_undefined();
        entry = m_group_table[bank][target];
        base = int'(entry[5:0]);
        count = int'(entry[11:6]);
        if (!entry[15] || count == 0 || count > NUM_PORTS || base >= NUM_PORTS) begin
          return route_drop(REASON_UNROUTABLE);
        end
        hash = int'(flow_hash(header.src, header.dst));
        offset = (hash * count) >> 8;
        if (header.ordered && port_down((base + offset) % NUM_PORTS)) begin
          return route_drop(REASON_ORDERED_DEAD);
        end
        out_port = -1;
        for (int j = 0; j < count; j++) begin
          int candidate;
          candidate = (base + ((offset + j) % count)) % NUM_PORTS;
          if (port_live(candidate)) begin
            live[candidate] = 1'b1;
            if (out_port < 0) out_port = candidate;
          end
        end
        if (out_port < 0) return route_drop(REASON_UNROUTABLE);
      end else if (in_group_hop) begin
        if (dst_router(header.dst) >= INGROUP_TABLE_DEPTH) return route_drop(REASON_UNROUTABLE);
        ingroup_entry = m_ingroup_table[bank][dst_router(header.dst)];
        out_port = int'(ingroup_entry[5:0]);
        if (!ingroup_entry[6] || out_port >= NUM_PORTS) return route_drop(REASON_UNROUTABLE);
        if (!port_live(out_port)) return route_drop(REASON_UNROUTABLE);
      end else begin
        out_port = dst_terminal(header.dst);
        if (out_port >= NUM_PORTS) return route_drop(REASON_UNROUTABLE);
        if (!port_live(out_port)) return route_drop(REASON_UNROUTABLE);
      end
      if (!spread) begin
        live = '0;
        live[out_port] = 1'b1;
      end

      // Role and level of every port the packet may take
      bad_reason = -1;
      mixed = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!live[p]) continue;
        role = int'(m_role[p]);
        reason = -1;
        if (group_hop) begin
          if (role != ROLE_LOCAL && role != ROLE_GLOBAL) reason = REASON_UNROUTABLE;
        end else if (in_group_hop) begin
          if (role != ROLE_LOCAL) reason = REASON_UNROUTABLE;
        end else if (role != ROLE_TERMINAL) begin
          reason = REASON_UNROUTABLE;
        end
        if (reason < 0) begin
          level = exit_level(arrival_role, arrival_level, in_dest, in_inter, role);
          if (level < 0) reason = REASON_ROUTE_ERROR;
        end
        if (reason < 0) begin
          result.legal[p] = 1'b1;
          result.role_vc[role] = int'(header.mclass) * NUM_LEVELS + level;
        end else begin
          if (bad_reason >= 0 && bad_reason != reason) mixed = 1'b1;
          bad_reason = reason;
        end
      end

      // An exit that depends on which candidate the router picks has no defined outcome, and
      // a minimal route that fails takes no adaptive decision
      if (bad_reason >= 0) begin
        if (result.legal != '0 || mixed) return route_undefined();
        return route_drop(bad_reason);
      end
      result.port = out_port;
      result.vc = result.role_vc[int'(m_role[out_port])];
      return result;
    endfunction

    // Exit of a packet that left through intermediate group inter_group on out_port and
    // out_vc; an empty string when the exit is legal, otherwise what is wrong with it
    static function string model_nonminimal_exit(header_t header, int in_port, int in_vc, bit bank,
                                                 int inter_group, int out_port, int out_vc);
      logic [15:0] entry;
      int base;
      int count;
      int role;
      int level;
      int vc;
      bit found;
      if (!m_adaptive) return "non-minimal exit with adaptive routing off";
      if (header.ordered) return "ordered packet left the minimal path";
      if (header.nonminimal) return "packet was already non-minimal";
      if (!(m_role[in_port] == ROLE_TERMINAL ||
            (m_role[in_port] == ROLE_LOCAL && in_vc % NUM_LEVELS == 0))) begin
        return "arrival is not an adaptive decision point";
      end
      if (inter_group == int'(m_group)) return "intermediate group is this router's group";
      if (inter_group == dst_group(header.dst)) return "intermediate group is the destination group";
      if (inter_group >= m_group_count) begin
        return $sformatf("intermediate group %0d is not below the group count %0d", inter_group,
                         m_group_count);
      end
      if (!port_live(out_port)) return "exit port is not live";
      role = int'(m_role[out_port]);
      if (role != ROLE_LOCAL && role != ROLE_GLOBAL) return "exit port is not a local or global port";

      // Any live local or global port may follow an entry that was never written
      if (m_group_written[bank][inter_group]) begin
        entry = m_group_table[bank][inter_group];
        base = int'(entry[5:0]);
        count = int'(entry[11:6]);
        if (!entry[15] || count == 0 || count > NUM_PORTS || base >= NUM_PORTS) begin
          return "entry of the intermediate group is not routable";
        end
        found = 1'b0;
        for (int k = 0; k < count; k++) if ((base + k) % NUM_PORTS == out_port) found = 1'b1;
        if (!found) return "exit port is not a candidate of the intermediate group";
      end

      // Level 0 toward a local port at the source router, else 1
      if (int'(m_role[in_port]) == ROLE_LOCAL) level = 1;
      else level = (role == ROLE_GLOBAL) ? 1 : 0;
      level = clamp_level(level);
      if (level < in_vc % NUM_LEVELS) return "level would decrease";
      vc = int'(header.mclass) * NUM_LEVELS + level;
      if (out_vc != vc) return $sformatf("vc %0d, expected %0d", out_vc, vc);
      return "";
    endfunction

    // Head checks in their specified order, then the route
    static function route_t model_head(header_t header, int in_port, int in_vc, bit bank);
      if (header.length == 0 || header.length > MAX_PKT_LEN) return route_drop(REASON_BAD_LENGTH);
      if (m_role[in_port] != ROLE_DISABLED &&
          !level_legal(int'(m_role[in_port]), in_vc % NUM_LEVELS)) begin
        return route_drop(REASON_BAD_VC);
      end
      if (int'(header.mclass) != in_vc / NUM_LEVELS) return route_drop(REASON_CLASS_MISMATCH);
      return model_route(header, in_port, in_vc, bank);
    endfunction
  endclass

  // Register write: returns the expected PSLVERR and updates the mirror when accepted
  function automatic bit model_reg_write(int addr_in_bytes, logic [31:0] data, logic [3:0] strb);
    return model_core::model_reg_write(addr_in_bytes, data, strb);
  endfunction

  // Register read: expected PSLVERR, and the value when the mirror knows it
  function automatic bit model_reg_read(int addr_in_bytes, output logic [31:0] data,
                                        output bit known);
    return model_core::model_reg_read(addr_in_bytes, data, known);
  endfunction

  // Address fields
  function automatic int dst_terminal(logic [ADDR_W-1:0] dst);
    return int'(dst) & ((1 << m_tw) - 1);
  endfunction

  function automatic int dst_router(logic [ADDR_W-1:0] dst);
    return (int'(dst) >> m_tw) & ((1 << m_rw) - 1);
  endfunction

  function automatic int dst_group(logic [ADDR_W-1:0] dst);
    return (int'(dst) >> (m_tw + m_rw)) & ((1 << m_gw) - 1);
  endfunction

  function automatic logic [ADDR_W-1:0] make_address(int group, int router, int terminal);
    return ADDR_W'((group << (m_tw + m_rw)) | (router << m_tw) | terminal);
  endfunction

  // Dead ports and ports in a port reset are down; the fault tests keep both vectors
  function automatic bit port_down(int port);
    return m_link_dead[port] || m_port_in_reset[port];
  endfunction

  function automatic bit port_live(int port);
    return m_port_valid[port] && !port_down(port);
  endfunction

  function automatic int clamp_level(int level);
    return (level > NUM_LEVELS - 1) ? NUM_LEVELS - 1 : level;
  endfunction

  function automatic bit level_legal(int role, int level);
    case (role)
      ROLE_TERMINAL: return level == 0;
      ROLE_GLOBAL: return clamp_level(1) == level || clamp_level(2) == level;
      default: return 1'b1;
    endcase
  endfunction

  function automatic route_t route_drop(int reason);
    route_t result;
    result.kind = ROUTE_DROP;
    result.port = -1;
    result.vc = -1;
    result.reason = reason;
    result.legal = '0;
    for (int r = 0; r < 4; r++) result.role_vc[r] = -1;
    result.adaptive = 1'b0;
    result.progressive = 1'b0;
    return result;
  endfunction

  function automatic route_t route_undefined();
    route_t result;
    result = route_drop(-1);
    result.kind = ROUTE_UNDEFINED;
    return result;
  endfunction

  // Routing function; legal and role_vc give the minimal exits, adaptive a non-minimal one
  function automatic route_t model_route(header_t header, int in_port, int in_vc, bit bank);
    return model_core::model_route(header, in_port, in_vc, bank);
  endfunction

  // What is wrong with a non-minimal exit, or an empty string
  function automatic string model_nonminimal_exit(header_t header, int in_port, int in_vc,
                                                  bit bank, int inter_group, int out_port,
                                                  int out_vc);
    return model_core::model_nonminimal_exit(header, in_port, in_vc, bank, inter_group, out_port,
                                             out_vc);
  endfunction

  // VC of a non-minimal exit: level 0 toward a local port at the source router, else 1
  function automatic int model_nonminimal_vc(header_t header, int in_port, int out_port);
    int level;
    if (int'(m_role[in_port]) == ROLE_LOCAL) level = 1;
    else level = (int'(m_role[out_port]) == ROLE_GLOBAL) ? 1 : 0;
    return int'(header.mclass) * NUM_LEVELS + clamp_level(level);
  endfunction

  // Head checks in their specified order, then the route
  function automatic route_t model_head(header_t header, int in_port, int in_vc, bit bank);
    return model_core::model_head(header, in_port, in_vc, bank);
  endfunction

  // UGAL: the packet goes through the intermediate group when its weighted estimate plus the
  // bias is below the minimal one
  function automatic bit ugal_nonminimal(int q_minimal, int hops_minimal, int q_nonminimal,
                                         int hops_nonminimal, int bias);
    return q_minimal * hops_minimal > q_nonminimal * hops_nonminimal + bias;
  endfunction

  // One adaptive decision as the input sees it at the front of its queue
  typedef struct {
    bit adaptive_enable;
    bit ordered;
    bit nonminimal;
    bit in_dest_group;
    int arrival_role;
    int arrival_level;
    bit minimal_ok;
    int minimal_port;
    int minimal_role;
    int minimal_level;
    int q_minimal;
    bit candidate_usable;
    int candidate_port;
    int candidate_role;
    int candidate_group;
    int q_candidate;
    int bias;
  } decision_in_t;

  typedef struct {
    bit nonminimal;
    int port;
    int level;
    int inter_group;
  } decision_out_t;

  // Eligibility, the UGAL compare and the level of the exit it picks
  function automatic decision_out_t model_decision(decision_in_t in);
    decision_out_t out;
    bit eligible;
    out.nonminimal = 1'b0;
    out.port = in.minimal_port;
    out.level = in.minimal_level;
    out.inter_group = -1;
    eligible = in.adaptive_enable && !in.ordered && !in.nonminimal && !in.in_dest_group &&
        in.minimal_ok && in.candidate_usable &&
        (in.arrival_role == ROLE_TERMINAL ||
         (in.arrival_role == ROLE_LOCAL && in.arrival_level == 0));
    if (!eligible) return out;
    if (!ugal_nonminimal(in.q_minimal, hops_minimal(in.minimal_role), in.q_candidate,
                         hops_nonminimal(in.candidate_role), in.bias)) begin
      return out;
    end
    out.nonminimal = 1'b1;
    out.port = in.candidate_port;
    out.inter_group = in.candidate_group;
    out.level = clamp_level((in.arrival_role == ROLE_TERMINAL &&
                             in.candidate_role == ROLE_LOCAL) ? 0 : 1);
    return out;
  endfunction

  // Remaining hops from here on a path whose next hop leaves on a port of the given role
  function automatic int hops_minimal(int out_role);
    return (out_role == ROLE_LOCAL) ? 3 : 2;
  endfunction

  function automatic int hops_nonminimal(int out_role);
    return (out_role == ROLE_LOCAL) ? 5 : 4;
  endfunction

  // Congestion estimate of one output: raw load, one step of the filter with 15 fraction
  // bits, and the 6-bit estimate
  function automatic int cong_load(int out_port, int credit_counter[NUM_VCS], int column_flits);
    int load;
    load = column_flits;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (m_ds_allotment[out_port][v] > credit_counter[v]) begin
        load += m_ds_allotment[out_port][v] - credit_counter[v];
      end
    end
    return load;
  endfunction

  function automatic longint cong_filter_step(longint filter, int load, int shift);
    return filter - (filter >>> shift) + (longint'(load) <<< (15 - shift));
  endfunction

  function automatic int cong_estimate(longint filter, int scale);
    longint value;
    value = (filter >>> 15) >>> scale;
    return (value > 63) ? 63 : int'(value);
  endfunction

  // Seeds and random numbers
  function automatic int unsigned seed_hash(string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 32'(name[i])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  int unsigned rand_state = 32'h1234_5678;

  function automatic void rand_seed(int unsigned seed);
    rand_state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  // xorshift32
  function automatic int unsigned rand32();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  // Flit payload pattern
  function automatic logic [63:0] pattern_word(int id, int index, int word);
    logic [63:0] value;
    value = 64'(id) * 64'h9E37_79B9_7F4A_7C15;
    value ^= 64'(index) * 64'hC2B2_AE3D_27D4_EB4F;
    value ^= 64'(word) * 64'hD1B5_4A32_D192_ED03;
    return value ^ (value >> 29);
  endfunction

  // Every flit carries the packet id (32 bits) and the flit index (6 bits), just above the
  // header (bits 165:128) where the flit has room. A 128-bit flit has none, so there they sit
  // at the top of the reserved header bits (127:90), which the router carries unchanged.
  localparam int TAG_ID_W = 32;
  localparam int TAG_INDEX_W = 6;
  localparam int TAG_LSB = (FLIT_W >= HEADER_W + TAG_ID_W + TAG_INDEX_W) ? HEADER_W
                         : FLIT_W - TAG_ID_W - TAG_INDEX_W;

  function automatic logic [FLIT_W-1:0] flit_data(int id, int index, logic [HEADER_W-1:0] header,
                                                   bit head);
    logic [FLIT_W-1:0] data;
    for (int word = 0; word < FLIT_W / 64; word++) data[64*word+:64] = pattern_word(id, index, word);
    if (head) data[HEADER_W-1:0] = header;
    data[TAG_LSB+:TAG_ID_W] = TAG_ID_W'(id);
    data[TAG_LSB+TAG_ID_W+:TAG_INDEX_W] = TAG_INDEX_W'(index);
    return data;
  endfunction

  function automatic int flit_id(logic [FLIT_W-1:0] data);
    return int'(data[TAG_LSB+:TAG_ID_W]);
  endfunction

  function automatic int flit_index(logic [FLIT_W-1:0] data);
    return int'(data[TAG_LSB+TAG_ID_W+:TAG_INDEX_W]);
  endfunction

endpackage
