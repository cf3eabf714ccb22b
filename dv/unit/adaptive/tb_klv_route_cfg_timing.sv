// Unit testbench: routing register and bank swap changes against heads in the cycles around them
module tb_klv_route_cfg_timing;
  import klv_pkg::*;

  localparam port_t ARRIVAL_PORT = port_t'(0);
  localparam int OWN_ROUTER = 2;
  localparam int GROUPS = 16;
  localparam int FIRST_LOCAL = 16;
  localparam int FIRST_GLOBAL = 32;
  localparam int TW = 6;
  localparam int RW = 4;
  localparam int SETTLE_CYCLES = 40;
  localparam int SEED = 7301;

  // Group 0 is our own. Group g leaves on global ports 32 + 2g and 33 + 2g
  // in both banks, except that bank 0 sends group 6 to local port 30.
  localparam int SWAP_GROUP = 6;
  localparam int SWAP_PORT = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                                      rx_valid;
  logic                                      rx_head;
  logic                                      rx_tail;
  logic                                      rx_poison;
  vc_t                                       rx_vc;
  logic         [   FLIT_W-1:0]              rx_data;
  logic         [  NUM_VCS-1:0]              rx_credit;
  cfg_global_t                               cfg_global;
  cfg_port_t                                 cfg_port;
  table_write_t                              table_write;
  in_event_t                                 input_event;
  logic         [NUM_PORTS-1:0][ CONG_W-1:0] cong_estimate;
  logic                                      rowbus_valid;
  int_flit_t                                 rowbus_flit;
  logic         [TILE_COLS-1:0][NUM_VCS-1:0] rowbuf_credit;

  klv_input_port u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_id             (ARRIVAL_PORT),
      .link_up             (1'b1),
      .fault_input_end     (1'b0),
      .fault_input_flush   (1'b0),
      .input_busy          (),
      .input_quiet         (),
      .input_flush         (),
      .rx_valid            (rx_valid),
      .rx_head             (rx_head),
      .rx_tail             (rx_tail),
      .rx_poison           (rx_poison),
      .rx_vc               (rx_vc),
      .rx_data             (rx_data),
      .rx_credit           (rx_credit),
      .cfg_global          (cfg_global),
      .cfg_port            (cfg_port),
      .table_write         (table_write),
      .input_event         (input_event),
      .age_clock           ('0),
      .port_dead           ('0),
      .cong_estimate       (cong_estimate),
      .nonminimal_event    (),
      .input_rowbus_valid  (rowbus_valid),
      .input_rowbus_flit   (rowbus_flit),
      .input_rowbus_stamp  (),
      .rowbus_lift         (),
      .rowbuf_input_credit (rowbuf_credit),
      .rowbuf_input_blocked('0)
  );

  // Row buffers return every flit at once
  int credits[NUM_VCS];
  int drops[NUM_REASONS];

  always_ff @(posedge clk) begin
    for (int column = 0; column < TILE_COLS; column++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        rowbuf_credit[column][vc] <= rowbus_valid &&
            (int'(rowbus_flit.out_port) % TILE_COLS == column) && (int'(rowbus_flit.vc) == vc);
      end
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (rx_credit[vc]) credits[vc]++;
    end
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      if (rst_n && input_event.reason[reason]) drops[reason]++;
    end
  end

  // Heads seen on the row bus
  typedef struct {
    int port;
    int level;
    bit nonminimal;
    int inter_group;
  } seen_t;

  seen_t seen[int];

  always @(posedge clk) begin
    if (rst_n && rowbus_valid && rowbus_flit.head) begin
      header_t header;
      header = flit_header(rowbus_flit.data);
      seen[int'(rowbus_flit.data[159:128])] = '{
          port: int'(rowbus_flit.out_port),
          level: int'(vc_level(rowbus_flit.out_vc)),
          nonminimal: header.nonminimal,
          inter_group: int'(header.inter_group)
      };
    end
  end

  function automatic int address(int group, int router, int terminal);
    return (group << (TW + RW)) | (router << TW) | terminal;
  endfunction

  // XOR of the five bytes of {src, dst}
  function automatic int hash_of(int src, int dst);
    logic [39:0] key;
    int result;
    key = {ADDR_W'(src), ADDR_W'(dst)};
    result = 0;
    for (int b = 0; b < 5; b++) result ^= int'(key[8*b+:8]);
    return result;
  endfunction

  // Cases. Each changes one routing register (or the bank) so that the
  // head's route differs between the old and the new value.
  typedef enum int {
    CASE_ROUTER_ID,
    CASE_ROUTER_GROUP,
    CASE_FIELD_WIDTHS,
    CASE_GROUP_COUNT,
    CASE_VALID_HASH,
    CASE_VALID_LEAST,
    CASE_VALID_CANDIDATE,
    CASE_ROLE_PICK,
    CASE_ROLE_INGROUP,
    CASE_ROLE_ARRIVAL,
    CASE_ROLE_BAD_VC,
    CASE_ROLE_CANDIDATE_WEIGHT,
    CASE_ROLE_MINIMAL_WEIGHT,
    CASE_ADAPTIVE_UGAL,
    CASE_ADAPTIVE_LEAST,
    CASE_BANK_SWAP,
    NUM_CASES
  } case_e;

  typedef enum int {
    OUT_PORT,
    OUT_DROP,
    OUT_NONMINIMAL
  } outcome_kind_e;

  typedef struct {
    outcome_kind_e kind;
    int port;
    int level;
    reason_e reason;
  } outcome_t;

  typedef struct {
    int dst;
    outcome_t old_route;
    outcome_t new_route;
    int first_new;
  } case_t;

  function automatic outcome_t route_to(int port, int level);
    return '{kind: OUT_PORT, port: port, level: level, reason: REASON_UNROUTABLE};
  endfunction

  localparam outcome_t UNROUTABLE = '{
      kind: OUT_DROP,
      port: 0,
      level: 0,
      reason: REASON_UNROUTABLE
  };
  localparam outcome_t BAD_VC = '{kind: OUT_DROP, port: 0, level: 0, reason: REASON_BAD_VC};
  localparam outcome_t NONMINIMAL = '{
      kind: OUT_NONMINIMAL,
      port: 0,
      level: 1,
      reason: REASON_UNROUTABLE
  };

  // The routing registers take effect for heads from cycle P on, the bank
  // from cycle P - 1 on
  function automatic case_t case_of(case_e which);
    case (which)
      CASE_ROUTER_ID: return '{address(0, 7, 5), route_to(FIRST_LOCAL + 7, 0), route_to(5, 0), 0};
      CASE_ROUTER_GROUP: return '{address(1, 0, 0), NONMINIMAL, route_to(34, 1), 0};
      CASE_FIELD_WIDTHS: return '{address(0, OWN_ROUTER, 13), route_to(13, 0), route_to(20, 0), 0};
      CASE_GROUP_COUNT: return '{address(1, 0, 0), NONMINIMAL, route_to(34, 1), 0};
      CASE_VALID_HASH: return '{address(4, 0, 0), route_to(40, 1), route_to(41, 1), 0};
      CASE_VALID_LEAST: return '{address(4, 0, 0), route_to(40, 1), route_to(41, 1), 0};
      CASE_VALID_CANDIDATE: return '{address(1, 0, 0), NONMINIMAL, route_to(34, 1), 0};
      CASE_ROLE_PICK: return '{address(4, 0, 0), route_to(40, 1), UNROUTABLE, 0};
      CASE_ROLE_INGROUP: return '{address(0, 5, 0), route_to(21, 0), UNROUTABLE, 0};
      CASE_ROLE_ARRIVAL: return '{address(0, 5, 0), route_to(21, 0), route_to(21, 3), 0};
      CASE_ROLE_BAD_VC: return '{address(0, 5, 0), route_to(21, 0), BAD_VC, 0};
      CASE_ROLE_CANDIDATE_WEIGHT: return '{address(1, 0, 0), NONMINIMAL, route_to(34, 1), 0};
      CASE_ROLE_MINIMAL_WEIGHT: return '{address(1, 0, 0), route_to(34, 1), NONMINIMAL, 0};
      CASE_ADAPTIVE_UGAL: return '{address(1, 0, 0), route_to(34, 1), NONMINIMAL, 0};
      CASE_ADAPTIVE_LEAST: return '{address(4, 0, 0), route_to(40, 1), route_to(41, 1), 0};
      default: return '{address(SWAP_GROUP, 0, 0), route_to(44, 1), route_to(SWAP_PORT, 0), -1};
    endcase
  endfunction

  function automatic cfg_global_t base_config();
    cfg_global_t cfg;
    cfg = '0;
    cfg.group_id = '0;
    cfg.router_id = 6'(OWN_ROUTER);
    cfg.terminal_width = 3'(TW);
    cfg.router_width = 3'(RW);
    cfg.group_width = 4'(10);
    cfg.active_bank = 1'b1;
    cfg.port_valid = '1;
    cfg.group_count = GROUP_COUNT_W'(GROUPS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p >= FIRST_GLOBAL) cfg.port_role[p] = 2'(ROLE_GLOBAL);
      else if (p >= FIRST_LOCAL) cfg.port_role[p] = 2'(ROLE_LOCAL);
      else cfg.port_role[p] = 2'(ROLE_TERMINAL);
    end
    return cfg;
  endfunction

  // Configuration and estimates before the change
  task automatic set_before(input case_e which);
    cfg_global = base_config();
    cong_estimate = '0;
    case (which)
      CASE_ROUTER_GROUP: begin
        // Three groups leave the held draws at groups 1 and 2, and only 2
        // is a candidate for group 1. Group 2 then becomes our own.
        cfg_global.adaptive_enable = 1'b1;
        cfg_global.group_count = GROUP_COUNT_W'(3);
        cong_estimate[34] = CONG_W'(40);
        cong_estimate[35] = CONG_W'(40);
      end
      CASE_GROUP_COUNT, CASE_VALID_CANDIDATE, CASE_ADAPTIVE_UGAL: begin
        cfg_global.adaptive_enable = (which != CASE_ADAPTIVE_UGAL);
        cong_estimate[34] = CONG_W'(40);
        cong_estimate[35] = CONG_W'(40);
      end
      CASE_VALID_LEAST, CASE_ADAPTIVE_LEAST: begin
        cfg_global.adaptive_enable = (which == CASE_VALID_LEAST);
        cfg_global.ugal_bias = '1;
        cong_estimate[40] = CONG_W'((which == CASE_VALID_LEAST) ? 5 : 20);
        cong_estimate[41] = CONG_W'((which == CASE_VALID_LEAST) ? 20 : 5);
      end
      CASE_ROLE_CANDIDATE_WEIGHT: begin
        // 2 * 23 against 4 * 10 with global candidates, 5 * 10 with local ones
        cfg_global.adaptive_enable = 1'b1;
        for (int p = 36; p < NUM_PORTS; p++) cong_estimate[p] = CONG_W'(10);
        cong_estimate[34] = CONG_W'(23);
        cong_estimate[35] = CONG_W'(23);
      end
      CASE_ROLE_MINIMAL_WEIGHT: begin
        // 2 * 20 against the bias of 50 with a global minimal port, 3 * 20 with a local one
        cfg_global.adaptive_enable = 1'b1;
        cfg_global.ugal_bias = BIAS_W'(50);
        cong_estimate[34] = CONG_W'(20);
        cong_estimate[35] = CONG_W'(20);
      end
      default: ;
    endcase
  endtask

  task automatic set_after(input case_e which);
    case (which)
      CASE_ROUTER_ID: cfg_global.router_id = 6'd7;
      CASE_ROUTER_GROUP: cfg_global.group_id = GROUP_FIELD_W'(2);
      CASE_FIELD_WIDTHS: cfg_global.terminal_width = 3'd5;
      CASE_GROUP_COUNT: cfg_global.group_count = GROUP_COUNT_W'(2);
      CASE_VALID_HASH, CASE_VALID_LEAST: cfg_global.port_valid[40] = 1'b0;
      CASE_VALID_CANDIDATE: for (int p = 36; p < NUM_PORTS; p++) cfg_global.port_valid[p] = 1'b0;
      CASE_ROLE_PICK: cfg_global.port_role[40] = 2'(ROLE_TERMINAL);
      CASE_ROLE_INGROUP: cfg_global.port_role[21] = 2'(ROLE_TERMINAL);
      CASE_ROLE_ARRIVAL: cfg_global.port_role[ARRIVAL_PORT] = 2'(ROLE_LOCAL);
      CASE_ROLE_BAD_VC: cfg_global.port_role[ARRIVAL_PORT] = 2'(ROLE_GLOBAL);
      CASE_ROLE_CANDIDATE_WEIGHT: begin
        for (int p = 36; p < NUM_PORTS; p++) cfg_global.port_role[p] = 2'(ROLE_LOCAL);
      end
      CASE_ROLE_MINIMAL_WEIGHT: begin
        cfg_global.port_role[34] = 2'(ROLE_LOCAL);
        cfg_global.port_role[35] = 2'(ROLE_LOCAL);
      end
      CASE_ADAPTIVE_UGAL, CASE_ADAPTIVE_LEAST: cfg_global.adaptive_enable = 1'b1;
      default: cfg_global.active_bank = 1'b0;
    endcase
  endtask

  // A non-minimal head goes through a drawn group other than ours and its
  // destination, on one of that group's two global ports
  function automatic bit route_as_expected(input outcome_t expected, input int id,
                                           input int dst_group);
    if (expected.kind == OUT_DROP) return !seen.exists(id);
    if (!seen.exists(id)) return 0;
    if (expected.kind == OUT_PORT) begin
      return !seen[id].nonminimal && (seen[id].port == expected.port) &&
          (seen[id].level == expected.level);
    end
    return seen[id].nonminimal && (seen[id].inter_group != 0) &&
        (seen[id].inter_group != dst_group) && (seen[id].inter_group < GROUPS) &&
        (seen[id].port / 2 == 16 + seen[id].inter_group) && (seen[id].level == 1);
  endfunction

  function automatic string describe(input outcome_t outcome);
    case (outcome.kind)
      OUT_DROP: return "dropped";
      OUT_NONMINIMAL: return "non-minimal";
      default: return $sformatf("port %0d level %0d", outcome.port, outcome.level);
    endcase
  endfunction

  function automatic string describe_seen(input int id);
    if (!seen.exists(id)) return "not on the row bus";
    return $sformatf(
        "port %0d level %0d%s",
        seen[id].port,
        seen[id].level,
        seen[id].nonminimal ? $sformatf(
            " non-minimal via %0d", seen[id].inter_group
        ) : ""
    );
  endfunction

  function automatic string cycle_name(input int offset);
    if (offset == 0) return "P";
    return $sformatf("P%s%0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
  endfunction

  int errors = 0;
  int trials = 0;
  int next_id = 1;

  // One head on rx in cycle P + offset, the change in cycle P. Every signal
  // is driven at the falling edge, so the rising edge that ends a cycle
  // samples the head and the configuration of that cycle.
  task automatic trial(input case_e which, input int offset);
    case_t info;
    header_t header;
    int id;
    int drops_before[NUM_REASONS];
    outcome_t expected;

    info = case_of(which);
    id   = next_id++;
    set_before(which);
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (credits[0] == 0) begin
      errors++;
      $display("FAIL %s: no credit on VC 0 for the head in %s", which.name(), cycle_name(offset));
      return;
    end

    header = '0;
    header.dst = ADDR_W'(info.dst);
    header.src = ADDR_W'(address(0, OWN_ROUTER, id % 16) ^ (id << 4));
    // Offset 0 of a two-link entry by the hash
    if (hash_of(int'(header.src), info.dst) >= 128) header.src[3] = !header.src[3];
    header.length = LEN_W'(1);
    drops_before  = drops;

    for (int cycle = -2; cycle <= 1; cycle++) begin
      if (cycle == 0) set_after(which);
      rx_valid = (cycle == offset);
      rx_head = 1'b1;
      rx_tail = 1'b1;
      rx_vc = '0;
      rx_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      rx_data[159:128] = 32'(id);
      rx_data[HEADER_W-1:0] = header;
      @(negedge clk);
    end
    rx_valid = 1'b0;
    credits[0]--;
    repeat (20) @(negedge clk);

    trials++;
    expected = (offset >= info.first_new) ? info.new_route : info.old_route;
    if (!route_as_expected(expected, id, info.dst >> (TW + RW))) begin
      errors++;
      $display("FAIL %s: head in %s %s, expected %s (%s value)", which.name(), cycle_name(offset),
               describe_seen(id), describe(expected), (offset >= info.first_new) ? "new" : "old");
    end
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      int counted;
      counted = drops[reason] - drops_before[reason];
      if (counted != int'((expected.kind == OUT_DROP) && (expected.reason == reason))) begin
        errors++;
        $display("FAIL %s: head in %s counted %0d events of reason %0d", which.name(), cycle_name(
                 offset), counted, reason);
      end
    end
  endtask

  task automatic table_entry(input int index, input bit ingroup, input logic [15:0] data);
    @(negedge clk);
    table_write = '{valid: 1'b1, ingroup: ingroup, index: GT_INDEX_W'(index), data: data};
    @(negedge clk);
    table_write = '0;
  endtask

  // Both banks, written through the inactive one
  task automatic write_tables();
    for (int bank = 1; bank >= 0; bank--) begin
      cfg_global.active_bank = !1'(bank);
      repeat (2) @(negedge clk);
      for (int g = 0; g < GROUPS; g++) begin
        if (bank == 0 && g == SWAP_GROUP) table_entry(g, 1'b0, {1'b1, 3'b0, 6'd1, 6'(SWAP_PORT)});
        else table_entry(g, 1'b0, {1'(g != 0), 3'b0, 6'd2, 6'(FIRST_GLOBAL + 2 * g)});
      end
      for (int r = 0; r < 16; r++) table_entry(r, 1'b1, 16'({1'b1, 6'(FIRST_LOCAL + r)}));
    end
  endtask

  initial begin
    void'($urandom(SEED));
    rx_valid = 1'b0;
    rx_head = 1'b0;
    rx_tail = 1'b0;
    rx_poison = 1'b0;
    rx_vc = '0;
    rx_data = '0;
    table_write = '0;
    cong_estimate = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) credits[vc] = 0;
    for (int reason = 0; reason < NUM_REASONS; reason++) drops[reason] = 0;
    cfg_global = base_config();
    cfg_global.active_bank = 1'b0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      cfg_port.allotment[vc] = ALLOT_W'(16);
      cfg_port.reservation[vc] = ALLOT_W'(2);
      cfg_port.ds_allotment[vc] = ALLOT_W'(16);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    write_tables();

    for (int which = 0; which < NUM_CASES; which++) begin
      for (int offset = -2; offset <= 1; offset++) trial(case_e'(which), offset);
    end

    $display("route configuration timing: %0d trials, %0d errors", trials, errors);
    if (errors == 0) $display("PASS tb_klv_route_cfg_timing");
    else $display("FAIL tb_klv_route_cfg_timing: %0d errors", errors);
    $finish;
  end

endmodule
