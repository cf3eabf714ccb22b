// Head wait from the input-queue front to tx, split by the point where it was spent

module klv_tb_age_probe
  import klv_pkg::*;
  import klv_tb_model_pkg::*;
  import klv_tb_sb_pkg::*;
(
    input logic                             clk,
    input logic      [      NUM_PORTS-1:0] rx_valid,
    input logic      [      NUM_PORTS-1:0] rx_head,
    input logic      [      NUM_PORTS-1:0] tx_valid,
    input logic      [      NUM_PORTS-1:0] tx_head,
    input logic      [      NUM_PORTS-1:0] tx_tail,
    input logic      [NUM_PORTS-1:0][FLIT_W-1:0] rx_data,
    input logic      [NUM_PORTS-1:0][FLIT_W-1:0] tx_data,
    input logic                             input_rowbus_valid [TILE_ROWS][TILE_COLS],
    input int_flit_t                        input_rowbus_flit  [TILE_ROWS][TILE_COLS],
    input logic      [      TILE_ROWS-1:0] subsw_colch_valid  [TILE_ROWS][TILE_COLS],
    input int_flit_t [      TILE_ROWS-1:0] subsw_colch_flit   [TILE_ROWS][TILE_COLS]
);
  localparam int Stages = 7;

  // A flit picked from the input buffer reaches the row bus at most this many cycles later
  localparam int PickToRowBus = 3;

  // The probe runs while a test has age_wait_on set or +AGE_TRACE=N is given. With N it
  // prints each head that waited more than N cycles as an AGE_TRACE line, and the maxima
  // of every point each 10,000 cycles as AGE_MAX.
  int limit = 0;
  bit trace = 1'b0;
  int cycle = 0;

  // Event cycles per packet: 0 rx head, 1 row bus head, 2 row-buffer front,
  // 3 column channel head, 4 column-buffer front, 5 tx head, 6 input queue front
  int at[int][Stages];

  // Last tail of each input queue and output on the row bus, with its head's arrival on rx
  // (-1 for a packet that arrived before the probe ran)
  int input_tail[NUM_PORTS][NUM_VCS][NUM_SCLASSES][NUM_PORTS][NUM_VCS];
  int input_tail_arrival[NUM_PORTS][NUM_VCS][NUM_SCLASSES][NUM_PORTS][NUM_VCS];
  int input_open_arrival[NUM_PORTS][NUM_VCS][NUM_SCLASSES][NUM_PORTS][NUM_VCS];

  // Last tail to leave the other queues, and heads served per point so far
  int rowbuf_tail[NUM_PORTS][NUM_VCS];
  int colbuf_tail[NUM_PORTS][TILE_ROWS][NUM_VCS];
  int pins_tail[NUM_PORTS][NUM_VCS][NUM_SCLASSES];
  int pins_wait[int];
  int colch_heads[TILE_ROWS][TILE_COLS][TILE_ROWS];
  int tx_heads[NUM_PORTS];
  int rowbuf_tail_heads[NUM_PORTS][NUM_VCS];
  int colbuf_tail_heads[NUM_PORTS][TILE_ROWS][NUM_VCS];
  int rowbus_heads[int];
  int colch_tx_heads[int];
  int served_colch[int];
  int served_tx[int];
  int maxima[Stages];

  initial begin
    trace = $value$plusargs("AGE_TRACE=%d", limit);
    foreach (input_tail[p, v, c, q, w]) begin
      input_tail[p][v][c][q][w] = -1;
      input_tail_arrival[p][v][c][q][w] = -1;
      input_open_arrival[p][v][c][q][w] = -1;
    end
    foreach (rowbuf_tail[p, v]) rowbuf_tail[p][v] = 0;
    foreach (colbuf_tail[p, k, v]) colbuf_tail[p][k][v] = 0;
    foreach (pins_tail[p, v, c]) pins_tail[p][v][c] = 0;
    foreach (colch_heads[r, c, k]) colch_heads[r][c][k] = 0;
    foreach (rowbuf_tail_heads[p, v]) rowbuf_tail_heads[p][v] = 0;
    foreach (colbuf_tail_heads[p, k, v]) colbuf_tail_heads[p][k][v] = 0;
    foreach (tx_heads[p]) tx_heads[p] = 0;
    foreach (maxima[s]) maxima[s] = 0;
  end

  function automatic bit valid(int id);
    return id > 0 && id < PKT_MAX;
  endfunction

  function automatic bit known(int id);
    return valid(id) && at.exists(id);
  endfunction

  function automatic int later(int a, int b);
    return a > b ? a : b;
  endfunction

  always @(posedge clk) begin
    int id;
    int source;
    int sclass;
    int column;
    int row;
    int front;
    int output_port;
    int output_vc;
    int vc;
    cycle <= cycle + 1;
    if (trace || age_wait_on) begin

      // Heads arriving
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_valid[p] && rx_head[p]) begin
          id = flit_id(rx_data[p]);
          if (valid(id)) begin
            at[id] = '{default: -1};
            at[id][0] = cycle;
          end
        end
      end

      // Input queue: a head leaves it onto the row bus
      for (int r = 0; r < TILE_ROWS; r++) begin
        for (int c = 0; c < TILE_COLS; c++) begin
          if (!input_rowbus_valid[r][c]) continue;
          id = flit_id(input_rowbus_flit[r][c].data);
          source = r * TILE_COLS + c;
          vc = int'(input_rowbus_flit[r][c].vc);
          sclass = int'(input_rowbus_flit[r][c].sclass);
          output_port = int'(input_rowbus_flit[r][c].out_port);
          output_vc = int'(input_rowbus_flit[r][c].out_vc);
          if (input_rowbus_flit[r][c].head) begin
            input_open_arrival[source][vc][sclass][output_port][output_vc] =
                known(id) ? at[id][0] : -1;
          end

          // The packet before this head in its input queue and to its output and VC stays ahead
          // of it, and the head cannot reach the front before the cycle after that packet's tail
          // was picked, at most PickToRowBus cycles before the tail shows here. So this start,
          // or the head's own arrival on rx, is never later than its true front.
          if (input_rowbus_flit[r][c].head && known(id)) begin
            front = at[id][0];
            if (input_tail[source][vc][sclass][output_port][output_vc] >= 0
                && input_tail_arrival[source][vc][sclass][output_port][output_vc] <= at[id][0]) begin
              front = later(front, input_tail[source][vc][sclass][output_port][output_vc]
                                   - PickToRowBus + 1);
            end
            at[id][6] = front;
            at[id][1] = cycle;
            column = output_port % TILE_COLS;
            row = output_port / TILE_COLS;
            rowbus_heads[id] = colch_heads[r][column][row];
          end
          if (input_rowbus_flit[r][c].tail) begin
            input_tail[source][vc][sclass][output_port][output_vc] = cycle;
            input_tail_arrival[source][vc][sclass][output_port][output_vc] =
                input_open_arrival[source][vc][sclass][output_port][output_vc];
          end
        end
      end

      // Row-buffer queue: a head leaves it onto its column channel
      for (int r = 0; r < TILE_ROWS; r++) begin
        for (int c = 0; c < TILE_COLS; c++) begin
          for (int k = 0; k < TILE_ROWS; k++) begin
            if (!subsw_colch_valid[r][c][k]) continue;
            id = flit_id(subsw_colch_flit[r][c][k].data);
            if (!valid(id)) continue;
            source = pkt_src[id];
            if (subsw_colch_flit[r][c][k].head && known(id)) begin
              front = rowbuf_tail[source][subsw_colch_flit[r][c][k].vc];
              at[id][2] = later(at[id][1], front);
              at[id][3] = cycle;
              served_colch[id] = colch_heads[r][c][k]
                  - (at[id][1] >= front ? rowbus_heads[id]
                                        : rowbuf_tail_heads[source][subsw_colch_flit[r][c][k].vc]);
              colch_tx_heads[id] = tx_heads[pkt_exp_port[id]];
              colch_heads[r][c][k]++;
            end
            if (subsw_colch_flit[r][c][k].tail) begin
              rowbuf_tail[source][subsw_colch_flit[r][c][k].vc] = cycle;
              rowbuf_tail_heads[source][subsw_colch_flit[r][c][k].vc] = colch_heads[r][c][k];
            end
          end
        end
      end

      // Column-buffer queue: a head leaves it on tx
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!tx_valid[p]) continue;
        id = flit_id(tx_data[p]);
        if (!valid(id)) continue;
        row = pkt_src[id] / TILE_COLS;
        sclass = int'(pkt_header[id][48:47]);
        if (tx_head[p] && known(id)) begin
          pins_wait[id] = cycle - later(at[id][0], pins_tail[pkt_src[id]][pkt_in_vc[id]][sclass]);
          front = colbuf_tail[p][row][pkt_exp_vc[id]];
          at[id][4] = later(at[id][3], front);
          at[id][5] = cycle;
          served_tx[id] = tx_heads[p]
              - (at[id][3] >= front ? colch_tx_heads[id] : colbuf_tail_heads[p][row][pkt_exp_vc[id]]);
          tx_heads[p]++;
          report(id, p);
        end
        if (tx_tail[p]) begin
          pins_tail[pkt_src[id]][pkt_in_vc[id]][sclass] = cycle;
          colbuf_tail[p][row][pkt_exp_vc[id]] = cycle;
          colbuf_tail_heads[p][row][pkt_exp_vc[id]] = tx_heads[p];
        end
      end

      if (trace && cycle % 10_000 == 0 && maxima[0] > 0) begin
        $display("AGE_MAX cycle %0d whole %0d input %0d to_rowbuf_front %0d rowbuf_front %0d to_colbuf_front %0d colbuf_front %0d",
                 cycle, maxima[0], maxima[1], maxima[2], maxima[3], maxima[4], maxima[5]);
      end
    end
  end

  // The whole wait of every head, one line per head past the limit, and the running maxima.
  // A head not seen on the row bus or a column channel is measured from its arrival.
  function automatic void report(int id, int port);
    int part[Stages];
    if (at[id][1] < 0 || at[id][3] < 0) begin
      age_wait_record(id, at[id][5] - at[id][0]);
    end else begin
      part[0] = at[id][5] - at[id][6];
      part[1] = at[id][1] - at[id][6];
      part[2] = at[id][2] - at[id][1];
      part[3] = at[id][3] - at[id][2];
      part[4] = at[id][4] - at[id][3];
      part[5] = at[id][5] - at[id][4];
      age_wait_record(id, part[0]);
      for (int s = 0; s < 6; s++) begin
        if (part[s] > maxima[s]) maxima[s] = part[s];
      end
      if (trace && part[0] > limit) begin
        $display("AGE_TRACE cycle %0d id %0d input %0d to %0d whole %0d pins lower bound %0d: input %0d, to row-buffer front %0d, row-buffer front %0d (%0d column heads before), to column-buffer front %0d, column-buffer front %0d (%0d tx heads before)",
                 at[id][5], id, pkt_src[id], port, part[0], pins_wait[id], part[1], part[2],
                 part[3], served_colch[id], part[4], part[5], served_tx[id]);
      end
    end
    at.delete(id);
    rowbus_heads.delete(id);
    colch_tx_heads.delete(id);
    served_colch.delete(id);
    served_tx.delete(id);
    pins_wait.delete(id);
  endfunction

endmodule

bind klv_router klv_tb_age_probe u_age_probe (
    .clk               (clk),
    .rx_valid          (rx_valid),
    .rx_head           (rx_head),
    .tx_valid          (tx_valid),
    .tx_head           (tx_head),
    .tx_tail           (tx_tail),
    .rx_data           (rx_data),
    .tx_data           (tx_data),
    .input_rowbus_valid(input_rowbus_valid),
    .input_rowbus_flit (input_rowbus_flit),
    .subsw_colch_valid (subsw_colch_valid),
    .subsw_colch_flit  (subsw_colch_flit)
);
