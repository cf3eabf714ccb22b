// Masked round-robin arbiter
//
// We grant the lowest requesting index strictly above the pointer, and wrap
// to the lowest requesting index when there is none. The pointer is held as
// a mask of the indices above the last winner, so a grant is two prefix-OR
// trees and a select. The pointer moves to the winner only on advance, which
// lets the caller keep a grant for a whole packet.
module klv_rr_arbiter #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  // Bit i set when any of bits 0 to i is set, in log2(N) levels
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] vector);
    logic [N-1:0] covered;
    covered = vector;
    for (int span = 1; span < N; span = span * 2) begin
      covered = covered | (covered << span);
    end
    return covered;
  endfunction

  // Shift up by one, also for N of 1
  function automatic logic [N-1:0] shift_up(input logic [N-1:0] vector);
    return N'({vector, 1'b0});
  endfunction

  function automatic logic [N-1:0] lowest_one(input logic [N-1:0] vector);
    return vector & ~shift_up(prefix_or(vector));
  endfunction

  // Indices whose binary number has a given bit set
  function automatic logic [N-1:0] index_bit_mask(input int index_bit);
    logic [N-1:0] mask;
    for (int i = 0; i < N; i++) begin
      mask[i] = ((i >> index_bit) & 1) == 1;
    end
    return mask;
  endfunction

  logic [N-1:0] above_pointer_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] above_grant;

  // Selection
  assign masked_req  = req & above_pointer_q;
  assign grant       = (|masked_req) ? lowest_one(masked_req) : lowest_one(req);
  assign grant_valid = |req;

  for (genvar index_bit = 0; index_bit < INDEX_W; index_bit++) begin : g_index
    assign grant_index[index_bit] = |(grant & index_bit_mask(index_bit));
  end

  // Pointer, reset to N-1 so that index 0 wins first
  assign above_grant = shift_up(prefix_or(grant));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_pointer_q <= '0;
    end else if (advance && grant_valid) begin
      above_pointer_q <= above_grant;
    end
  end

endmodule
