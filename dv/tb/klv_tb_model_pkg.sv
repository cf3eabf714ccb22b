// Reference model of the router from the interface specification
package klv_tb_model_pkg;
  import klv_pkg::*;

  // Route result kinds
  localparam int ROUTE_OK = 0;
  localparam int ROUTE_DROP = 1;
  localparam int ROUTE_UNDEFINED = 2;

  typedef struct {
    int kind;
    int port;
    int vc;
    int reason;
    logic [NUM_PORTS-1:0] legal;
  } route_t;

  // Register mirror
  logic [9:0] m_group;
  logic [5:0] m_router;
  int m_tw;
  int m_rw;
  int m_gw;
  logic m_adaptive;
  logic m_bank;
  logic [31:0] m_class_weight;
  int m_age_threshold;
  logic [15:0] m_input_timeout;
  logic [15:0] m_int_enable;
  logic [NUM_PORTS-1:0] m_port_valid;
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
    m_bank = 1'b0;
    for (int c = 0; c < NUM_SCLASSES; c++) m_class_weight[8*c+:8] = 8'(CLASS_WEIGHT_RESET[c]);
    m_age_threshold = AGE_THRESHOLD_RESET;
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

  // Address decode
  function automatic bit addr_in(int addr, int base, int count);
    return addr >= base && addr < base + 4 * count;
  endfunction

  // Per-port per-VC register index, or -1 for a port or VC the build lacks
  function automatic int port_vc_index(int addr, int base);
    int index;
    index = (addr - base) / 4;
    if (index / VC_STRIDE >= NUM_PORTS || index % VC_STRIDE >= NUM_VCS) return -1;
    return index;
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
      if (addr == REG_CTRL) begin
        m_adaptive = data[0];
        if (data[8]) m_bank = ~m_bank;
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
        m_int_enable = data[15:0];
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
      if (addr == REG_ID) data = KLV_ID_VALUE;
      else if (addr == REG_PARAMS) data = {16'(IBUF_DEPTH), 8'(NUM_VCS), 8'(NUM_PORTS)};
      else if (addr == REG_CTRL) data = {31'b0, m_adaptive};
      else if (addr == REG_STATUS) data = {31'b0, m_bank};
      else if (addr == REG_CLASS_WEIGHT) data = m_class_weight;
      else if (addr == REG_AGE_THRESHOLD) data = {16'b0, 16'(m_age_threshold)};
      else if (addr == REG_ROUTER_ID) data = {10'b0, m_router, 6'b0, m_group};
      else if (addr == REG_FIELD_WIDTHS) data = {12'b0, 4'(m_gw), 5'b0, 3'(m_rw), 5'b0, 3'(m_tw)};
      else if (addr == REG_INPUT_TIMEOUT) data = {16'b0, m_input_timeout};
      else if (addr == REG_INT_STATUS) known = 1'b0;
      else if (addr == REG_INT_ENABLE) data = {16'b0, m_int_enable};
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
      end else if (addr_in(addr, REG_IN_COUNTER_BASE, NUM_PORTS * 32)) begin
        known = 1'b0;
        if ((addr - REG_IN_COUNTER_BASE) % 128 / 4 > CNT_IN_PACKETS) begin
          known = 1'b1;
          return 1'b1;
        end
      end else if (addr_in(addr, REG_OUT_COUNTER_BASE, NUM_PORTS * 32)) begin
        known = 1'b0;
        if ((addr - REG_OUT_COUNTER_BASE) % 128 / 4 > 2) begin
          known = 1'b1;
          return 1'b1;
        end
      end else begin
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Routing function with adaptive routing off; legal holds every live candidate
    static function route_t model_route(header_t header, int in_port, int in_vc, bit bank);
      route_t result;
      int arrival_level;
      int arrival_role;
      int dest_group;
      int target;
      int out_port;
      int out_role;
      int out_level;
      int count;
      int base;
      int offset;
      int hash;
      bit in_dest;
      bit in_inter;
      bit group_hop;
      logic [15:0] entry;
      logic [6:0] ingroup_entry;

      result.kind = ROUTE_OK;
      result.reason = -1;
      result.legal = '0;
      arrival_level = in_vc % NUM_LEVELS;
      arrival_role = int'(m_role[in_port]);
      if (arrival_role == ROLE_DISABLED) return route_drop(REASON_UNROUTABLE);

      // Position of the packet
      dest_group = dst_group(header.dst);
      in_dest = dest_group == int'(m_group);
      in_inter = !in_dest && header.nonminimal && header.inter_group == m_group;
      target = (header.nonminimal && !in_dest && !in_inter) ? int'(header.inter_group) : dest_group;
      group_hop = target != int'(m_group);

      // Candidates and choice
      if (group_hop) begin
        if (target >= GROUP_TABLE_DEPTH) return route_drop(REASON_UNROUTABLE);
        if (!m_group_written[bank][target]) begin
          result = route_drop(-1);
          result.kind = ROUTE_UNDEFINED;
          return result;
        end
        entry = m_group_table[bank][target];
        base = int'(entry[5:0]);
        count = int'(entry[11:6]);
        if (!entry[15] || count == 0 || count > NUM_PORTS || base >= NUM_PORTS) begin
          return route_drop(REASON_UNROUTABLE);
        end
        hash = int'(flow_hash(header.src, header.dst));
        offset = (hash * count) >> 8;
        out_port = -1;
        for (int j = 0; j < count; j++) begin
          int candidate;
          candidate = (base + ((offset + j) % count)) % NUM_PORTS;
          if (m_port_valid[candidate]) begin
            result.legal[candidate] = 1'b1;
            if (out_port < 0) out_port = candidate;
          end
        end
        if (out_port < 0) return route_drop(REASON_UNROUTABLE);
      end else if (dst_router(header.dst) != int'(m_router)) begin
        if (dst_router(header.dst) >= INGROUP_TABLE_DEPTH) return route_drop(REASON_UNROUTABLE);
        ingroup_entry = m_ingroup_table[bank][dst_router(header.dst)];
        out_port = int'(ingroup_entry[5:0]);
        if (!ingroup_entry[6] || out_port >= NUM_PORTS || !m_port_valid[out_port]) begin
          return route_drop(REASON_UNROUTABLE);
        end
        result.legal[out_port] = 1'b1;
      end else begin
        out_port = dst_terminal(header.dst);
        if (out_port >= NUM_PORTS || !m_port_valid[out_port]) return route_drop(REASON_UNROUTABLE);
        result.legal[out_port] = 1'b1;
      end

      // Role of the chosen port
      out_role = int'(m_role[out_port]);
      if (group_hop) begin
        if (out_role != ROLE_LOCAL && out_role != ROLE_GLOBAL) return route_drop(REASON_UNROUTABLE);
      end else if (dst_router(header.dst) != int'(m_router)) begin
        if (out_role != ROLE_LOCAL) return route_drop(REASON_UNROUTABLE);
      end else begin
        if (out_role != ROLE_TERMINAL) return route_drop(REASON_UNROUTABLE);
      end

      // Output level
      if (out_role == ROLE_TERMINAL) out_level = arrival_level;
      else if (in_dest) out_level = (arrival_role == ROLE_TERMINAL) ? 0 : 3;
      else if (in_inter) out_level = 2;
      else if (out_role == ROLE_GLOBAL) out_level = 1;
      else if (arrival_role == ROLE_TERMINAL) out_level = 0;
      else return route_drop(REASON_ROUTE_ERROR);
      out_level = clamp_level(out_level);
      if (out_level < arrival_level) return route_drop(REASON_ROUTE_ERROR);

      result.port = out_port;
      result.vc = int'(header.mclass) * NUM_LEVELS + out_level;
      return result;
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
    return result;
  endfunction

  // Routing function with adaptive routing off; legal holds every live candidate
  function automatic route_t model_route(header_t header, int in_port, int in_vc, bit bank);
    return model_core::model_route(header, in_port, in_vc, bank);
  endfunction

  // Head checks in their specified order, then the route
  function automatic route_t model_head(header_t header, int in_port, int in_vc, bit bank);
    return model_core::model_head(header, in_port, in_vc, bank);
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

  // Bits 159:128 carry the packet id and 165:160 the flit index
  function automatic logic [FLIT_W-1:0] flit_data(int id, int index, logic [HEADER_W-1:0] header,
                                                   bit head);
    logic [FLIT_W-1:0] data;
    for (int word = 0; word < FLIT_W / 64; word++) data[64*word+:64] = pattern_word(id, index, word);
    if (head) data[HEADER_W-1:0] = header;
    data[159:128] = 32'(id);
    data[165:160] = 6'(index);
    return data;
  endfunction

  function automatic int flit_id(logic [FLIT_W-1:0] data);
    return int'(data[159:128]);
  endfunction

  function automatic int flit_index(logic [FLIT_W-1:0] data);
    return int'(data[165:160]);
  endfunction

endpackage
