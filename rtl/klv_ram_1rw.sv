// Single-port RAM wrapper
//
// One access per cycle, a write when write_enable is high and a read
// otherwise. Read data is registered and holds until the next read. Arrays
// over 4,096 bits are tiled from ASAP7 single-port fakeram macros when
// KLV_ASAP7_MACROS is defined, with the macro type that takes the least area
// including the placement halo, and everything else is an array of flops.
module klv_ram_1rw #(
    parameter  int DEPTH  = 16,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifdef KLV_ASAP7_MACROS
  localparam int MACRO_MIN_BITS = 4097;
  localparam bit USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);

  // Macro types: fakeram7_64x21, fakeram7_256x32, fakeram7_2048x39,
  // fakeram7_256x256
  localparam int NUM_TYPES = 4;
  localparam klv_pkg::macro_table_t TYPE_DEPTH = '{64, 256, 2048, 256};
  localparam klv_pkg::macro_table_t TYPE_WIDTH = '{21, 32, 39, 256};
  localparam klv_pkg::macro_table_t TYPE_X_NM = '{5510, 8360, 20330, 33250};
  localparam klv_pkg::macro_table_t TYPE_Y_NM = '{11200, 42000, 166600, 84000};

  localparam int KIND = klv_pkg::macro_pick(
      DEPTH, WIDTH, NUM_TYPES, TYPE_DEPTH, TYPE_WIDTH, TYPE_X_NM, TYPE_Y_NM
  );
  localparam int MACRO_DEPTH = int'(TYPE_DEPTH[KIND]);
  localparam int MACRO_WIDTH = int'(TYPE_WIDTH[KIND]);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  logic read_enable;

  assign read_enable = enable && !write_enable;

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        memory[addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[addr];
      end
    end

  end

`ifdef KLV_ASAP7_MACROS
  if (USE_MACROS) begin : g_macros

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [       ROW_W-1:0]               row_select;
    logic [       ROW_W-1:0]               read_row_q;
    logic [    PADDED_W-1:0]               write_data_padded;
    logic [        ROWS-1:0][PADDED_W-1:0] row_read_data;

    // Address split
    assign macro_addr        = MACRO_ADDR_W'(addr);
    assign write_data_padded = PADDED_W'(write_data);

    if (ROWS > 1) begin : g_row_select
      assign row_select = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // The macros hold their outputs while not read, so the registered row
    // select alone keeps read_data stable between reads. It needs no reset
    // because read_data means nothing before the first read.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= row_select;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // pad bits above WIDTH are never read
    logic [PADDED_W-1:0] read_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    assign read_data_padded = row_read_data[read_row_q];
    assign read_data = read_data_padded[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * MACRO_WIDTH;

        if (KIND == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .rd_out (row_read_data[row][LSB+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write_enable),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else if (KIND == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (row_read_data[row][LSB+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write_enable),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else if (KIND == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (row_read_data[row][LSB+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write_enable),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (row_read_data[row][LSB+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write_enable),
              .wd_in  (write_data_padded[LSB+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end
      end
    end

  end
`endif

endmodule
