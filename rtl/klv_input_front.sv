// Input front of one port
//
// We register the link, check framing and length per VC, and send every head
// that passes to the route unit. Each flit then waits in a two-stage delay
// line to meet its head's route before it is written to the input buffer or
// dropped, and a packet that loses its end after its head was written is
// closed with a truncation request. Credits come from klv_input_front_credit.
module klv_input_front
  import klv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  port_t                     port_id,
    input  logic                      link_up,
    input  logic                      fault_input_end,
    input  logic                      fault_input_flush,
    input  logic                      rx_valid,
    input  logic                      rx_head,
    input  logic                      rx_tail,
    input  logic                      rx_poison,
    input  vc_t                       rx_vc,
    input  logic        [ FLIT_W-1:0] rx_data,
    output logic        [NUM_VCS-1:0] rx_credit,
    /* verilator lint_off UNUSEDSIGNAL */  // routing fields belong to the route unit
    input  cfg_global_t               cfg_global,
    input  cfg_port_t                 cfg_port,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      front_route_valid_s2,
    output header_t                   front_route_header_s2,
    output vc_t                       front_route_vc_s2,
    input  logic                      route_front_valid_s4,
    input  port_t                     route_front_port_s4,
    input  vc_t                       route_front_vc_s4,
    input  logic                      route_front_drop_s4,
    input  reason_e                   route_front_reason_s4,
    output logic                      front_buffer_valid,
    output int_flit_t                 front_buffer_flit,
    output logic                      front_buffer_trunc_valid,
    output vc_t                       front_buffer_trunc_vc,
    input  logic        [NUM_VCS-1:0] buffer_front_release,
    output in_event_t                 front_event
);

  typedef enum logic [1:0] {
    PACKET_IDLE,
    PACKET_OPEN,
    PACKET_DISCARD
  } packet_state_e;

  // A flit, a truncation or both, on the way from stage 2 to the buffer write
  typedef struct packed {
    logic    forward;
    logic    truncate;
    logic    head_in_packet;
    logic    head;
    logic    tail;
    logic    poison;
    vc_t     vc;
    sclass_t sclass;
    logic    short_packet;
    logic    long_packet;
    logic    poison_in;
  } slot_t;

  // Buffer write fields other than the data
  typedef struct packed {
    logic    head;
    logic    tail;
    logic    poison;
    vc_t     vc;
    vc_t     out_vc;
    port_t   out_port;
    sclass_t sclass;
  } flit_control_t;

  // Link input register
  logic              link_take;
  logic              link_up_s2;
  logic              link_valid_s2;
  logic              link_head_s2;
  logic              link_tail_s2;
  logic              link_poison_s2;
  vc_t               link_vc_s2;
  logic [FLIT_W-1:0] link_data_s2;

  assign link_take = rx_valid && link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_s2 <= 1'b0;
      link_valid_s2 <= 1'b0;
    end else begin
      link_up_s2 <= link_up;
      link_valid_s2 <= link_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_head_s2 <= 1'b0;
      link_tail_s2 <= 1'b0;
      link_poison_s2 <= 1'b0;
      link_vc_s2 <= '0;
    end else if (link_take) begin
      link_head_s2 <= rx_head;
      link_tail_s2 <= rx_tail;
      link_poison_s2 <= rx_poison;
      link_vc_s2 <= rx_vc;
    end
  end

  always_ff @(posedge clk) begin
    if (link_take) begin
      link_data_s2 <= rx_data;
    end
  end

  // Packet state of the flit's VC
  packet_state_e [NUM_VCS-1:0]            packet_state_q;
  logic          [NUM_VCS-1:0][LEN_W-1:0] flit_count_q;
  logic          [NUM_VCS-1:0][LEN_W-1:0] length_q;
  logic          [NUM_VCS-1:0]            credit_outstanding;

  header_t                                link_header;
  packet_state_e                          vc_state;
  logic          [  LEN_W-1:0]            vc_count;
  logic          [  LEN_W-1:0]            vc_length;
  logic                                   has_credit;

  assign link_header = flit_header(link_data_s2);
  assign vc_state = packet_state_q[link_vc_s2];
  assign vc_count = flit_count_q[link_vc_s2];
  assign vc_length = length_q[link_vc_s2];
  assign has_credit = credit_outstanding[link_vc_s2];

  // Head checks
  port_role_e arrival_role_q;
  level_t     arrival_level;
  logic       length_bad;
  logic       vc_bad;
  logic       class_bad;

  // Our own role comes from a register, as in the route unit, to keep the
  // configuration broadcast off the drop and credit return path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_role_q <= ROLE_DISABLED;
    end else begin
      arrival_role_q <= port_role_e'(cfg_global.port_role[port_id]);
    end
  end

  assign arrival_level = vc_level(link_vc_s2);
  assign length_bad = (link_header.length == '0) || (int'(link_header.length) > MAX_PKT_LEN);
  assign class_bad = (link_header.mclass != vc_mclass(link_vc_s2));

  // A disabled arrival port is the route unit's to reject, as unroutable
  always_comb begin
    case (arrival_role_q)
      ROLE_TERMINAL: vc_bad = (arrival_level != '0);
      ROLE_GLOBAL:
      vc_bad = (arrival_level != level_clamp(level_t'(1))) &&
          (arrival_level != level_clamp(level_t'(2)));
      default: vc_bad = 1'b0;
    endcase
  end

  // Flit classification, in the order of the reason table
  logic                      no_credit;
  logic                      taken;
  logic                      head_taken;
  logic                      body_taken;
  logic                      head_in_packet;
  logic                      orphan;
  logic                      open_body;
  logic                      head_bad;
  logic                      head_good;
  logic                      forward;
  logic                      drop_taken;
  logic                      truncate;
  logic          [LEN_W-1:0] count_next;
  logic          [LEN_W-1:0] length_next;
  logic                      short_packet;
  logic                      long_packet;
  logic                      poison_in;
  packet_state_e             state_next;

  assign no_credit = link_valid_s2 && !has_credit;
  assign taken = link_valid_s2 && has_credit;
  assign head_taken = taken && link_head_s2;
  assign body_taken = taken && !link_head_s2;
  assign head_in_packet = head_taken && (vc_state == PACKET_OPEN);
  assign orphan = body_taken && (vc_state == PACKET_IDLE);
  assign open_body = body_taken && (vc_state == PACKET_OPEN);
  assign head_bad = head_taken && (length_bad || vc_bad || class_bad);
  assign head_good = head_taken && !head_bad;
  assign forward = head_good || open_body;
  assign drop_taken = taken && !forward;
  assign truncate = (no_credit && (vc_state == PACKET_OPEN)) || head_in_packet;

  // Length against the header
  assign count_next = head_good ? LEN_W'(1) : vc_count + LEN_W'(1);
  assign length_next = head_good ? link_header.length : vc_length;
  assign short_packet = forward && link_tail_s2 && (count_next < length_next);
  assign long_packet = forward && !link_tail_s2 && (count_next == length_next);
  assign poison_in = forward && link_tail_s2 && link_poison_s2 && !short_packet;

  // A flit without credit still ends its packet's framing, so a tail leaves
  // the VC idle and anything else starts a discard.
  always_comb begin
    state_next = vc_state;
    if (no_credit) begin
      if (link_tail_s2) begin
        state_next = PACKET_IDLE;
      end else if (link_head_s2 || (vc_state != PACKET_IDLE)) begin
        state_next = PACKET_DISCARD;
      end
    end else if (link_tail_s2) begin
      state_next = PACKET_IDLE;
    end else if (head_bad || long_packet) begin
      state_next = PACKET_DISCARD;
    end else if (head_good) begin
      state_next = PACKET_OPEN;
    end
  end

  // Input timeout
  logic [NUM_VCS-1:0][TIMEOUT_W-1:0] idle_cycles_q;
  logic [NUM_VCS-1:0]                flit_on_vc;
  logic [NUM_VCS-1:0]                timer_run;
  logic [NUM_VCS-1:0]                timer_fire;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_timer
    assign flit_on_vc[v] = link_valid_s2 && (link_vc_s2 == vc_t'(v));
    assign timer_run[v] = link_up_s2 && (packet_state_q[v] == PACKET_OPEN) &&
        credit_outstanding[v] && !flit_on_vc[v] && (cfg_global.input_timeout != '0);
    assign timer_fire[v] = timer_run[v] &&
        ((idle_cycles_q[v] + TIMEOUT_W'(1)) == cfg_global.input_timeout);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_cycles_q[v] <= '0;
      end else if (timer_run[v] && !timer_fire[v]) begin
        idle_cycles_q[v] <= idle_cycles_q[v] + TIMEOUT_W'(1);
      end else if (idle_cycles_q[v] != '0) begin
        idle_cycles_q[v] <= '0;
      end
    end
  end

  // Open packets to end after a dead-link declaration. A VC that carries a
  // flit in that cycle is ended in its next cycle without one.
  logic [NUM_VCS-1:0] end_request_q;
  logic [NUM_VCS-1:0] end_fire;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_end
    assign end_fire[v] = end_request_q[v] && !flit_on_vc[v] && link_up_s2
                         && (packet_state_q[v] == PACKET_OPEN);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_request_q[v] <= 1'b0;
      end else if (fault_input_end) begin
        end_request_q[v] <= 1'b1;
      end else if (!flit_on_vc[v]) begin
        end_request_q[v] <= 1'b0;
      end
    end
  end

  // Per-VC packet state
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_packet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        packet_state_q[v] <= PACKET_IDLE;
      end else if (!link_up_s2) begin
        packet_state_q[v] <= PACKET_IDLE;
      end else if (flit_on_vc[v]) begin
        packet_state_q[v] <= state_next;
      end else if (timer_fire[v] || end_fire[v]) begin
        packet_state_q[v] <= PACKET_DISCARD;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flit_count_q[v] <= '0;
        length_q[v] <= '0;
      end else if (forward && flit_on_vc[v]) begin
        flit_count_q[v] <= count_next;
        length_q[v] <= length_next;
      end
    end
  end

  // Truncations that no flit carries, from a timeout or the link going down.
  // They travel the delay line so that they reach stage 4 behind the flits
  // that came before them.
  logic [NUM_VCS-1:0] async_request_s2;
  logic [NUM_VCS-1:0] async_request_s3;
  logic [NUM_VCS-1:0] async_request_s4;
  logic               async_down_s3;
  logic               async_down_s4;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_async
    assign async_request_s2[v] = timer_fire[v] || end_fire[v] ||
        (!link_up_s2 && (packet_state_q[v] == PACKET_OPEN));
  end

  // Route request
  assign front_route_valid_s2 = head_good;
  assign front_route_header_s2 = link_header;
  assign front_route_vc_s2 = link_vc_s2;

  // Delay line
  slot_t              slot_s2;
  slot_t              slot_s3;
  slot_t              slot_s4;
  logic  [FLIT_W-1:0] data_s3;
  logic  [FLIT_W-1:0] data_s4;

  always_comb begin
    slot_s2.forward = forward;
    slot_s2.truncate = truncate;
    slot_s2.head_in_packet = head_in_packet;
    slot_s2.head = link_head_s2;
    slot_s2.tail = link_tail_s2 || long_packet;
    slot_s2.poison = link_poison_s2 || short_packet || long_packet;
    slot_s2.vc = link_vc_s2;
    slot_s2.sclass = link_header.sclass;
    slot_s2.short_packet = short_packet;
    slot_s2.long_packet = long_packet;
    slot_s2.poison_in = poison_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s3 <= '0;
      slot_s4 <= '0;
      async_request_s3 <= '0;
      async_request_s4 <= '0;
      async_down_s3 <= 1'b0;
      async_down_s4 <= 1'b0;
    end else begin
      slot_s3 <= slot_s2;
      slot_s4 <= slot_s3;
      async_request_s3 <= async_request_s2;
      async_request_s4 <= async_request_s3;
      async_down_s3 <= !link_up_s2 || (|end_fire);
      async_down_s4 <= async_down_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_s2.forward) begin
      data_s3 <= link_data_s2;
    end
    if (slot_s3.forward) begin
      data_s4 <= data_s3;
    end
  end

  // Stage 4 state: packets whose head was written, queued truncations
  logic    [NUM_VCS-1:0] written_open_q;
  logic    [NUM_VCS-1:0] pending_q;
  logic    [NUM_VCS-1:0] pending_down_q;
  port_t   [NUM_VCS-1:0] route_port_q;
  vc_t     [NUM_VCS-1:0] route_vc_q;
  sclass_t [NUM_VCS-1:0] route_sclass_q;

  vc_t                   slot_vc;
  logic    [NUM_VCS-1:0] pending_now;
  logic    [NUM_VCS-1:0] pending_down_now;
  logic                  slot_truncates;
  vc_t                   pending_first;
  logic                  truncate_request;
  vc_t                   truncate_vc;
  logic                  truncate_issue;
  logic                  truncate_pending;
  logic                  truncate_slot_vc;

  assign slot_vc = slot_s4.vc;
  assign pending_now = pending_q | async_request_s4;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_pending_down
    assign pending_down_now[v] = async_request_s4[v] ? async_down_s4 : pending_down_q[v];
  end

  always_comb begin
    pending_first = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (pending_now[v]) begin
        pending_first = vc_t'(v);
      end
    end
  end

  // Truncation port, the slot's own VC first because its flit may follow
  assign slot_truncates = (slot_s4.forward || slot_s4.truncate) &&
      (slot_s4.truncate || pending_now[slot_vc]);
  assign truncate_request = slot_truncates || (|pending_now);
  assign truncate_vc = slot_truncates ? slot_vc : pending_first;
  assign truncate_issue = truncate_request && written_open_q[truncate_vc];
  assign truncate_pending = truncate_request && pending_now[truncate_vc];
  assign truncate_slot_vc = truncate_request && (truncate_vc == slot_vc);

  // Route joined to the head, write or drop
  logic          open_after_truncate;
  logic          flit_drop;
  logic          write;
  logic          route_drop;
  flit_control_t write_control;

  assign open_after_truncate = written_open_q[slot_vc] && !truncate_slot_vc;
  assign route_drop = slot_s4.forward && slot_s4.head && route_front_valid_s4 &&
      route_front_drop_s4;

  // Body flits of a packet whose head was dropped find no open packet
  assign flit_drop = slot_s4.head ? !(route_front_valid_s4 && !route_front_drop_s4) :
      !open_after_truncate;
  assign write = slot_s4.forward && !flit_drop;

  always_comb begin
    write_control.head = slot_s4.head;
    write_control.tail = slot_s4.tail;
    write_control.poison = slot_s4.poison;
    write_control.vc = slot_vc;
    if (slot_s4.head) begin
      write_control.out_port = route_front_port_s4;
      write_control.out_vc   = route_front_vc_s4;
      write_control.sclass   = slot_s4.sclass;
    end else begin
      write_control.out_port = route_port_q[slot_vc];
      write_control.out_vc   = route_vc_q[slot_vc];
      write_control.sclass   = route_sclass_q[slot_vc];
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_written
    logic truncate_here;
    logic flit_here;

    assign truncate_here = truncate_request && (truncate_vc == vc_t'(v));
    assign flit_here = slot_s4.forward && (slot_vc == vc_t'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_open_q[v] <= 1'b0;
      end else if (flit_here) begin
        written_open_q[v] <= write && !slot_s4.tail;
      end else if (truncate_here) begin
        written_open_q[v] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[v] <= 1'b0;
        pending_down_q[v] <= 1'b0;
      end else begin
        pending_q[v] <= pending_now[v] && !truncate_here;
        pending_down_q[v] <= pending_down_now[v];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_port_q[v] <= '0;
        route_vc_q[v] <= '0;
        route_sclass_q[v] <= '0;
      end else if (flit_here && write && slot_s4.head) begin
        route_port_q[v] <= route_front_port_s4;
        route_vc_q[v] <= route_front_vc_s4;
        route_sclass_q[v] <= slot_s4.sclass;
      end
    end
  end

  // Buffer write and truncation registers
  flit_control_t              write_control_q;
  logic          [FLIT_W-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_buffer_valid <= 1'b0;
      front_buffer_trunc_valid <= 1'b0;
      front_buffer_trunc_vc <= '0;
    end else begin
      front_buffer_valid <= write;
      front_buffer_trunc_valid <= truncate_issue;
      front_buffer_trunc_vc <= truncate_vc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_control_q <= '0;
    end else if (write) begin
      write_control_q <= write_control;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      write_data_q <= data_s4;
    end
  end

  always_comb begin
    front_buffer_flit.head = write_control_q.head;
    front_buffer_flit.tail = write_control_q.tail;
    front_buffer_flit.poison = write_control_q.poison;
    front_buffer_flit.vc = write_control_q.vc;
    front_buffer_flit.out_vc = write_control_q.out_vc;
    front_buffer_flit.out_port = write_control_q.out_port;
    front_buffer_flit.sclass = write_control_q.sclass;
    front_buffer_flit.data = write_data_q;
  end

  // Counter events
  logic [NUM_REASONS-1:0] event_now;

  always_comb begin
    event_now = '0;
    event_now[REASON_NO_CREDIT] = no_credit;
    event_now[REASON_ORPHAN_FLIT] = orphan;
    event_now[REASON_BAD_LENGTH] = head_taken && length_bad;
    event_now[REASON_BAD_VC] = head_taken && !length_bad && vc_bad;
    event_now[REASON_CLASS_MISMATCH] = head_taken && !length_bad && !vc_bad && class_bad;
    event_now[REASON_HEAD_IN_PACKET] = slot_s4.head_in_packet && truncate_issue;
    event_now[REASON_UNROUTABLE] = route_drop && (route_front_reason_s4 == REASON_UNROUTABLE);
    event_now[REASON_ROUTE_ERROR] = route_drop && (route_front_reason_s4 == REASON_ROUTE_ERROR);
    event_now[REASON_ORDERED_DEAD] = route_drop && (route_front_reason_s4 == REASON_ORDERED_DEAD);
    event_now[REASON_SHORT_PACKET] = write && slot_s4.short_packet;
    event_now[REASON_LONG_PACKET] = write && slot_s4.long_packet;
    event_now[REASON_POISON_IN] = write && slot_s4.poison_in;
    event_now[REASON_INPUT_TIMEOUT] = truncate_issue && truncate_pending &&
        !pending_down_now[truncate_vc];
    event_now[REASON_LINK_DOWN] = truncate_issue && truncate_pending &&
        pending_down_now[truncate_vc];
  end

  // A flit dropped in stage 2 is counted when its slot reaches stage 4, so at
  // most one discard per cycle reaches the per-VC counters.
  logic drop_s3;
  logic drop_s4;
  vc_t  drop_vc_s3;
  vc_t  drop_vc_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_s3    <= 1'b0;
      drop_s4    <= 1'b0;
      drop_vc_s3 <= '0;
      drop_vc_s4 <= '0;
    end else begin
      drop_s3    <= link_valid_s2 && !forward;
      drop_s4    <= drop_s3;
      drop_vc_s3 <= link_vc_s2;
      drop_vc_s4 <= drop_vc_s3;
    end
  end

  logic [NUM_REASONS-1:0] reason_event_q;
  logic                   drop_event_q;
  vc_t                    drop_vc_q;
  logic                   flit_event_q;
  logic                   packet_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reason_event_q <= '0;
      drop_event_q   <= 1'b0;
      drop_vc_q      <= '0;
      flit_event_q   <= 1'b0;
      packet_event_q <= 1'b0;
    end else begin
      reason_event_q <= event_now;
      drop_event_q   <= drop_s4 || (slot_s4.forward && flit_drop);
      drop_vc_q      <= drop_s4 ? drop_vc_s4 : slot_vc;
      flit_event_q   <= link_valid_s2;
      packet_event_q <= write && slot_s4.head;
    end
  end

  always_comb begin
    front_event.reason  = reason_event_q;
    front_event.drop    = drop_event_q;
    front_event.drop_vc = drop_vc_q;
    front_event.flit    = flit_event_q;
    front_event.packet  = packet_event_q;
  end

  // Credit returns per VC
  logic [NUM_VCS-1:0] arrival;
  logic [NUM_VCS-1:0] drop_here;
  logic [NUM_VCS-1:0] drop_late;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_freed
    assign arrival[v]   = taken && flit_on_vc[v];
    assign drop_here[v] = drop_taken && flit_on_vc[v];
    assign drop_late[v] = slot_s4.forward && flit_drop && (slot_vc == vc_t'(v));
  end

  klv_input_front_credit u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_up             (link_up),
      .link_up_s2          (link_up_s2),
      .fault_input_flush   (fault_input_flush),
      .cfg_allotment       (cfg_port.allotment),
      .cfg_reservation     (cfg_port.reservation),
      .arrival             (arrival),
      .drop_here           (drop_here),
      .drop_late           (drop_late),
      .buffer_front_release(buffer_front_release),
      .credit_outstanding  (credit_outstanding),
      .rx_credit           (rx_credit)
  );

endmodule
