// Unit test of the FIFO and both RAM wrappers, flop and macro builds
module tb_klv_fifo_ram;

  localparam int CYCLES = 20000;
  localparam int MAX_WIDTH = 512;

  // Sizes chosen to reach every macro type under KLV_ASAP7_MACROS
  localparam int NUM_TWO_PORT = 4;
  localparam int TWO_PORT_DEPTH[NUM_TWO_PORT] = '{16, 256, 16, 64};
  localparam int TWO_PORT_WIDTH[NUM_TWO_PORT] = '{8, 70, 300, 128};
  localparam int NUM_ONE_PORT = 4;
  localparam int ONE_PORT_DEPTH[NUM_ONE_PORT] = '{16, 1024, 64, 256};
  localparam int ONE_PORT_WIDTH[NUM_ONE_PORT] = '{16, 16, 100, 512};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  function automatic logic [MAX_WIDTH-1:0] random_word();
    logic [MAX_WIDTH-1:0] word;
    for (int i = 0; i < MAX_WIDTH / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  // FIFOs
  localparam int NUM_FIFOS = 2;
  localparam int FIFO_DEPTH[NUM_FIFOS] = '{5, 1};
  localparam int FIFO_WIDTH = 16;

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo
    localparam int DEPTH = FIFO_DEPTH[f];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic push;
    logic [FIFO_WIDTH-1:0] push_data;
    logic pop;
    logic [FIFO_WIDTH-1:0] pop_data;
    logic full;
    logic empty;
    logic [COUNT_W-1:0] count;
    logic [FIFO_WIDTH-1:0] model[$];

    klv_fifo #(
        .WIDTH(FIFO_WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .pop      (pop),
        .pop_data (pop_data),
        .full     (full),
        .empty    (empty),
        .count    (count)
    );

    initial begin
      push = 1'b0;
      pop = 1'b0;
      push_data = '0;
      wait (running);
      while (running) begin
        @(negedge clk);
        if (int'(count) != model.size() || empty != (model.size() == 0) ||
            full != (model.size() == DEPTH)) begin
          errors++;
          $display("%0t fifo %0d: count %0d full %b empty %b, model holds %0d", $time, f, count,
                   full, empty, model.size());
        end else if (!empty && pop_data !== model[0]) begin
          errors++;
          $display("%0t fifo %0d: front %h, expected %h", $time, f, pop_data, model[0]);
        end
        push = !full && ($urandom_range(9) < 6);
        pop = !empty && ($urandom_range(9) < 5);
        push_data = FIFO_WIDTH'($urandom());
        @(posedge clk);
        if (pop) void'(model.pop_front());
        if (push) model.push_back(push_data);
      end
    end
  end

  // Two-port RAMs
  for (genvar r = 0; r < NUM_TWO_PORT; r++) begin : g_two_port
    localparam int DEPTH = TWO_PORT_DEPTH[r];
    localparam int WIDTH = TWO_PORT_WIDTH[r];
    localparam int ADDR_W = $clog2(DEPTH);

    logic write_enable;
    logic [ADDR_W-1:0] write_addr;
    logic [WIDTH-1:0] write_data;
    logic read_enable;
    logic [ADDR_W-1:0] read_addr;
    logic [WIDTH-1:0] read_data;
    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;

    klv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (read_data)
    );

    initial begin
      write_enable = 1'b0;
      read_enable = 1'b0;
      write_addr = '0;
      read_addr = '0;
      write_data = '0;
      expected_known = 1'b0;
      wait (running);
      while (running) begin
        @(negedge clk);
        if (expected_known && read_data !== expected) begin
          errors++;
          $display("%0t ram_1r1w %0d: read %h, expected %h", $time, r, read_data, expected);
        end
        write_enable = ($urandom_range(1) == 0);
        write_addr = ADDR_W'($urandom());
        write_data = WIDTH'(random_word());
        read_enable = ($urandom_range(2) == 0);
        read_addr = ($urandom_range(3) == 0) ? write_addr : ADDR_W'($urandom());
        @(posedge clk);
        if (read_enable) begin
          expected_known = written[read_addr];
          expected = model[read_addr];
        end
        if (write_enable) begin
          model[write_addr]   = write_data;
          written[write_addr] = 1'b1;
        end
      end
    end
  end

  // Single-port RAMs
  for (genvar r = 0; r < NUM_ONE_PORT; r++) begin : g_one_port
    localparam int DEPTH = ONE_PORT_DEPTH[r];
    localparam int WIDTH = ONE_PORT_WIDTH[r];
    localparam int ADDR_W = $clog2(DEPTH);

    logic enable;
    logic write_enable;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] write_data;
    logic [WIDTH-1:0] read_data;
    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;

    klv_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (enable),
        .write_enable(write_enable),
        .addr        (addr),
        .write_data  (write_data),
        .read_data   (read_data)
    );

    initial begin
      enable = 1'b0;
      write_enable = 1'b0;
      addr = '0;
      write_data = '0;
      expected_known = 1'b0;
      wait (running);
      while (running) begin
        @(negedge clk);
        if (expected_known && read_data !== expected) begin
          errors++;
          $display("%0t ram_1rw %0d: read %h, expected %h", $time, r, read_data, expected);
        end
        enable = ($urandom_range(3) != 0);
        write_enable = ($urandom_range(1) == 0);
        addr = ADDR_W'($urandom());
        write_data = WIDTH'(random_word());
        @(posedge clk);
        if (enable && write_enable) begin
          model[addr]   = write_data;
          written[addr] = 1'b1;
        end else if (enable) begin
          expected_known = written[addr];
          expected = model[addr];
        end
      end
    end
  end

  initial begin
    void'($urandom(32'd20250102));
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    repeat (CYCLES) @(posedge clk);
    running = 1'b0;
    @(negedge clk);
    if (errors == 0) begin
      $display("PASS tb_klv_fifo_ram");
    end else begin
      $display("FAIL tb_klv_fifo_ram: %0d errors", errors);
    end
    $finish;
  end

endmodule
