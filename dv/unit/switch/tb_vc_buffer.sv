// Random push and pop against per-queue reference queues
module tb_vc_buffer #(
    parameter int DEPTH       = 8,
    parameter int NUM_QUEUES  = 4,
    parameter bit READ_BYPASS = 1'b1
);

  localparam int WIDTH = 32;
  localparam int META_W = 12;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 20000;

  logic                               clk;
  logic                               rst_n;
  logic                               write_valid;
  logic [   QUEUE_W-1:0]              write_queue;
  logic [    META_W-1:0]              write_meta;
  logic [     WIDTH-1:0]              write_data;
  logic [NUM_QUEUES-1:0]              front_valid;
  logic [NUM_QUEUES-1:0][ META_W-1:0] front_meta;
  logic                               read_valid;
  logic [   QUEUE_W-1:0]              read_queue;
  logic [     WIDTH-1:0]              read_data;
  logic [    META_W-1:0]              read_meta;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] occupancy;

  klv_vc_buffer #(
      .DEPTH      (DEPTH),
      .NUM_QUEUES (NUM_QUEUES),
      .WIDTH      (WIDTH),
      .META_W     (META_W),
      .READ_BYPASS(READ_BYPASS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_queue(write_queue),
      .write_meta (write_meta),
      .write_data (write_data),
      .front_valid(front_valid),
      .front_meta (front_meta),
      .read_valid (read_valid),
      .read_queue (read_queue),
      .read_data  (read_data),
      .read_meta  (read_meta),
      .occupancy  (occupancy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic [WIDTH-1:0] model         [NUM_QUEUES][$];
  logic [WIDTH-1:0] expected_data;
  logic             expect_read;
  int               errors;
  int               reads;
  int               bypasses;
  int               held;

  initial begin
    errors = 0;
    reads = 0;
    bypasses = 0;
    expect_read = 1'b0;
    write_valid = 1'b0;
    read_valid = 1'b0;
    write_queue = '0;
    read_queue = '0;
    write_meta = '0;
    write_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check last cycle's read
      if (expect_read) begin
        if (read_data !== expected_data || read_meta !== META_W'(expected_data)) begin
          $display("ERROR cycle %0d: read %h meta %h expected %h", cycle, read_data, read_meta,
                   expected_data);
          errors++;
        end
      end
      expect_read = 1'b0;

      // Fronts and occupancy
      held = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held += model[q].size();
        if (int'(occupancy[q]) != model[q].size()) begin
          $display("ERROR cycle %0d: queue %0d occupancy %0d expected %0d", cycle, q, occupancy[q],
                   model[q].size());
          errors++;
        end
      end

      // Stimulus
      write_valid = (held < DEPTH) && ($urandom_range(0, 99) < 60);
      write_queue = QUEUE_W'($urandom_range(0, NUM_QUEUES - 1));
      write_data  = WIDTH'($urandom());
      write_meta  = META_W'(write_data);
      read_queue  = QUEUE_W'($urandom_range(0, NUM_QUEUES - 1));
      #0.1;
      read_valid = front_valid[read_queue] && ($urandom_range(0, 99) < 55);
      if ((held == DEPTH || !READ_BYPASS) && model[read_queue].size() == 0) begin
        read_valid = 1'b0;
      end
      #0.1;

      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic expected_valid;
        expected_valid = (model[q].size() != 0) || (write_valid && write_queue == QUEUE_W'(q));
        if (front_valid[q] !== expected_valid) begin
          $display("ERROR cycle %0d: queue %0d front_valid %b", cycle, q, front_valid[q]);
          errors++;
        end else if (expected_valid) begin
          logic [WIDTH-1:0] front;
          front = (model[q].size() != 0) ? model[q][0] : write_data;
          if (front_meta[q] !== META_W'(front)) begin
            $display("ERROR cycle %0d: queue %0d front_meta %h expected %h", cycle, q,
                     front_meta[q], META_W'(front));
            errors++;
          end
        end
      end

      if (write_valid) begin
        model[write_queue].push_back(write_data);
      end
      if (read_valid) begin
        if (model[read_queue].size() == 1 && write_valid && write_queue == read_queue) begin
          bypasses++;
        end
        expected_data = model[read_queue].pop_front();
        expect_read   = 1'b1;
        reads++;
      end
    end

    if (errors == 0 && reads > CYCLES / 4) begin
      $display("PASS tb_vc_buffer: %0d reads, %0d pass-through", reads, bypasses);
    end else begin
      $display("FAIL tb_vc_buffer: %0d errors, %0d reads", errors, reads);
    end
    $finish;
  end

endmodule
