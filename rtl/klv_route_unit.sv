// Route unit of one input
//
// We route every head that the input front accepts, one per cycle, with a
// fixed latency of two cycles. In the request cycle the destination is split
// by the programmed field widths, the group table of the active bank and the
// in-group table are read, and the packet's position is found. In the next
// cycle the minimal output is picked among the group table candidates, by the
// flow hash or as the least loaded live link, the output role and level rule
// are checked, and the result is registered with the non-minimal candidate
// that the adaptive unit compares next. Two candidates with distinct groups
// are drawn ahead of time from the group table in cycles without a head
// lookup, and a head takes the first whose group is not its destination.
module klv_route_unit
  import klv_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // timeouts, weights and filter settings belong to other units
    input  cfg_global_t                              cfg_global,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_t                                    port_id,
    input  table_write_t                             table_write,
    input  logic         [NUM_PORTS-1:0]             port_dead,
    input  logic         [NUM_PORTS-1:0][CONG_W-1:0] cong_estimate,
    input  logic                                     front_route_valid_s2,
    input  header_t                                  front_route_header_s2,
    input  vc_t                                      front_route_vc_s2,
    output logic                                     route_front_valid_s4,
    output port_t                                    route_front_port_s4,
    output vc_t                                      route_front_vc_s4,
    output logic                                     route_front_drop_s4,
    output reason_e                                  route_front_reason_s4,
    output adapt_side_t                              route_front_side_s4
);

  localparam int NUM_BANKS = 2;
  localparam int SHIFT_W = 5;
  localparam int HASH_W = 8;
  localparam int COUNT_W = 6;
  localparam int PRODUCT_W = HASH_W + COUNT_W;
  localparam int RANDOM_W = 24;
  localparam int DRAW_W = 16;
  localparam int DRAW_PRODUCT_W = DRAW_W + GROUP_COUNT_W;

  typedef enum logic [1:0] {
    HOP_GROUP_TABLE,
    HOP_INGROUP,
    HOP_TERMINAL
  } hop_kind_e;

  // Bit i set when any of bits 0 to i is set
  function automatic logic [NUM_PORTS-1:0] prefix_or(input logic [NUM_PORTS-1:0] vector);
    logic [NUM_PORTS-1:0] covered;
    covered = vector;
    for (int span = 1; span < NUM_PORTS; span = span * 2) begin
      covered = covered | (covered << span);
    end
    return covered;
  endfunction

  function automatic logic [NUM_PORTS-1:0] lowest_one(input logic [NUM_PORTS-1:0] vector);
    return vector & ~(prefix_or(vector) << 1);
  endfunction

  function automatic port_t one_hot_index(input logic [NUM_PORTS-1:0] one_hot);
    port_t index;
    index = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      index = index | (one_hot[i] ? port_t'(i) : '0);
    end
    return index;
  endfunction

  // Bit k of the result is bit (k + amount) mod NUM_PORTS of the ports
  function automatic logic [NUM_PORTS-1:0] rotate_down(input logic [NUM_PORTS-1:0] ports,
                                                       input port_t amount);
    return NUM_PORTS'({ports, ports} >> amount);
  endfunction

  function automatic logic [ADDR_W-1:0] field_mask(input logic [SHIFT_W-1:0] width);
    return ~({ADDR_W{1'b1}} << width);
  endfunction

  typedef struct packed {
    logic              valid;
    logic [CONG_W-1:0] load;
    port_t             index;
    logic              local_role;
    logic              global_role;
  } load_leaf_t;

  // Least loaded valid leaf, the lower index on a tie
  function automatic load_leaf_t least_loaded(input load_leaf_t [NUM_PORTS-1:0] leaves);
    load_leaf_t [NUM_PORTS-1:0] level;
    level = leaves;
    for (int stride = 1; stride < NUM_PORTS; stride = stride * 2) begin
      for (int i = 0; i + stride < NUM_PORTS; i = i + 2 * stride) begin
        if (!level[i].valid || (level[i+stride].valid && (level[i+stride].load < level[i].load)))
        begin
          level[i] = level[i+stride];
        end
      end
    end
    return level[0];
  endfunction

  // Configuration copies
  //
  // Every field the lookup uses except the active bank is taken from a
  // register, because the broadcast from the register block leaves too little
  // of the cycle for the field split and the candidate pick. The active bank
  // stays on the pins to keep the swap at its fixed cycle. Stage 3 reads the
  // port mask and roles from a second copy one cycle behind the first, so a
  // head meets the same value in both stages.
  typedef struct packed {
    logic [GROUP_FIELD_W-1:0]  group_id;
    logic [5:0]                router_id;
    logic [2:0]                terminal_width;
    logic [2:0]                router_width;
    logic [3:0]                group_width;
    logic                      adaptive_enable;
    logic [NUM_PORTS-1:0][1:0] port_role;
    logic [NUM_PORTS-1:0]      port_valid;
    logic [GROUP_COUNT_W-1:0]  group_count;
  } route_cfg_t;

  typedef struct packed {
    logic [NUM_PORTS-1:0][1:0] port_role;
    logic [NUM_PORTS-1:0]      port_valid;
  } port_cfg_t;

  route_cfg_t route_cfg_q;
  port_cfg_t  port_cfg_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_cfg_q <= '0;
    end else begin
      route_cfg_q.group_id        <= cfg_global.group_id;
      route_cfg_q.router_id       <= cfg_global.router_id;
      route_cfg_q.terminal_width  <= cfg_global.terminal_width;
      route_cfg_q.router_width    <= cfg_global.router_width;
      route_cfg_q.group_width     <= cfg_global.group_width;
      route_cfg_q.adaptive_enable <= cfg_global.adaptive_enable;
      route_cfg_q.port_role       <= cfg_global.port_role;
      route_cfg_q.port_valid      <= cfg_global.port_valid;
      route_cfg_q.group_count     <= cfg_global.group_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_cfg_s3 <= '0;
    end else begin
      port_cfg_s3.port_role  <= route_cfg_q.port_role;
      port_cfg_s3.port_valid <= route_cfg_q.port_valid;
    end
  end

  // Stage 2: fields, position, table reads
  /* verilator lint_off UNUSEDSIGNAL */  // length, service class and reserved bits do not route
  header_t                     header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   SHIFT_W-1:0] terminal_width;
  logic       [   SHIFT_W-1:0] router_width;
  logic       [   SHIFT_W-1:0] group_width;
  logic       [    ADDR_W-1:0] terminal_field;
  logic       [    ADDR_W-1:0] router_field;
  logic       [    ADDR_W-1:0] group_field;
  logic       [    ADDR_W-1:0] target_group;
  logic                        in_destination_group;
  logic                        in_intermediate_group;
  logic                        at_own_router;
  logic                        lookup_group_table;
  logic       [GT_INDEX_W-1:0] group_index;
  logic                        group_index_ok;
  port_role_e                  arrival_role;
  hop_kind_e                   hop_kind;

  assign header = front_route_header_s2;
  assign terminal_width = SHIFT_W'(route_cfg_q.terminal_width);
  assign router_width = SHIFT_W'(route_cfg_q.router_width);
  assign group_width = SHIFT_W'(route_cfg_q.group_width);

  // Field extraction
  assign terminal_field = header.dst & field_mask(terminal_width);
  assign router_field = (header.dst >> terminal_width) & field_mask(router_width);
  assign group_field = (header.dst >> (terminal_width + router_width)) & field_mask(group_width);

  // Position of the packet
  assign in_destination_group = (group_field == ADDR_W'(route_cfg_q.group_id));
  assign in_intermediate_group = !in_destination_group && header.nonminimal &&
      (header.inter_group == route_cfg_q.group_id);
  assign at_own_router = (router_field == ADDR_W'(route_cfg_q.router_id));

  // The target group differs from our own group exactly when we are not in
  // the destination group, so that alone selects the group table.
  assign target_group = (header.nonminimal && !in_intermediate_group && !in_destination_group) ?
      ADDR_W'(header.inter_group) : group_field;
  assign group_index = target_group[GT_INDEX_W-1:0];
  assign group_index_ok = ((target_group >> GT_INDEX_W) == '0);
  assign lookup_group_table = front_route_valid_s2 && !in_destination_group;

  always_comb begin
    if (!in_destination_group) begin
      hop_kind = HOP_GROUP_TABLE;
    end else if (!at_own_router) begin
      hop_kind = HOP_INGROUP;
    end else begin
      hop_kind = HOP_TERMINAL;
    end
  end

  assign arrival_role = port_role_e'(route_cfg_q.port_role[port_id]);

  // Group table banks, the active one read and the other written
  logic [     NUM_BANKS-1:0][TABLE_ENTRY_W-1:0] group_read_data;

  // Intermediate group draw, registered ahead of its table read
  logic [      RANDOM_W-1:0]                    random_value;
  logic [        DRAW_W-1:0]                    draw_random;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction that the shift drops
  logic [DRAW_PRODUCT_W-1:0]                    draw_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ GROUP_COUNT_W-1:0]                    draw_group_q;
  logic [        HASH_W-1:0]                    draw_link_random_q;
  logic                                         draw_read;

  klv_lfsr #(
      .WIDTH(RANDOM_W),
      .SEED (24'h872B41)
  ) u_draw_random (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(1'b1),
      .value  (random_value)
  );

  // Every input shares the sequence, so the port number moves each input's
  // draw to a different group in the same cycle.
  assign draw_random  = random_value[DRAW_W-1:0] ^ DRAW_W'({port_id, 2'b00, port_id});
  assign draw_product = DRAW_PRODUCT_W'(draw_random) * DRAW_PRODUCT_W'(route_cfg_q.group_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draw_group_q <= '0;
      draw_link_random_q <= '0;
    end else begin
      draw_group_q <= draw_product[DRAW_PRODUCT_W-1:DRAW_W];
      draw_link_random_q <= random_value[RANDOM_W-1-:HASH_W];
    end
  end

  assign draw_read = !lookup_group_table && ((draw_group_q >> GT_INDEX_W) == '0) &&
      (int'(draw_group_q) != int'(route_cfg_q.group_id));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_group_bank
    logic bank_active;
    logic bank_write;
    logic bank_read;
    logic [GT_INDEX_W-1:0] bank_addr;

    assign bank_active = (cfg_global.active_bank == 1'(bank));
    assign bank_write = table_write.valid && !table_write.ingroup && !bank_active;
    assign bank_read = (lookup_group_table || draw_read) && bank_active;
    assign bank_addr   = bank_write ? table_write.index :
        lookup_group_table ? group_index : draw_group_q[GT_INDEX_W-1:0];

    klv_ram_1rw #(
        .DEPTH(GROUP_TABLE_DEPTH),
        .WIDTH(TABLE_ENTRY_W)
    ) u_group_table (
        .clk         (clk),
        .enable      (bank_write || bank_read),
        .write_enable(bank_write),
        .addr        (bank_addr),
        .write_data  (table_write.data),
        .read_data   (group_read_data[bank])
    );
  end

  // In-group table banks in flops, entries reset to not valid
  ingroup_entry_t ingroup_table_q[NUM_BANKS][INGROUP_TABLE_DEPTH];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_ingroup_bank
    for (genvar entry = 0; entry < INGROUP_TABLE_DEPTH; entry++) begin : g_entry
      logic entry_write;

      assign entry_write = table_write.valid && table_write.ingroup &&
          (cfg_global.active_bank != 1'(bank)) && (table_write.index == GT_INDEX_W'(entry));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ingroup_table_q[bank][entry] <= '0;
        end else if (entry_write) begin
          ingroup_table_q[bank][entry] <= ingroup_entry_t'(table_write.data[INGROUP_ENTRY_W-1:0]);
        end
      end
    end
  end

  ingroup_entry_t ingroup_entry;
  logic           ingroup_index_ok;
  port_t          direct_port;
  logic           direct_port_ok;

  assign ingroup_entry = ingroup_table_q[cfg_global.active_bank][router_field[IG_INDEX_W-1:0]];
  assign ingroup_index_ok = ((router_field >> IG_INDEX_W) == '0);

  // Output named without the group table, checked in stage 3
  always_comb begin
    if (hop_kind == HOP_INGROUP) begin
      direct_port = ingroup_entry.port[PORT_W-1:0];
      direct_port_ok = ingroup_index_ok && ingroup_entry.valid &&
          (int'(ingroup_entry.port) < NUM_PORTS);
    end else begin
      direct_port = terminal_field[PORT_W-1:0];
      direct_port_ok = ((terminal_field >> PORT_W) == '0);
    end
  end

  // Held draw. A read without a head lookup returns its entry in the next
  // cycle, when no head is in stage 3 that needs the table.
  logic                                          draw_pending_q;
  logic                                          draw_pending_bank_q;
  logic         [GT_INDEX_W-1:0]                 draw_pending_group_q;
  logic         [    HASH_W-1:0]                 draw_pending_random_q;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved entry bits
  group_entry_t                                  draw_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          draw_entry_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction that the shift drops
  logic         [ PRODUCT_W-1:0]                 draw_link_product;
  /* verilator lint_on UNUSEDSIGNAL */
  port_t                                         draw_port;
  logic         [           1:0]                 held_valid_q;
  logic         [           1:0]                 held_bank_q;
  logic         [           1:0][GT_INDEX_W-1:0] held_group_q;
  port_t        [           1:0]                 held_port_q;
  logic                                          replace_q;
  logic                                          replace;
  logic                                          draw_distinct;
  logic                                          draw_store;
  logic         [           1:0]                 held_usable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draw_pending_q <= 1'b0;
      draw_pending_bank_q <= 1'b0;
      draw_pending_group_q <= '0;
      draw_pending_random_q <= '0;
    end else begin
      draw_pending_q <= draw_read;
      if (draw_read) begin
        draw_pending_bank_q   <= cfg_global.active_bank;
        draw_pending_group_q  <= draw_group_q[GT_INDEX_W-1:0];
        draw_pending_random_q <= draw_link_random_q;
      end
    end
  end

  assign draw_entry = group_entry_t'(group_read_data[draw_pending_bank_q]);
  assign draw_entry_ok = draw_entry.valid && (draw_entry.count != '0) &&
      (int'(draw_entry.count) <= NUM_PORTS) && (int'(draw_entry.base) < NUM_PORTS) &&
      (draw_pending_bank_q == cfg_global.active_bank);
  assign draw_link_product = PRODUCT_W'(draw_pending_random_q) * PRODUCT_W'(draw_entry.count);
  assign draw_port = draw_entry.base[PORT_W-1:0] + draw_link_product[HASH_W+:PORT_W];

  // Two held draws with distinct groups, an empty one filled first and
  // otherwise replaced in turn. A bank swap throws both away.
  assign replace = !held_valid_q[0] ? 1'b0 : (!held_valid_q[1] ? 1'b1 : replace_q);
  assign draw_distinct = !held_valid_q[!replace] || (held_group_q[!replace] != draw_pending_group_q);
  assign draw_store = draw_pending_q && draw_entry_ok && draw_distinct;

  for (genvar k = 0; k < 2; k++) begin : g_held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q[k] <= 1'b0;
        held_bank_q[k]  <= 1'b0;
        held_group_q[k] <= '0;
        held_port_q[k]  <= '0;
      end else if (draw_store && (replace == 1'(k))) begin
        held_valid_q[k] <= 1'b1;
        held_bank_q[k]  <= draw_pending_bank_q;
        held_group_q[k] <= draw_pending_group_q;
        held_port_q[k]  <= draw_port;
      end else if (held_bank_q[k] != cfg_global.active_bank) begin
        held_valid_q[k] <= 1'b0;
      end
    end

    assign held_usable[k] = held_valid_q[k] && (held_bank_q[k] == cfg_global.active_bank) &&
        (GROUP_COUNT_W'(held_group_q[k]) < route_cfg_q.group_count) &&
        (GROUP_FIELD_W'(held_group_q[k]) != route_cfg_q.group_id);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_q <= 1'b0;
    end else if (draw_store) begin
      replace_q <= !replace;
    end
  end

  // Stage 2 to 3 register
  //
  // The dead mask and the estimates are sampled here with the head. The
  // least-loaded pick over 64 ports fills most of stage 3 and must start
  // from flops, not from the unit's input budget. Its estimates are then one
  // cycle older than those of the UGAL compare, well inside the staleness
  // bound, and a link death reaches the pick one cycle later.
  logic                                           valid_s3;
  hop_kind_e                                      hop_kind_s3;
  logic                                           bank_s3;
  logic                                           group_index_ok_s3;
  port_t                                          direct_port_s3;
  logic                                           direct_port_ok_s3;
  logic       [       HASH_W-1:0]                 hash_s3;
  logic                                           intermediate_s3;
  port_role_e                                     arrival_role_s3;
  level_t                                         arrival_level_s3;
  logic                                           mclass_s3;
  logic                                           ordered_s3;
  logic                                           nonminimal_s3;
  logic                                           adaptive_s3;
  logic       [GROUP_FIELD_W-1:0]                 dest_group_s3;
  logic       [              1:0]                 held_valid_s3;
  logic       [              1:0][GT_INDEX_W-1:0] held_group_s3;
  port_t      [              1:0]                 held_port_s3;
  logic       [    NUM_PORTS-1:0]                 port_dead_s3;
  logic       [    NUM_PORTS-1:0][    CONG_W-1:0] cong_estimate_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= front_route_valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_kind_s3 <= HOP_GROUP_TABLE;
      bank_s3 <= 1'b0;
      group_index_ok_s3 <= 1'b0;
      direct_port_s3 <= '0;
      direct_port_ok_s3 <= 1'b0;
      hash_s3 <= '0;
      intermediate_s3 <= 1'b0;
      arrival_role_s3 <= ROLE_DISABLED;
      arrival_level_s3 <= '0;
      mclass_s3 <= 1'b0;
      ordered_s3 <= 1'b0;
      nonminimal_s3 <= 1'b0;
      adaptive_s3 <= 1'b0;
      dest_group_s3 <= '0;
      held_valid_s3 <= '0;
      held_group_s3 <= '0;
      held_port_s3 <= '0;
      port_dead_s3 <= '0;
      cong_estimate_s3 <= '0;
    end else if (front_route_valid_s2) begin
      hop_kind_s3 <= hop_kind;
      bank_s3 <= cfg_global.active_bank;
      group_index_ok_s3 <= group_index_ok;
      direct_port_s3 <= direct_port;
      direct_port_ok_s3 <= direct_port_ok;
      hash_s3 <= flow_hash(header.src, header.dst);
      intermediate_s3 <= in_intermediate_group;
      arrival_role_s3 <= arrival_role;
      arrival_level_s3 <= vc_level(front_route_vc_s2);
      mclass_s3 <= header.mclass;
      ordered_s3 <= header.ordered;
      nonminimal_s3 <= header.nonminimal;
      adaptive_s3 <= route_cfg_q.adaptive_enable;
      dest_group_s3 <= group_field[GROUP_FIELD_W-1:0];
      held_valid_s3 <= held_usable;
      held_group_s3 <= held_group_q;
      held_port_s3 <= held_port_q;
      port_dead_s3 <= port_dead;
      cong_estimate_s3 <= cong_estimate;
    end
  end

  // Stage 3: candidate pick, roles, level
  logic [NUM_PORTS-1:0] port_is_local;
  logic [NUM_PORTS-1:0] port_is_global;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_role
    assign port_is_local[port]  = (port_role_e'(port_cfg_s3.port_role[port]) == ROLE_LOCAL);
    assign port_is_global[port] = (port_role_e'(port_cfg_s3.port_role[port]) == ROLE_GLOBAL);
  end

  // Group table entry checks
  /* verilator lint_off UNUSEDSIGNAL */  // reserved entry bits
  group_entry_t               entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [COUNT_W-1:0] entry_count;
  port_t                      entry_base;
  logic                       entry_ok;

  assign entry = group_entry_t'(group_read_data[bank_s3]);
  assign entry_count = entry.count;
  assign entry_base = entry.base[PORT_W-1:0];
  assign entry_ok = group_index_ok_s3 && entry.valid && (entry_count != '0) &&
      (int'(entry_count) <= NUM_PORTS) && (int'(entry.base) < NUM_PORTS);

  // Flow hash scaled to the count
  /* verilator lint_off UNUSEDSIGNAL */  // the low byte is the fraction that the shift drops
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  COUNT_W-1:0] start_offset;

  assign product = PRODUCT_W'(hash_s3) * PRODUCT_W'(entry_count);
  assign start_offset = product[PRODUCT_W-1:HASH_W];

  // Next live candidate at or above the start offset, wrapping within count.
  // Offsets are bit positions of the rotated mask, so the wrap is a second
  // priority pick over the whole window.
  logic  [NUM_PORTS-1:0] port_live;
  logic  [NUM_PORTS-1:0] window;
  logic  [NUM_PORTS-1:0] at_or_above_start;
  logic  [NUM_PORTS-1:0] live;
  logic  [NUM_PORTS-1:0] live_from_start;
  logic  [NUM_PORTS-1:0] pick;
  logic                  any_live;
  logic                  hashed_dead;
  port_t                 pick_offset;
  port_t                 hash_port;
  port_t                 group_port;
  logic                  pick_local;
  logic                  pick_global;

  assign port_live = port_cfg_s3.port_valid & ~port_dead_s3;
  assign window = (int'(entry_count) >= NUM_PORTS) ? '1 : ~({NUM_PORTS{1'b1}} << entry_count);
  assign at_or_above_start = {NUM_PORTS{1'b1}} << start_offset;
  assign live = rotate_down(port_live, entry_base) & window;
  assign live_from_start = live & at_or_above_start;
  assign pick = (|live_from_start) ? lowest_one(live_from_start) : lowest_one(live);
  assign any_live = |live;
  assign hashed_dead = (int'(start_offset) < NUM_PORTS) && rotate_down(
      port_dead_s3, entry_base
  ) [start_offset[PORT_W-1:0]];
  assign pick_offset = one_hot_index(pick);
  assign hash_port = entry_base + pick_offset;

  // Least loaded live candidate, found over the unrotated port numbers
  load_leaf_t [NUM_PORTS-1:0] load_leaves;
  /* verilator lint_off UNUSEDSIGNAL */  // an empty set is caught by any_live
  load_leaf_t                 least;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       use_least;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_leaf
    port_t distance;

    assign distance = port_t'(port) - entry_base;
    assign load_leaves[port] = '{
            valid:
            port_live[port]
            && (
            (int'(entry_count) >= NUM_PORTS) || (COUNT_W'(distance) < entry_count)
            ),
            load: cong_estimate_s3[port],
            index: port_t'(port),
            local_role: port_is_local[port],
            global_role: port_is_global[port]
        };
  end

  assign least = least_loaded(load_leaves);
  assign use_least = adaptive_s3 && !ordered_s3;
  // Roles travel with the leaves, so no 64-way select follows the tree
  assign group_port = use_least ? least.index : hash_port;
  assign pick_local = use_least ? least.local_role : |(pick & rotate_down(
      port_is_local, entry_base
  ));
  assign pick_global = use_least ? least.global_role : |(pick & rotate_down(
      port_is_global, entry_base
  ));

  // In-group and terminal outputs
  port_role_e direct_role;
  logic       direct_live;

  assign direct_role = port_role_e'(port_cfg_s3.port_role[direct_port_s3]);
  assign direct_live = port_live[direct_port_s3];

  // Roles and level
  logic   ordered_dead;
  logic   unroutable;
  logic   level_error;
  level_t out_level;
  port_t  out_port;

  always_comb begin
    unroutable = (arrival_role_s3 == ROLE_DISABLED);
    ordered_dead = 1'b0;
    level_error = 1'b0;
    out_level = arrival_level_s3;
    out_port = direct_port_s3;

    case (hop_kind_s3)
      HOP_GROUP_TABLE: begin
        out_port = group_port;
        if (!entry_ok || !any_live || !(pick_local || pick_global)) begin
          unroutable = 1'b1;
        end
        ordered_dead = ordered_s3 && entry_ok && hashed_dead;
        if (intermediate_s3) begin
          out_level = level_t'(2);
        end else if (pick_global) begin
          out_level = level_t'(1);
        end else if (arrival_role_s3 == ROLE_TERMINAL) begin
          out_level = level_t'(0);
        end else begin
          // A second local hop in the source group needs a progressive switch
          level_error = 1'b1;
        end
      end
      HOP_INGROUP: begin
        if (!direct_port_ok_s3 || !direct_live || (direct_role != ROLE_LOCAL)) begin
          unroutable = 1'b1;
        end
        out_level = (arrival_role_s3 == ROLE_TERMINAL) ? level_t'(0) : level_t'(3);
      end
      default: begin
        if (!direct_port_ok_s3 || !direct_live || (direct_role != ROLE_TERMINAL)) begin
          unroutable = 1'b1;
        end
      end
    endcase

    out_level = level_clamp(out_level);
    if (out_level < arrival_level_s3) begin
      level_error = 1'b1;
    end
  end

  // Non-minimal candidate and the kind of decision the head will take
  logic        drop;
  reason_e     drop_reason;
  logic        candidate_usable;
  adapt_kind_e adapt_kind;

  assign drop = ordered_dead || unroutable || level_error;

  always_comb begin
    if (ordered_dead && (arrival_role_s3 != ROLE_DISABLED)) begin
      drop_reason = REASON_ORDERED_DEAD;
    end else if (unroutable) begin
      drop_reason = REASON_UNROUTABLE;
    end else begin
      drop_reason = REASON_ROUTE_ERROR;
    end
  end

  // The first held draw whose group is not the destination
  logic                   pick_second;
  logic  [GT_INDEX_W-1:0] candidate_group;
  port_t                  candidate_port;

  assign pick_second = !(held_valid_s3[0] && (GROUP_FIELD_W'(held_group_s3[0]) != dest_group_s3));
  assign candidate_group = pick_second ? held_group_s3[1] : held_group_s3[0];
  assign candidate_port = pick_second ? held_port_s3[1] : held_port_s3[0];
  assign candidate_usable = held_valid_s3[pick_second] &&
      (GROUP_FIELD_W'(candidate_group) != dest_group_s3) && port_live[candidate_port] &&
      (port_is_local[candidate_port] || port_is_global[candidate_port]);

  always_comb begin
    adapt_kind = ADAPT_NONE;
    if (adaptive_s3 && !ordered_s3 && !nonminimal_s3 && (hop_kind_s3 == HOP_GROUP_TABLE) &&
        !drop && candidate_usable) begin
      if (arrival_role_s3 == ROLE_TERMINAL) begin
        adapt_kind = ADAPT_SOURCE;
      end else if ((arrival_role_s3 == ROLE_LOCAL) && (arrival_level_s3 == '0)) begin
        adapt_kind = ADAPT_PROGRESSIVE;
      end
    end
  end

  // Result register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_front_valid_s4 <= 1'b0;
    end else begin
      route_front_valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_front_port_s4 <= '0;
      route_front_vc_s4 <= '0;
      route_front_drop_s4 <= 1'b0;
      route_front_reason_s4 <= REASON_UNROUTABLE;
      route_front_side_s4 <= '0;
    end else if (valid_s3) begin
      route_front_port_s4 <= out_port;
      route_front_vc_s4 <= vc_encode(mclass_s3, out_level);
      route_front_drop_s4 <= drop;
      route_front_reason_s4 <= drop_reason;
      route_front_side_s4 <= '{
          kind: adapt_kind,
          min_port: out_port,
          min_global: (hop_kind_s3 == HOP_GROUP_TABLE) && pick_global,
          nm_port: candidate_port,
          nm_global: port_is_global[candidate_port],
          inter_group: GROUP_FIELD_W'(candidate_group)
      };
    end
  end

endmodule
