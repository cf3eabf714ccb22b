// Formal harness of the reduced router with its link partners
//
// The register block gets one APB write after reset that makes all four
// ports terminal ports. Each upstream partner then sends packets of 1 to
// MAX_LEN flits on held credits, one packet at a time per VC, to a terminal
// port of this router or, with the bad-route bit, to a terminal field past
// the last port. Only the partners of the ports in SENDERS send at all.
// Heads presented before the role write takes effect are unroutable too.
// Each downstream partner grants its allotment per VC at will and frees its
// buffer at will. Every flit carries a tag in reserved
// header bits (and the same bits of body flits): source port, VC, packet
// parity, flit index, free data, and two marker bits that only the tracked
// packet and the second packet of its flow set. The tag lets us check the
// packet at the pins and ownership on the column channels and links. The
// row buses, column channels, their credits and the input counter events
// are probed inside klv_router in one block below.
module klv_formal_router
  import klv_pkg::*;
#(
    parameter int MAX_LEN    = 2,
    parameter int DATA_BITS  = 1,
    parameter int ALLOT_DOWN = 2,
    parameter int DROP_DELAY = 4,
    parameter bit COVER_PINS = 1'b0,
    parameter logic [NUM_PORTS-1:0] SENDERS = '1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic    [NUM_PORTS-1:0]                send_request,
    input vc_t     [NUM_PORTS-1:0]                send_vc,
    input logic    [NUM_PORTS-1:0][          1:0] send_length,
    input port_t   [NUM_PORTS-1:0]                send_port,
    input logic    [NUM_PORTS-1:0]                send_bad_route,
    input sclass_t [NUM_PORTS-1:0]                send_class,
    input logic    [NUM_PORTS-1:0]                send_ordered,
    input logic    [NUM_PORTS-1:0][DATA_BITS-1:0] send_data,
    input logic    [NUM_PORTS-1:0]                track_first,
    input logic    [NUM_PORTS-1:0]                track_second,
    input logic    [NUM_PORTS-1:0][  NUM_VCS-1:0] down_grant,
    input logic    [NUM_PORTS-1:0][  NUM_VCS-1:0] down_free
);

  localparam int R = TILE_ROWS;
  localparam int C = TILE_COLS;
  localparam int INDEX_W = $clog2(MAX_LEN);
  localparam int LEN_COUNT_W = $clog2(MAX_LEN + 1);
  localparam int HOLD_W = ALLOT_W;
  localparam int DOWN_W = $clog2(ALLOT_DOWN + 1) + 1;
  localparam int RB_SHARED = RBUF_DEPTH - NUM_VCS;
  localparam int CB_SHARED = CBUF_DEPTH - NUM_VCS;
  localparam int ROUTE_ROLES = 8'h55;

  // Tag fields in the reserved header bits
  localparam int TAG_LOW = 61;
  localparam int TAG_FIRST = TAG_LOW;
  localparam int TAG_SECOND = TAG_LOW + 1;
  localparam int TAG_SOURCE = TAG_LOW + 2;
  localparam int TAG_VC = TAG_SOURCE + PORT_W;
  localparam int TAG_PARITY = TAG_VC + VC_W;
  localparam int TAG_INDEX = TAG_PARITY + 1;
  localparam int TAG_DATA = TAG_INDEX + INDEX_W;
  localparam int TAG_W = TAG_DATA + DATA_BITS - TAG_LOW;
  localparam int OWNER_W = TAG_INDEX - TAG_LOW;

  typedef logic [OWNER_W-1:0] owner_t;

  // The solver picks the tracked packets freely, and simulation picks again
  // once both have left or been dropped
`ifdef FORMAL
  localparam bit REARM = 1'b0;
`else
  localparam bit REARM = 1'b1;
