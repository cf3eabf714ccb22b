// Directed test of the reduced router's ports, for RTL and netlists
`timescale 1ns / 1ps

module klv_gate_tb;

  // Reduced build
  localparam int NUM_PORTS = 4;
  localparam int NUM_VCS = 2;
  localparam int FLIT_W = 128;
  localparam int MAX_PACKETS = 64;
  localparam int DOWNSTREAM_CREDITS = 4;
  localparam int TIMEOUT_CYCLES = 20000;
  localparam int X_CHECK_CYCLES = 400;

  // Registers
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_PARAMS = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_PORT_ROLE = 16'h0040;
  localparam logic [15:0] ADDR_ALLOTMENT = 16'h1000;
  localparam logic [15:0] ADDR_INGROUP_TABLE = 16'h6000;

  localparam int ROLE_TERMINAL = 1;
  localparam int ROLE_LOCAL = 2;

  logic                         clk;
  logic                         rst_n;
  logic [        NUM_PORTS-1:0] rx_valid;
  logic [        NUM_PORTS-1:0] rx_head;
  logic [        NUM_PORTS-1:0] rx_tail;
  logic [        NUM_PORTS-1:0] rx_poison;
  logic [        NUM_PORTS-1:0] rx_vc;
  logic [ NUM_PORTS*FLIT_W-1:0] rx_data;
  logic [NUM_PORTS*NUM_VCS-1:0] rx_credit;
  logic [        NUM_PORTS-1:0] ready;
  logic [        NUM_PORTS-1:0] partner_ready;
  logic [        NUM_PORTS-1:0] tx_valid;
  logic [        NUM_PORTS-1:0] tx_head;
  logic [        NUM_PORTS-1:0] tx_tail;
  logic [        NUM_PORTS-1:0] tx_poison;
  logic [        NUM_PORTS-1:0] tx_vc;
  logic [ NUM_PORTS*FLIT_W-1:0] tx_data;
  logic [NUM_PORTS*NUM_VCS-1:0] tx_credit;
  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic [                 15:0] apb_paddr;
  logic [                 31:0] apb_pwdata;
  logic [                  3:0] apb_pstrb;
  logic [                  2:0] apb_pprot;
  logic [                 31:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;

  klv_router dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_valid     (rx_valid),
      .rx_head      (rx_head),
      .rx_tail      (rx_tail),
      .rx_poison    (rx_poison),
      .rx_vc        (rx_vc),
      .rx_data      (rx_data),
      .rx_credit    (rx_credit),
      .ready        (ready),
      .partner_ready(partner_ready),
      .tx_valid     (tx_valid),
      .tx_head      (tx_head),
      .tx_tail      (tx_tail),
      .tx_poison    (tx_poison),
      .tx_vc        (tx_vc),
      .tx_data      (tx_data),
      .tx_credit    (tx_credit),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #1.111 clk = !clk;

  int errors = 0;
  int cycle = 0;
  bit x_check_on = 1'b0;
  bit links_on = 1'b0;
  bit trace_on = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Packet list
  int packet_count = 0;
  int packet_source[MAX_PACKETS];
  int packet_length[MAX_PACKETS];
  int packet_mclass[MAX_PACKETS];
  int packet_sclass[MAX_PACKETS];
  logic [19:0] packet_dst[MAX_PACKETS];
  int packet_output[MAX_PACKETS];
  int packet_seen[MAX_PACKETS];

  function automatic logic [19:0] address(input int group, input int router, input int terminal);
    return 20'((group << 9) | (router << 4) | terminal);
  endfunction

  // Route with the field widths at reset (tw 4, rw 5), ROUTER_ID 0, terminal
  // ports 0 and 1, local ports 2 and 3 and in-group entries 1 -> 2 and 2 -> 3
  function automatic int expected_output(input logic [19:0] dst);
    int terminal;
    int router;
    int group;
    terminal = int'(dst[3:0]);
    router = int'(dst[8:4]);
    group = int'(dst[18:9]);
    if (group != 0) return -1;
    if (router == 0) return (terminal < 2) ? terminal : -1;
    if (router == 1) return 2;
    if (router == 2) return 3;
    return -1;
  endfunction

  task automatic add_packet(input int source, input logic [19:0] dst, input int length,
                            input int mclass, input int sclass);
    packet_source[packet_count] = source;
    packet_dst[packet_count] = dst;
    packet_length[packet_count] = length;
    packet_mclass[packet_count] = mclass;
    packet_sclass[packet_count] = sclass;
    packet_output[packet_count] = expected_output(dst);
    packet_seen[packet_count] = 0;
    if (packet_output[packet_count] < 0) error("test packet without a route");
    packet_count++;
  endtask

  // The packet number rides in the reserved header bits and in every body flit
  function automatic logic [FLIT_W-1:0] flit_data(input int id, input int index);
    logic [FLIT_W-1:0] data;
    if (index == 0) begin
      data = '0;
      data[19:0] = packet_dst[id];
      data[39:20] = 20'(packet_source[id]);
      data[45:40] = 6'(packet_length[id]);
      data[46] = 1'(packet_mclass[id]);
      data[48:47] = 2'(packet_sclass[id]);
      data[127:96] = 32'(id);
      data[95:64] = 32'hC0DE_0000 ^ 32'(id * 7919);
    end else begin
      data[127:96] = 32'(id);
      data[95:64]  = 32'(index);
      data[63:0]   = {32'(id * 2654435761), 32'(index * 40503)} ^ 64'h5A5A_0F0F_3C3C_9696;
    end
    return data;
  endfunction

  // Link partners: inputs
  int input_credits[NUM_PORTS][NUM_VCS];
  int input_packet[NUM_PORTS];
  int input_flit[NUM_PORTS];
  int sent_packets = 0;
  bit traffic_on = 1'b0;

  // Link partners: outputs
  int output_credits[NUM_PORTS][NUM_VCS];
  int output_returns[NUM_PORTS][NUM_VCS];
  int open_packet[NUM_PORTS][NUM_VCS];
  int open_flit[NUM_PORTS][NUM_VCS];
  int last_id[NUM_PORTS][NUM_PORTS][NUM_VCS][4];
  int received_packets = 0;

  // Control outputs must be known from two cycles into reset onwards. The
  // flit fields other than data are reset too, so they are held to the same
  // rule whether or not tx_valid is set.
  always @(negedge clk) begin
    if (x_check_on) begin
      if ((^{rx_credit, ready, tx_valid, apb_pready, apb_pslverr, irq}) === 1'bx) begin
        error($sformatf(
              "unknown control output: rx_credit %b ready %b tx_valid %b pready %b pslverr %b irq %b",
              rx_credit,
              ready,
              tx_valid,
              apb_pready,
              apb_pslverr,
              irq
              ));
      end
      if ((^{tx_head, tx_tail, tx_poison, tx_vc}) === 1'bx) begin
        error($sformatf("unknown flit field: tx_head %b tx_tail %b tx_poison %b tx_vc %b",
                        tx_head, tx_tail, tx_poison, tx_vc));
      end
    end
  end

  // Input side: count grants, send the next flit of each port's packet list
  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (links_on && rx_credit[port*NUM_VCS+vc] === 1'b1) input_credits[port][vc]++;
      end
    end

    rx_valid = '0;
    rx_head = '0;
    rx_tail = '0;
    rx_poison = '0;
    rx_vc = '0;
    rx_data = 'x;
    if (traffic_on) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int id;
        id = input_packet[port];
        while (id < packet_count && packet_source[id] != port) id++;
        input_packet[port] = id;
        if (id < packet_count && ready[port] && input_credits[port][packet_mclass[id]] > 0) begin
          input_credits[port][packet_mclass[id]]--;
          rx_valid[port] = 1'b1;
          rx_head[port] = (input_flit[port] == 0);
          rx_tail[port] = (input_flit[port] == packet_length[id] - 1);
          rx_vc[port] = 1'(packet_mclass[id]);
          rx_data[port*FLIT_W+:FLIT_W] = flit_data(id, input_flit[port]);
          if (trace_on && input_flit[port] == 0)
            $display("trace: cycle %0d packet %0d entered input %0d", cycle, id, port);
          if (input_flit[port] == packet_length[id] - 1) begin
            input_flit[port]   = 0;
            input_packet[port] = id + 1;
            sent_packets++;
          end else begin
            input_flit[port]++;
          end
        end
      end
    end
  end

  // Output side: check every flit against its packet, return credits one per cycle
  always @(negedge clk) begin
    tx_credit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (links_on && tx_valid[port] === 1'b1) begin
        int vc;
        logic [FLIT_W-1:0] data;
        vc   = int'(tx_vc[port]);
        data = tx_data[port*FLIT_W+:FLIT_W];
        if (output_credits[port][vc] == 0)
          error($sformatf("flit on output %0d VC %0d without a credit", port, vc));
        else output_credits[port][vc]--;
        output_returns[port][vc]++;

        if (tx_head[port]) begin
          int id;
          id = int'(data[127:96]);
          if (open_packet[port][vc] >= 0)
            error($sformatf("head on output %0d VC %0d inside a packet", port, vc));
          if (id < 0 || id >= packet_count || packet_seen[id] != 0) begin
            error($sformatf("unexpected or repeated packet %0d on output %0d", id, port));
            open_packet[port][vc] = -1;
          end else begin
            open_packet[port][vc] = id;
            open_flit[port][vc] = 0;
            packet_seen[id] = 1;
            if (packet_output[id] != port)
              error($sformatf("packet %0d on output %0d, expected %0d", id, port, packet_output[id]
                    ));
            if (packet_mclass[id] != vc)
              error($sformatf("packet %0d on VC %0d, expected %0d", id, vc, packet_mclass[id]));
            if (last_id[packet_source[id]][port][vc][packet_sclass[id]] > id) begin
              error($sformatf(
                    "packet %0d overtook packet %0d of its flow",
                    id,
                    last_id[packet_source[id]][port][vc][packet_sclass[id]]
                    ));
            end
            last_id[packet_source[id]][port][vc][packet_sclass[id]] = id;
          end
        end

        if (open_packet[port][vc] >= 0) begin
          int id;
          int index;
          id = open_packet[port][vc];
          index = open_flit[port][vc];
          if (data !== flit_data(id, index))
            error($sformatf("packet %0d flit %0d data %h", id, index, data));
          if (tx_tail[port] !== (index == packet_length[id] - 1))
            error($sformatf("packet %0d tail on flit %0d", id, index));
          if (tx_poison[port] !== 1'b0) error($sformatf("packet %0d poisoned", id));
          if (tx_tail[port]) begin
            if (trace_on) $display("trace: cycle %0d packet %0d left output %0d", cycle, id, port);
            open_packet[port][vc] = -1;
            received_packets++;
          end else begin
            open_flit[port][vc]++;
          end
        end else if (!tx_head[port]) begin
          error($sformatf("flit on output %0d VC %0d outside a packet", port, vc));
        end
      end

      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (links_on && ready[port] && output_returns[port][vc] > 0) begin
          tx_credit[port*NUM_VCS+vc] = 1'b1;
          output_returns[port][vc]--;
          output_credits[port][vc]++;
        end
      end
    end
  end

  // APB
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] write_data,
                            output logic [31:0] read_data);
    int waited;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? write_data : 'x;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    waited = 0;
    while (apb_pready !== 1'b1 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (apb_pready !== 1'b1) error($sformatf("no PREADY for 0x%04h", addr));
    if (apb_pslverr !== 1'b0) error($sformatf("PSLVERR for 0x%04h", addr));
    read_data = apb_prdata;
    if (trace_on) $display("trace: cycle %0d APB 0x%04h done after %0d waits", cycle, addr, waited);
    @(posedge clk);
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 'x;
    apb_pwrite = 'x;
    apb_pwdata = 'x;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, 32'h0, data);
  endtask

  initial begin
    logic [31:0] value;
    int ibuf_depth;
    int waited;
    bit x_only;

    x_only = $test$plusargs("x_only");
    trace_on = $test$plusargs("trace");

    // Reset with every data input unknown
    rst_n = 1'b0;
    partner_ready = '1;
    rx_valid = '0;
    rx_head = '0;
    rx_tail = '0;
    rx_poison = '0;
    rx_vc = '0;
    rx_data = 'x;
    tx_credit = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 'x;
    apb_paddr = 'x;
    apb_pwdata = 'x;
    apb_pstrb = 'x;
    apb_pprot = 'x;
    for (int port = 0; port < NUM_PORTS; port++) begin
      input_packet[port] = 0;
      input_flit[port]   = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        input_credits[port][vc] = 0;
        output_credits[port][vc] = 0;
        output_returns[port][vc] = DOWNSTREAM_CREDITS;
        open_packet[port][vc] = -1;
        for (int source = 0; source < NUM_PORTS; source++) begin
          for (int sclass = 0; sclass < 4; sclass++) last_id[source][port][vc][sclass] = -1;
        end
      end
    end

    repeat (2) @(negedge clk);
    x_check_on = 1'b1;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    links_on = 1'b1;

    waited = 0;
    while (ready !== '1 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (ready !== '1) error("ready not raised after reset");
    if (trace_on) $display("trace: cycle %0d ready", cycle);

    if (x_only) begin
      repeat (X_CHECK_CYCLES) @(negedge clk);
      $display("gate_reset_x: %s (%0d errors)", errors == 0 ? "PASS" : "FAIL", errors);
      $finish;
    end

    // Identity, then roles and the in-group table through a bank swap
    apb_read(ADDR_ID, value);
    if (value !== 32'h4B4C5652) error($sformatf("ID %h", value));
    apb_read(ADDR_PARAMS, value);
    if (value[7:0] !== 8'(NUM_PORTS) || value[15:8] !== 8'(NUM_VCS))
      error($sformatf("PARAMS %h", value));
    ibuf_depth = int'(value[31:16]);
    apb_write(ADDR_PORT_ROLE,
              32'((ROLE_LOCAL << 6) | (ROLE_LOCAL << 4) | (ROLE_TERMINAL << 2) | ROLE_TERMINAL));
    apb_write(ADDR_INGROUP_TABLE + 16'd4, 32'h42);
    apb_write(ADDR_INGROUP_TABLE + 16'd8, 32'h43);
    apb_write(ADDR_CTRL, 32'h100);
    apb_read(ADDR_STATUS, value);
    if (value[0] !== 1'b1) error("bank swap not taken");

    // Terminal sources reach every output, local sources the terminals
    for (int round = 0; round < 2; round++) begin
      for (int source = 0; source < 2; source++) begin
        add_packet(source, address(0, 0, 0), 1 + round, round, source);
        add_packet(source, address(0, 0, 1), 3, 1 - round, 2);
        add_packet(source, address(0, 1, 0), 4 - round, round, 3);
        add_packet(source, address(0, 2, 5), 2, 1, round);
      end
      for (int source = 2; source < NUM_PORTS; source++) begin
        add_packet(source, address(0, 0, 0), 5, source - 2, 1);
        add_packet(source, address(0, 0, 1), 1, round, 0);
      end
    end
    add_packet(0, address(0, 0, 1), 33, 0, 3);
    add_packet(3, address(0, 0, 0), 33, 1, 2);

    // The partners run on the falling edge, so the traffic starts and the
    // count is read on the rising edge. At the falling edge the order of the
    // processes decides, and Icarus and Verilator took it differently.
    @(posedge clk);
    traffic_on = 1'b1;

    waited = 0;
    while (received_packets < packet_count && waited < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);

    // Every packet once, every credit back
    for (int id = 0; id < packet_count; id++) begin
      if (packet_seen[id] == 0)
        error(
            $sformatf(
            "packet %0d from %0d to output %0d never left", id, packet_source[id], packet_output[id]
            ));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        apb_read(ADDR_ALLOTMENT + 16'(4 * (8 * port + vc)), value);
        if (input_credits[port][vc] != int'(value[8:0])) begin
          error($sformatf(
                "input %0d VC %0d holds %0d credits, allotment %0d",
                port,
                vc,
                input_credits[port][vc],
                value[8:0]
                ));
        end
        if (open_packet[port][vc] >= 0)
          error($sformatf("output %0d VC %0d left inside a packet", port, vc));
      end
    end

    $display("gate_routes: %0d of %0d packets, input buffer %0d flits, %0d cycles",
             received_packets, packet_count, ibuf_depth, cycle);
    $display("gate_routes: %s (%0d errors)", errors == 0 ? "PASS" : "FAIL", errors);
    $finish;
  end

endmodule
