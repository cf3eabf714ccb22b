// Random run of the formal harnesses with their concurrent assertions bound
module klv_formal_sim;

  localparam int CYCLES = 20000;
  localparam int RESET_CYCLES = 4;

  logic clk;
  logic rst_n;

  logic buffer_write_request;
  logic buffer_write_queue;
  logic buffer_write_meta;
  logic [1:0] buffer_write_data;
  logic buffer_read_request;
  logic buffer_read_queue;
  logic buffer_track_first;
  logic buffer_track_second;

  logic [3:0] arbiter_request;
  logic arbiter_advance;

  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_tail;
  logic [klv_pkg::NUM_VCS-1:0] output_drain;
  logic [klv_pkg::NUM_VCS-1:0] output_return_credit;
  logic output_link_request;
  klv_pkg::sclass_t [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_class;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::REQCOUNT_W-1:0] output_reqcount;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("klv_formal_sim: %0d cycles PASS", CYCLES);
    $finish;
  end

  // Stimulus, changed away from the sampling edge
  always @(negedge clk) begin
    buffer_write_request <= 1'($urandom);
    buffer_write_queue <= 1'($urandom);
    buffer_write_meta <= 1'($urandom);
    buffer_write_data <= 2'($urandom);
    buffer_read_request <= ($urandom % 4) != 0;
    buffer_read_queue <= 1'($urandom);
    buffer_track_first <= ($urandom % 8) == 0;
    buffer_track_second <= ($urandom % 4) == 0;
    arbiter_request <= 4'($urandom) & 4'($urandom);
    arbiter_advance <= ($urandom % 3) != 0;
    output_arrive <= $bits(output_arrive)'($urandom);
    output_arrive_tail <= $bits(
        output_arrive_tail
    )'($urandom) & $bits(
        output_arrive_tail
    )'($urandom);
    output_drain <= $bits(output_drain)'($urandom);
    output_return_credit <= $bits(output_return_credit)'($urandom);
    output_link_request <= ($urandom % 64) != 0;
    output_arrive_class <= $bits(output_arrive_class)'($urandom);
    for (int k = 0; k < klv_pkg::TILE_ROWS; k++) begin
      for (int w = 0; w < klv_pkg::NUM_VCS; w++) begin
        output_reqcount[k][w] <= klv_pkg::REQCOUNT_W'($urandom % (klv_pkg::TILE_COLS + 1));
      end
    end
  end

  klv_formal_vc_buffer u_vc_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_request(buffer_write_request),
      .write_queue  (buffer_write_queue),
      .write_meta   (buffer_write_meta),
      .write_data   (buffer_write_data),
      .read_request (buffer_read_request),
      .read_queue   (buffer_read_queue),
      .track_first  (buffer_track_first),
      .track_second (buffer_track_second)
  );

  klv_formal_rr_arbiter u_rr_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arbiter_request),
      .advance(arbiter_advance)
  );

  klv_formal_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_request (1'b1),
      .arrive       (output_arrive),
      .arrive_tail  (output_arrive_tail),
      .drain        (output_drain),
      .return_credit(output_return_credit),
      .arrive_class (output_arrive_class),
      .reqcount     (output_reqcount)
  );

  klv_formal_output #(
      .LINK_TOGGLE(1'b1)
  ) u_output_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_request (output_link_request),
      .arrive       (output_arrive),
      .arrive_tail  (output_arrive_tail),
      .drain        (output_drain),
      .return_credit(output_return_credit),
      .arrive_class (output_arrive_class),
      .reqcount     (output_reqcount)
  );

endmodule
