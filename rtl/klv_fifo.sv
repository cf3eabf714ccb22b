// Flop FIFO with first-word fall-through
//
// The front entry is read straight from the storage flops, so pop_data is
// valid whenever empty is low. A push when full or a pop when empty is a
// caller error, which the checker flags, and the FIFO ignores it.
module klv_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] storage_q   [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push_accept;
  logic               pop_accept;

  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // Storage
  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = storage_q[read_ptr_q];

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push_accept) begin
      write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop_accept) begin
      read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + PTR_W'(1);
    end
  end

  // Occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_accept != pop_accept) begin
      count_q <= push_accept ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  assign count = count_q;
  assign full  = (count_q == COUNT_W'(DEPTH));
  assign empty = (count_q == '0);

endmodule