`endif

  // Router ports
  logic      [ NUM_PORTS-1:0]                  rx_valid;
  logic      [ NUM_PORTS-1:0]                  rx_head;
  logic      [ NUM_PORTS-1:0]                  rx_tail;
  vc_t       [ NUM_PORTS-1:0]                  rx_vc;
  logic      [ NUM_PORTS-1:0][     FLIT_W-1:0] rx_data;
  logic      [ NUM_PORTS-1:0][    NUM_VCS-1:0] rx_credit;
  logic      [ NUM_PORTS-1:0]                  ready;
  logic      [ NUM_PORTS-1:0]                  tx_valid;
  logic      [ NUM_PORTS-1:0]                  tx_head;
  logic      [ NUM_PORTS-1:0]                  tx_tail;
  logic      [ NUM_PORTS-1:0]                  tx_poison;
  vc_t       [ NUM_PORTS-1:0]                  tx_vc;
  logic      [ NUM_PORTS-1:0][     FLIT_W-1:0] tx_data;
  logic      [ NUM_PORTS-1:0][    NUM_VCS-1:0] tx_credit;
  logic                                        apb_psel;
  logic                                        apb_penable;
  logic      [APB_DATA_W-1:0]                  apb_prdata;
  logic                                        apb_pready;
  logic                                        apb_pslverr;
  logic                                        irq;

  // Probes inside klv_router: row buses, column channels, their credits and
  // the input counter events
  logic                                        rowbus_valid [R][C];
  int_flit_t                                   rowbus_flit  [R][C];
  logic      [         C-1:0][    NUM_VCS-1:0] rowbuf_credit[R][C];
  logic      [         R-1:0]                  colch_valid  [R][C];
  int_flit_t [         R-1:0]                  colch_flit   [R][C];
  logic      [         R-1:0][    NUM_VCS-1:0] colbuf_credit[R][C];
  logic      [ NUM_PORTS-1:0][NUM_REASONS-1:0] reason_event;

  for (genvar row = 0; row < R; row++) begin : g_probe_row
    for (genvar col = 0; col < C; col++) begin : g_probe_col
      assign rowbus_valid[row][col]  = u_router.input_rowbus_valid[row][col];
      assign rowbus_flit[row][col]   = u_router.input_rowbus_flit[row][col];
      assign rowbuf_credit[row][col] = u_router.rowbuf_credit[row][col];
      assign colch_valid[row][col]   = u_router.subsw_colch_valid[row][col];
      assign colch_flit[row][col]    = u_router.subsw_colch_flit[row][col];
      assign colbuf_credit[row][col] = u_router.colbuf_credit[row][col];
    end
  end

  assign reason_event = u_router.reason_event;

  // Configuration: one write of PORT_ROLE after reset
  typedef enum logic [1:0] {
    APB_SETUP  = 2'd0,
    APB_ACCESS = 2'd1,
    APB_DONE   = 2'd2
  } apb_state_e;

  apb_state_e apb_state_q;
  logic       roles_set_q;
  logic       roles_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_SETUP;
    end else if (apb_state_q == APB_SETUP) begin
      apb_state_q <= APB_ACCESS;
    end else if (apb_state_q == APB_ACCESS && apb_pready) begin
      apb_state_q <= APB_DONE;
    end
  end

  assign apb_psel    = (apb_state_q != APB_DONE);
  assign apb_penable = (apb_state_q == APB_ACCESS);

  // Heads presented from the cycle the write completes see the new roles
  assign roles_set = roles_set_q || (apb_penable && apb_pready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roles_set_q <= 1'b0;
    end else if (roles_set) begin
      roles_set_q <= 1'b1;
    end
  end

  // Tracked packets
  logic                                                        first_sent_q;
  logic    [     PORT_W-1:0]                                   first_source_q;
  vc_t                                                         first_vc_q;
  logic    [LEN_COUNT_W-1:0]                                   first_length_q;
  port_t                                                       first_port_q;
  logic                                                        first_routable_q;
  logic                                                        first_bad_q;
  logic                                                        first_ordered_q;
  sclass_t                                                     first_class_q;
  logic    [    MAX_LEN-1:0][  DATA_BITS-1:0]                  first_data_q;
  logic    [LEN_COUNT_W-1:0]                                   first_left_q;
  logic                                                        first_closed_q;
  logic                                                        first_tail_sent_q;
  logic                                                        second_sent_q;
  logic                                                        second_routable_q;
  logic                                                        second_closed_q;
  logic    [LEN_COUNT_W-1:0]                                   second_left_q;
  logic    [ DROP_DELAY-1:0]                                   second_drop_q;
  logic                                                        rearm;
  logic    [ DROP_DELAY-1:0]                                   drop_due_q;

  // Upstream partners
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0][     HOLD_W-1:0] held_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0][     HOLD_W-1:0] inside_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  open_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0][    INDEX_W-1:0] index_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0][LEN_COUNT_W-1:0] length_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0][     FLIT_W-1:0] header_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  routable_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  parity_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  marker_first_q;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  marker_second_q;
  logic    [  NUM_PORTS-1:0]                                   first_candidate;
  logic    [  NUM_PORTS-1:0]                                   pick_first;
  logic    [  NUM_PORTS-1:0]                                   head_bad;
  port_t   [  NUM_PORTS-1:0]                                   head_port;
  logic    [  NUM_PORTS-1:0]                                   head_routable;
  logic    [  NUM_PORTS-1:0]                                   pick_second;
  logic    [  NUM_PORTS-1:0][LEN_COUNT_W-1:0]                  new_length;
  logic    [  NUM_PORTS-1:0][    NUM_VCS-1:0]                  to_rowbus;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_up
    vc_t                   vc;
    logic                  head;
    logic                  last;
    header_t               header;
    logic    [ FLIT_W-1:0] flit_data;
    logic    [INDEX_W-1:0] index;
    logic                  first_here;
    logic                  second_here;

    assign vc = send_vc[p];
    assign head = !open_q[p][vc];
    assign index = head ? '0 : index_q[p][vc];
    assign rx_valid[p] = SENDERS[p] && send_request[p] && ready[p] && (held_q[p][vc] != '0);

    // New packets: a length from 1 to MAX_LEN and a terminal field that is
    // a port of this router unless the bad-route bit sets bit 2
    assign new_length[p] = (send_length[p] >= 2'(MAX_LEN)) ? LEN_COUNT_W'(MAX_LEN)
                                                           : LEN_COUNT_W'(send_length[p]) + 1'b1;
    assign first_candidate[p] = rx_valid[p] && head && track_first[p] && !first_sent_q;
    assign pick_second[p] = rx_valid[p] && head && track_second[p] && first_sent_q
        && !second_sent_q && (first_source_q == PORT_W'(p)) && (first_vc_q == vc);
    assign head_bad[p] = pick_second[p] ? first_bad_q : send_bad_route[p];
    assign head_port[p] = pick_second[p] ? first_port_q : send_port[p];
    assign head_routable[p] = !head_bad[p] && roles_set;
    assign first_here = head ? pick_first[p] : marker_first_q[p][vc];
    assign second_here = head ? pick_second[p] : marker_second_q[p][vc];

    // A second packet repeats the flow of the first
    always_comb begin
      header         = '0;
      header.dst     = ADDR_W'({head_bad[p], head_port[p]});
      header.length  = LEN_W'(new_length[p]);
      header.mclass  = vc_mclass(vc);
      header.sclass  = pick_second[p] ? first_class_q : send_class[p];
      header.ordered = pick_second[p] ? first_ordered_q : send_ordered[p];
    end

    assign last = head ? (new_length[p] == LEN_COUNT_W'(1))
                       : (LEN_COUNT_W'(index_q[p][vc]) + 1'b1 == length_q[p][vc]);

    always_comb begin
      flit_data = head ? FLIT_W'(header) : '0;
      flit_data[TAG_FIRST] = first_here;
      flit_data[TAG_SECOND] = second_here;
      flit_data[TAG_SOURCE+:PORT_W] = PORT_W'(p);
      flit_data[TAG_VC+:VC_W] = vc;
      flit_data[TAG_PARITY] = parity_q[p][vc] ^ head;
      flit_data[TAG_INDEX+:INDEX_W] = index;
      flit_data[TAG_DATA+:DATA_BITS] = send_data[p];
    end

    assign rx_head[p] = head;
    assign rx_tail[p] = last;
    assign rx_vc[p]   = vc;
    assign rx_data[p] = flit_data;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic sent;
      logic routable;

      assign sent = rx_valid[p] && (vc == vc_t'(v));
      assign routable = head ? head_routable[p] : routable_q[p][v];
      assign to_rowbus[p][v] = rowbus_valid[p/C][p%C] && (rowbus_flit[p/C][p%C].vc == vc_t'(v))
          && !rowbus_flit[p/C][p%C].poison;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[p][v] <= '0;
        end else if (!ready[p]) begin
          held_q[p][v] <= '0;
        end else if (sent != rx_credit[p][v]) begin
          held_q[p][v] <= sent ? held_q[p][v] - HOLD_W'(1) : held_q[p][v] + HOLD_W'(1);
        end
      end

      // Flits of routable packets that are still in the input port
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inside_q[p][v] <= '0;
        end else if ((sent && routable) != to_rowbus[p][v]) begin
          inside_q[p][v] <= to_rowbus[p][v] ? inside_q[p][v] - HOLD_W'(1)
                                            : inside_q[p][v] + HOLD_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[p][v]          <= 1'b0;
          index_q[p][v]         <= '0;
          length_q[p][v]        <= '0;
          routable_q[p][v]      <= 1'b0;
          parity_q[p][v]        <= 1'b0;
          marker_first_q[p][v]  <= 1'b0;
          marker_second_q[p][v] <= 1'b0;
        end else if (sent) begin
          open_q[p][v]          <= !last;
          index_q[p][v]         <= index + 1'b1;
          parity_q[p][v]        <= flit_data[TAG_PARITY];
          marker_first_q[p][v]  <= first_here;
          marker_second_q[p][v] <= second_here;
          if (head) begin
            length_q[p][v]   <= LEN_COUNT_W'(header.length);
            routable_q[p][v] <= routable;
          end
        end
      end
    end
  end

  // The tracked packets at the pins
  logic [NUM_PORTS-1:0] tx_first;
  logic [NUM_PORTS-1:0] tx_second;
  logic [NUM_PORTS-1:0] tx_first_ok;
  logic [NUM_PORTS-1:0] rx_marker_first;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_marker
    assign rx_marker_first[p] = rx_data[p][TAG_FIRST];
  end
  logic              first_picked;
  logic [PORT_W-1:0] first_pick_port;

  // The lowest port that offers a head takes the tracked packet
  assign pick_first   = first_candidate & ~(first_candidate - 1'b1);
  assign first_picked = |pick_first;

  always_comb begin
    first_pick_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pick_first[p]) begin
        first_pick_port = PORT_W'(p);
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_tx_track
    logic [INDEX_W-1:0] index;

    assign tx_first[o] = tx_valid[o] && tx_data[o][TAG_FIRST];
    assign tx_second[o] = tx_valid[o] && tx_data[o][TAG_SECOND];
    assign index = tx_data[o][TAG_INDEX+:INDEX_W];

    // On its port and VC, in order, intact, flagged as sent
    assign tx_first_ok[o] = (port_t'(o) == first_port_q) && (tx_vc[o] == first_vc_q)
        && (LEN_COUNT_W'(index) == first_left_q) && (first_left_q < first_length_q)
        && (tx_head[o] == (index == '0))
        && (tx_tail[o] == (LEN_COUNT_W'(index) + 1'b1 == first_length_q))
        && !tx_poison[o]
        && (tx_data[o][TAG_DATA+:DATA_BITS] == first_data_q[index])
        && (tx_data[o][TAG_SOURCE+:PORT_W] == first_source_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_sent_q      <= 1'b0;
      first_source_q    <= '0;
      first_vc_q        <= '0;
      first_length_q    <= '0;
      first_port_q      <= '0;
      first_routable_q  <= 1'b0;
      first_bad_q       <= 1'b0;
      first_ordered_q   <= 1'b0;
      first_class_q     <= '0;
      second_sent_q     <= 1'b0;
      second_routable_q <= 1'b0;
    end else if (rearm) begin
      first_sent_q  <= 1'b0;
      second_sent_q <= 1'b0;
    end else begin
      if (first_picked) begin
        first_sent_q     <= 1'b1;
        first_source_q   <= first_pick_port;
        first_vc_q       <= send_vc[first_pick_port];
        first_length_q   <= new_length[first_pick_port];
        first_port_q     <= send_port[first_pick_port];
        first_routable_q <= head_routable[first_pick_port];
        first_bad_q      <= head_bad[first_pick_port];
        first_ordered_q  <= send_ordered[first_pick_port];
        first_class_q    <= send_class[first_pick_port];
      end
      if (|pick_second) begin
        second_sent_q     <= 1'b1;
        second_routable_q <= head_routable[first_source_q];
      end
    end
  end

  // The tail of the tracked packet has been sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_tail_sent_q <= 1'b0;
    end else if (rearm) begin
      first_tail_sent_q <= 1'b0;
    end else if (|(rx_valid & rx_tail & rx_marker_first)) begin
      first_tail_sent_q <= 1'b1;
    end
  end

  // Data of each flit of the tracked packet as it is sent
  for (genvar k = 0; k < MAX_LEN; k++) begin : g_first_data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_data_q[k] <= '0;
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (rx_valid[p] && rx_data[p][TAG_FIRST] && rx_data[p][TAG_INDEX+:INDEX_W] == INDEX_W'(k)) begin
            first_data_q[k] <= rx_data[p][TAG_DATA+:DATA_BITS];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_left_q    <= '0;
      first_closed_q  <= 1'b0;
      second_left_q   <= '0;
      second_closed_q <= 1'b0;
    end else if (rearm) begin
      first_left_q    <= '0;
      first_closed_q  <= 1'b0;
      second_left_q   <= '0;
      second_closed_q <= 1'b0;
    end else begin
      if ((|tx_second) && (|(tx_tail & tx_second))) begin
        second_closed_q <= 1'b1;
      end
      if (|tx_first) begin
        first_left_q <= first_left_q + 1'b1;
      end
      if (|tx_second) begin
        second_left_q <= second_left_q + 1'b1;
      end
      if ((|tx_first) && (first_left_q + 1'b1 == first_length_q)) begin
        first_closed_q <= 1'b1;
      end
    end
  end

  // An unroutable tracked head is counted at its input a fixed delay later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_due_q    <= '0;
      second_drop_q <= '0;
    end else begin
      drop_due_q <= {drop_due_q[DROP_DELAY-2:0], first_picked && !head_routable[first_pick_port]};
      second_drop_q <= {
        second_drop_q[DROP_DELAY-2:0], (|pick_second) && !head_routable[first_source_q]
      };
    end
  end

  assign rearm = REARM && first_sent_q && !(|pick_second)
      && (first_closed_q || (!first_routable_q && !(|drop_due_q) && first_tail_sent_q))
      && (!second_sent_q || second_closed_q || (!second_routable_q && !(|second_drop_q)));

  // Downstream partners
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0][DOWN_W-1:0] granted_q;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0][DOWN_W-1:0] stored_q;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0]             tx_on_vc;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0]             link_open_q;
  owner_t [NUM_PORTS-1:0][NUM_VCS-1:0]             link_owner_q;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0]             granted_zero;
  owner_t [NUM_PORTS-1:0]                          tx_owner;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_down
    assign tx_owner[o] = tx_data[o][TAG_INDEX-1:TAG_LOW];

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic freed;

      assign granted_zero[o][v] = (granted_q[o][v] == '0);

      assign tx_on_vc[o][v] = tx_valid[o] && (tx_vc[o] == vc_t'(v));
      assign freed = down_free[o][v] && (stored_q[o][v] != '0);
      assign tx_credit[o][v] = ready[o] && down_grant[o][v]
          && (granted_q[o][v] + stored_q[o][v] < DOWN_W'(ALLOT_DOWN));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          granted_q[o][v] <= '0;
          stored_q[o][v]  <= '0;
        end else if (!ready[o]) begin
          granted_q[o][v] <= '0;
          stored_q[o][v]  <= '0;
        end else begin
          granted_q[o][v] <= granted_q[o][v] + DOWN_W'(tx_credit[o][v]) - DOWN_W'(tx_on_vc[o][v]);
          stored_q[o][v]  <= stored_q[o][v] + DOWN_W'(tx_on_vc[o][v]) - DOWN_W'(freed);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          link_open_q[o][v]  <= 1'b0;
          link_owner_q[o][v] <= '0;
        end else if (tx_on_vc[o][v]) begin
          link_open_q[o][v]  <= !tx_tail[o];
          link_owner_q[o][v] <= tx_owner[o];
        end
      end
    end
  end

  klv_router u_router (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_valid     (rx_valid),
      .rx_head      (rx_head),
      .rx_tail      (rx_tail),
      .rx_poison    ('0),
      .rx_vc        (rx_vc),
      .rx_data      (rx_data),
      .rx_credit    (rx_credit),
      .ready        (ready),
      .partner_ready('1),
      .tx_valid     (tx_valid),
      .tx_head      (tx_head),
      .tx_tail      (tx_tail),
      .tx_poison    (tx_poison),
      .tx_vc        (tx_vc),
      .tx_data      (tx_data),
      .tx_credit    (tx_credit),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (1'b1),
      .apb_paddr    (REG_PORT_ROLE_BASE),
      .apb_pwdata   (APB_DATA_W'(ROUTE_ROLES)),
      .apb_pstrb    (4'hF),
      .apb_pprot    (3'b000),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  // Row buffer loops: input (row, i) to tile (row, t), per arrival VC
  logic [R-1:0][C-1:0][C-1:0][NUM_VCS-1:0][RBUF_CNT_W-1:0] row_count_q;
  logic [R-1:0][C-1:0][C-1:0]                              row_fits;
  logic [R-1:0][C-1:0][C-1:0][NUM_VCS-1:0]                 row_credit_ok;

  for (genvar row = 0; row < R; row++) begin : g_row_loop
    for (genvar i = 0; i < C; i++) begin : g_input
      for (genvar t = 0; t < C; t++) begin : g_tile
        logic [RBUF_CNT_W+1:0] total;
        logic [RBUF_CNT_W+1:0] shared;

        always_comb begin
          total  = '0;
          shared = '0;
          for (int v = 0; v < NUM_VCS; v++) begin
            total = total + (RBUF_CNT_W + 2)'(row_count_q[row][i][t][v]);
            if (row_count_q[row][i][t][v] > RBUF_CNT_W'(1)) begin
              shared = shared + (RBUF_CNT_W + 2)'(row_count_q[row][i][t][v] - RBUF_CNT_W'(1));
            end
          end
        end

        assign row_fits[row][i][t] = (total <= (RBUF_CNT_W + 2)'(RBUF_DEPTH))
            && (shared <= (RBUF_CNT_W + 2)'(RB_SHARED));

        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          logic sent;
          logic credit;

          assign sent = rowbus_valid[row][i] && (rowbus_flit[row][i].vc == vc_t'(v))
              && (rowbus_flit[row][i].out_port[COL_W-1:0] == COL_W'(t));
          assign credit = rowbuf_credit[row][t][i][v];
          assign row_credit_ok[row][i][t][v] = !credit || (row_count_q[row][i][t][v] != '0);

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              row_count_q[row][i][t][v] <= '0;
            end else if (sent != credit) begin
              row_count_q[row][i][t][v] <= sent ? row_count_q[row][i][t][v] + RBUF_CNT_W'(1)
                                                : row_count_q[row][i][t][v] - RBUF_CNT_W'(1);
            end
          end
        end
      end
    end
  end

  // Column buffer loops: subswitch (row, col) to the column buffer of that
  // row in output tile (k, col), per column VC; and column VC owners
  logic   [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] column_count_q;
  logic   [R-1:0][C-1:0][R-1:0]                              column_fits;
  logic   [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0]                 column_credit_ok;
  logic   [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0]                 column_open_q;
  owner_t [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0]                 column_owner_q;
  logic   [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0]                 column_head_ok;
  logic   [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0]                 column_owner_ok;

  for (genvar row = 0; row < R; row++) begin : g_column_loop
    for (genvar col = 0; col < C; col++) begin : g_col
      for (genvar k = 0; k < R; k++) begin : g_out_row
        logic [CBUF_CNT_W+1:0] total;
        logic [CBUF_CNT_W+1:0] shared;
        int_flit_t flit;
        owner_t owner;

        assign flit  = colch_flit[row][col][k];
        assign owner = flit.data[TAG_INDEX-1:TAG_LOW];

        always_comb begin
          total  = '0;
          shared = '0;
          for (int w = 0; w < NUM_VCS; w++) begin
            total = total + (CBUF_CNT_W + 2)'(column_count_q[row][col][k][w]);
            if (column_count_q[row][col][k][w] > CBUF_CNT_W'(1)) begin
              shared = shared + (CBUF_CNT_W + 2)'(column_count_q[row][col][k][w] - CBUF_CNT_W'(1));
            end
          end
        end

        assign column_fits[row][col][k] = (total <= (CBUF_CNT_W + 2)'(CBUF_DEPTH))
            && (shared <= (CBUF_CNT_W + 2)'(CB_SHARED));

        for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
          logic sent;
          logic credit;

          assign sent = colch_valid[row][col][k] && (flit.out_vc == vc_t'(w));
          assign credit = colbuf_credit[k][col][row][w];
          assign column_credit_ok[row][col][k][w] = !credit
              || (column_count_q[row][col][k][w] != '0);
          assign column_head_ok[row][col][k][w] = !sent
              || (flit.head == !column_open_q[row][col][k][w]);
          assign column_owner_ok[row][col][k][w] = !sent || !column_open_q[row][col][k][w]
              || (owner == column_owner_q[row][col][k][w]);

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              column_count_q[row][col][k][w] <= '0;
            end else if (sent != credit) begin
              column_count_q[row][col][k][w] <= sent ? column_count_q[row][col][k][w] + CBUF_CNT_W'(1)
                                                     : column_count_q[row][col][k][w] - CBUF_CNT_W'(1);
            end
          end

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              column_open_q[row][col][k][w]  <= 1'b0;
              column_owner_q[row][col][k][w] <= '0;
            end else if (sent) begin
              column_open_q[row][col][k][w]  <= !flit.tail;
              column_owner_q[row][col][k][w] <= owner;
            end
          end
        end
      end
    end
  end

  // Exact balance of every internal credit loop. A row-bus flit not yet
  // credited sits in the entry register or the row buffer of its tile, or
  // its credit is on the way back. A column-channel flit not yet credited
  // sits in the entry register or the column buffer of its output tile,
  // because that credit leaves with the pick, before the slot frees.
  logic [R-1:0][C-1:0][C-1:0][NUM_VCS-1:0] row_balanced;
  logic [R-1:0][C-1:0][R-1:0][NUM_VCS-1:0] column_balanced;

  for (genvar row = 0; row < R; row++) begin : g_row_balance
    for (genvar t = 0; t < C; t++) begin : g_tile
      for (genvar i = 0; i < C; i++) begin : g_input
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          logic                  entry;
          logic [RBUF_CNT_W-1:0] stored;
          logic [RBUF_CNT_W+1:0] holding;

          assign entry = u_router.g_row[row].g_col[t].u_tile.u_tile_switch.entry_write_s7[i]
              && (u_router.g_row[row].g_col[t].u_tile.u_tile_switch.entry_meta_s6_q[i].vc
                  == vc_t'(v));
          assign stored = u_router.g_row[row].g_col[t].u_tile.u_tile_switch.g_row_input[i]
              .u_row_buffer.count_q[v];
          assign holding = (RBUF_CNT_W + 2)'(entry) + (RBUF_CNT_W + 2)'(stored)
              + (RBUF_CNT_W + 2)'(rowbuf_credit[row][t][i][v]);
          assign row_balanced[row][t][i][v] =
              ((RBUF_CNT_W + 2)'(row_count_q[row][i][t][v]) == holding);
        end
      end
    end
  end

  for (genvar row = 0; row < R; row++) begin : g_column_balance
    for (genvar col = 0; col < C; col++) begin : g_col
      for (genvar k = 0; k < R; k++) begin : g_out_row
        for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
          logic                  entry;
          logic [CBUF_CNT_W-1:0] stored;
          logic [CBUF_CNT_W+1:0] holding;

          assign entry = u_router.g_row[k].g_col[col].u_tile.u_tile_output.colch_valid_s9_q[row]
              && (u_router.g_row[k].g_col[col].u_tile.u_tile_output.colch_vc_s9_q[row]
                  == vc_t'(w));
          assign stored = u_router.g_row[k].g_col[col].u_tile.u_tile_output.occupancy[row][w];
          assign holding = (CBUF_CNT_W + 2)'(entry) + (CBUF_CNT_W + 2)'(stored);
          assign column_balanced[row][col][k][w] =
              ((CBUF_CNT_W + 2)'(column_count_q[row][col][k][w]) == holding);
        end
      end
    end
  end

  klv_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Properties, restated as concurrent assertions in the checker
`ifdef FORMAL

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tracked_leaves_intact :
      assert (!(|tx_first) || first_routable_q && (|(tx_first & tx_first_ok)));
      tracked_on_one_port : assert ((tx_first & (tx_first - 1'b1)) == '0);
      tracked_drop_counted :
      assert (!drop_due_q[DROP_DELAY-1] || reason_event[first_source_q][REASON_UNROUTABLE]);
      flow_in_order :
      assert (!(|tx_second) || !first_ordered_q || !first_routable_q || first_closed_q);
      row_buses_fit : assert (&row_fits);
      row_credits_for_flits : assert (&row_credit_ok);
      column_buffers_fit : assert (&column_fits);
      column_credits_for_flits : assert (&column_credit_ok);
      column_head_on_free_vc : assert (&column_head_ok);
      column_one_owner : assert (&column_owner_ok);
      row_credits_conserved : assert (&row_balanced);
      column_credits_conserved : assert (&column_balanced);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_ff @(posedge clk) begin
        if (rst_n) begin
          input_credit_bound : assert (held_q[p][v] + inside_q[p][v] <= HOLD_W'(ALLOTMENT_RESET));
          output_credit_held : assert (!tx_on_vc[p][v] || !granted_zero[p][v]);
          link_head_on_free_vc : assert (!tx_on_vc[p][v] || (tx_head[p] == !link_open_q[p][v]));
          link_one_owner :
          assert (!tx_on_vc[p][v] || !link_open_q[p][v] || (tx_owner[p] == link_owner_q[p][v]));
        end
      end
    end
  end

  // Reached within the bound of the check: a drop at the input, and flits
  // on a row bus and on a column channel. From the configured start the
  // tracked packet also leaves whole, and an ordered second packet after it.
  always_comb begin
    if (rst_n) begin
      cover (drop_due_q[DROP_DELAY-1] && reason_event[first_source_q][REASON_UNROUTABLE]);
      cover (rowbus_valid[1][1] && rowbus_flit[1][1].head);
      cover (colch_valid[0][1][1]);
    end
  end

  if (COVER_PINS) begin : g_cover_pins
    always_comb begin
      if (rst_n) begin
        cover (|(tx_first & tx_tail) && first_length_q == LEN_COUNT_W'(MAX_LEN));
        cover ((|tx_second) && first_ordered_q && first_closed_q);
      end
    end
  end
`endif

endmodule
