// Two-port RAM wrapper, one read port and one write port
//
// Read data is registered and holds until the next read, and a read of the
// address being written returns the old word. Arrays over 4,096 bits are
// tiled from ASAP7 register-file macros when KLV_ASAP7_MACROS is defined,
// and everything else is an array of flops. The macro type is the one whose
// tiling, with the placement halo, takes the least area.
module klv_ram_1r1w #(
    parameter  int DEPTH  = 16,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

`ifdef KLV_ASAP7_MACROS
  localparam int MACRO_MIN_BITS = 4097;
  localparam bit USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);

  // Macro types: fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46
  localparam int NUM_TYPES = 3;
  localparam klv_pkg::macro_table_t TYPE_DEPTH = '{128, 64, 32, 0};
  localparam klv_pkg::macro_table_t TYPE_WIDTH = '{64, 64, 46, 0};
  localparam klv_pkg::macro_table_t TYPE_X_NM = '{8360, 8360, 6080, 0};
  localparam klv_pkg::macro_table_t TYPE_Y_NM = '{33600, 28000, 16800, 0};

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

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_addr];
      end
    end

  end

`ifdef KLV_ASAP7_MACROS
  if (USE_MACROS) begin : g_macros

    logic [MACRO_ADDR_W-1:0]               write_macro_addr;
    logic [MACRO_ADDR_W-1:0]               read_macro_addr;
    logic [       ROW_W-1:0]               write_row;
    logic [       ROW_W-1:0]               read_row;
    logic [       ROW_W-1:0]               read_row_q;
    logic [    PADDED_W-1:0]               write_data_padded;
    logic [        ROWS-1:0][PADDED_W-1:0] row_read_data;

    // Address split
    assign write_macro_addr  = MACRO_ADDR_W'(write_addr);
    assign read_macro_addr   = MACRO_ADDR_W'(read_addr);
    assign write_data_padded = PADDED_W'(write_data);

    if (ROWS > 1) begin : g_row_select
      assign write_row = ROW_W'(write_addr[ADDR_W-1:MACRO_ADDR_W]);
      assign read_row  = ROW_W'(read_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // The macros hold their outputs while not read, so the registered row
    // select alone keeps read_data stable between reads. It needs no reset
    // because read_data means nothing before the first read.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // pad bits above WIDTH are never read
    logic [PADDED_W-1:0] read_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    assign read_data_padded = row_read_data[read_row_q];
    assign read_data = read_data_padded[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_enable && (write_row == ROW_W'(row));
      assign row_read  = read_enable && (read_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * MACRO_WIDTH;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_read_data[row][LSB+:MACRO_WIDTH]),
              .raddr_in (read_macro_addr),
              .ren_in   (row_read),
              .rclk     (clk),
              .wdata_in (write_data_padded[LSB+:MACRO_WIDTH]),
              .waddr_in (write_macro_addr),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wen_in   (row_write),
              .wclk     (clk)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_read_data[row][LSB+:MACRO_WIDTH]),
              .raddr_in (read_macro_addr),
              .ren_in   (row_read),
              .rclk     (clk),
              .wdata_in (write_data_padded[LSB+:MACRO_WIDTH]),
              .waddr_in (write_macro_addr),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wen_in   (row_write),
              .wclk     (clk)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(row_read_data[row][LSB+:MACRO_WIDTH]),
              .raddr_in (read_macro_addr),
              .ren_in   (row_read),
              .rclk     (clk),
              .wdata_in (write_data_padded[LSB+:MACRO_WIDTH]),
              .waddr_in (write_macro_addr),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .wen_in   (row_write),
              .wclk     (clk)
          );
        end
      end
    end

  end
`endif

endmodule
