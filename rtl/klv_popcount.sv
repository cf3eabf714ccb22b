// Population count as a balanced adder tree
module klv_popcount #(
    parameter  int N       = 8,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic [      N-1:0] in,
    output logic [COUNT_W-1:0] count
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 2 ** LEVELS;

  // Level l holds LEAVES >> l partial sums of l + 1 bits
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    localparam int SUM_W = level + 1;

    logic [NODES-1:0][SUM_W-1:0] partial;

    if (level == 0) begin : g_leaves
      assign partial = LEAVES'(in);
    end else begin : g_adders
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign partial[node] = SUM_W'(g_level[level-1].partial[2*node]) +
            SUM_W'(g_level[level-1].partial[2*node+1]);
      end
    end
  end

  assign count = COUNT_W'(g_level[LEVELS].partial[0]);

endmodule
