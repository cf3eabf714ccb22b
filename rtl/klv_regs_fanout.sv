// Distribution between the register block and the tile array
//
// The global configuration and the table writes are registered once per row
// and once per tile, so every tile sees a change on the same cycle, two
// cycles after the register block. Counter requests take the row register
// only, because the counter bank of each tile registers them again. Each row
// returns the reply of the requested column through a register of its own.
module klv_regs_fanout
  import klv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register block side
    input  cfg_global_t                                     cfg_global,
    input  logic                                            cfg_update,
    input  table_write_t                                    table_write,
    input  counter_request_t                                counter_request,
    output logic             [TILE_ROWS-1:0][COUNTER_W-1:0] counter_row_value,

    // Tile side
    output cfg_global_t      [NUM_PORTS-1:0]                tile_cfg_global,
    output table_write_t     [NUM_PORTS-1:0]                tile_table_write,
    output counter_request_t [TILE_ROWS-1:0]                row_counter_request,
    input  logic             [NUM_PORTS-1:0][COUNTER_W-1:0] counter_value
);

  // The bank registers the request at the end of the cycle after the row
  // stage, samples in the next and has the sum registered one later
  localparam int REPLY_DELAY = 3;

  cfg_global_t      [TILE_ROWS-1:0]                  row_cfg_q;
  logic             [TILE_ROWS-1:0]                  row_update_q;
  table_write_t     [TILE_ROWS-1:0]                  row_table_write_q;
  counter_request_t [TILE_ROWS-1:0]                  row_request_q;
  logic             [TILE_ROWS-1:0][REPLY_DELAY-1:0] row_reply_due_q;

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
    // Row stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_cfg_q[row] <= CFG_GLOBAL_RESET;
      end else if (cfg_update) begin
        row_cfg_q[row] <= cfg_global;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_update_q[row]            <= 1'b0;
        row_table_write_q[row].valid <= 1'b0;
        row_request_q[row].valid     <= 1'b0;
      end else begin
        row_update_q[row]            <= cfg_update;
        row_table_write_q[row].valid <= table_write.valid;
        row_request_q[row].valid     <= counter_request.valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_table_write_q[row].ingroup <= 1'b0;
        row_table_write_q[row].index   <= '0;
        row_table_write_q[row].data    <= '0;
      end else if (table_write.valid) begin
        row_table_write_q[row].ingroup <= table_write.ingroup;
        row_table_write_q[row].index   <= table_write.index;
        row_table_write_q[row].data    <= table_write.data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_request_q[row].clear <= 1'b0;
        row_request_q[row].port  <= '0;
        row_request_q[row].index <= '0;
      end else if (counter_request.valid) begin
        row_request_q[row].clear <= counter_request.clear;
        row_request_q[row].port  <= counter_request.port;
        row_request_q[row].index <= counter_request.index;
      end
    end

    assign row_counter_request[row] = row_request_q[row];

    // Tile stage
    for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
      localparam int Port = row * TILE_COLS + col;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tile_cfg_global[Port] <= CFG_GLOBAL_RESET;
        end else if (row_update_q[row]) begin
          tile_cfg_global[Port] <= row_cfg_q[row];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tile_table_write[Port].valid <= 1'b0;
        end else begin
          tile_table_write[Port].valid <= row_table_write_q[row].valid;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tile_table_write[Port].ingroup <= 1'b0;
          tile_table_write[Port].index   <= '0;
          tile_table_write[Port].data    <= '0;
        end else if (row_table_write_q[row].valid) begin
          tile_table_write[Port].ingroup <= row_table_write_q[row].ingroup;
          tile_table_write[Port].index   <= row_table_write_q[row].index;
          tile_table_write[Port].data    <= row_table_write_q[row].data;
        end
      end
    end

    // Counter reply of the requested column
    logic [COL_W-1:0] reply_column;

    assign reply_column = row_request_q[row].port[COL_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_reply_due_q[row] <= '0;
      end else begin
        row_reply_due_q[row] <= {row_reply_due_q[row][REPLY_DELAY-2:0], row_request_q[row].valid};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_row_value[row] <= '0;
      end else if (row_reply_due_q[row][REPLY_DELAY-1]) begin
        counter_row_value[row] <= counter_value[row*TILE_COLS+int'(reply_column)];
      end
    end
  end

endmodule
