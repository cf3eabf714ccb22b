// Column channel framing and column buffer space checks
module klv_tile_output_checker
  import klv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [TILE_ROWS-1:0]                              write_valid,
    input vc_t  [TILE_ROWS-1:0]                              write_vc,
    input logic [TILE_ROWS-1:0]                              write_head,
    input logic [TILE_ROWS-1:0]                              write_tail,
    input logic [TILE_ROWS-1:0][NUM_VCS-1:0][CBUF_CNT_W-1:0] occupancy
);

  logic                              in_reset;
  int                                held     [TILE_ROWS];
  logic [TILE_ROWS-1:0][NUM_VCS-1:0] open_q;

  assign in_reset = !rst_n;

  always_comb begin
    for (int k = 0; k < TILE_ROWS; k++) begin
      held[k] = 0;
      for (int w = 0; w < NUM_VCS; w++) begin
        held[k] += int'(occupancy[k][w]);
      end
    end
  end

  // Packets open on each column VC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int k = 0; k < TILE_ROWS; k++) begin
        if (write_valid[k]) begin
          open_q[k][write_vc[k]] <= !write_tail[k];
        end
      end
    end
  end

  for (genvar k = 0; k < TILE_ROWS; k++) begin : g_row
    no_overflow :
    assert property (@(posedge clk) disable iff (in_reset) write_valid[k] |-> held[k] < CBUF_DEPTH)
    else $error("column buffer %0d written while full", k);

    head_starts_packet :
    assert property (@(posedge clk) disable iff (in_reset)
        write_valid[k] && write_head[k] |-> !open_q[k][write_vc[k]])
    else $error("column channel %0d: head on VC %0d inside a packet", k, write_vc[k]);

    body_inside_packet :
    assert property (@(posedge clk) disable iff (in_reset)
        write_valid[k] && !write_head[k] |-> open_q[k][write_vc[k]])
    else $error("column channel %0d: body on VC %0d with no packet", k, write_vc[k]);
  end

endmodule

bind klv_tile_output klv_tile_output_checker u_tile_output_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(colch_valid_s9_q),
    .write_vc   (colch_vc_s9_q),
    .write_head (colch_head_s9_q),
    .write_tail (colch_tail_s9_q),
    .occupancy  (occupancy)
);
