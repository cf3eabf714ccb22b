// Subswitch crossbar and column channel registers
module klv_crossbar
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Switch grants, one cycle ahead of the row buffer read data
    input logic [TILE_ROWS-1:0]            column_valid,
    input logic [TILE_ROWS-1:0][COL_W-1:0] column_source,

    // Flits read out of the row buffers, with the stamps of their heads
    input int_flit_t [TILE_COLS-1:0] row_flit,
    input stamp_t    [TILE_COLS-1:0] row_stamp,

    // Column channels
    output logic      [TILE_ROWS-1:0] colch_valid,
    output int_flit_t [TILE_ROWS-1:0] colch_flit,
    output stamp_t    [TILE_ROWS-1:0] colch_stamp
);

  localparam int CONTROL_W = $bits(int_flit_t) - FLIT_W;

  logic   [TILE_ROWS-1:0]                select_valid_q;
  logic   [TILE_ROWS-1:0][    COL_W-1:0] select_source_q;
  logic   [TILE_ROWS-1:0]                colch_valid_q;
  logic   [TILE_ROWS-1:0][CONTROL_W-1:0] colch_control_q;
  logic   [TILE_ROWS-1:0][   FLIT_W-1:0] colch_data_q;
  stamp_t [TILE_ROWS-1:0]                colch_stamp_q;

  // Grant register, lines up with the registered read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q  <= '0;
      select_source_q <= '0;
    end else begin
      select_valid_q  <= column_valid;
      select_source_q <= column_source;
    end
  end

  // Column outputs
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_column
    int_flit_t selected;

    assign selected = row_flit[select_source_q[row]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        colch_valid_q[row] <= 1'b0;
      end else begin
        colch_valid_q[row] <= select_valid_q[row];
      end
    end

    // The data field is the low end of the packed flit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        colch_control_q[row] <= '0;
      end else if (select_valid_q[row]) begin
        colch_control_q[row] <= selected[$bits(int_flit_t)-1:FLIT_W];
      end
    end

    always_ff @(posedge clk) begin
      if (select_valid_q[row]) begin
        colch_data_q[row] <= selected.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        colch_stamp_q[row] <= '0;
      end else if (select_valid_q[row]) begin
        colch_stamp_q[row] <= row_stamp[select_source_q[row]];
      end
    end

    assign colch_flit[row] = int_flit_t'({colch_control_q[row], colch_data_q[row]});
  end

  assign colch_valid = colch_valid_q;
  assign colch_stamp = colch_stamp_q;

endmodule
