// Per-port, per-VC allotment registers of the register block
//
// We hold the allotment, reservation and downstream allotment of every port
// and VC. A transfer fetches the row of its port, selects its field and sums
// the port's allotments with the written value in place of the old one, one
// step per cycle, so that commit can refuse an allotment write whose sum
// passes the input buffer.
module klv_regs_allotment
  import klv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Steps of the transfer sequence
    input  logic                      fetch,
    input  logic                      select,
    input  logic                      sum,
    // Access of the current transfer
    input  reg_kind_e                 kind,
    input  port_t                     port,
    input  vc_t                       vc,
    input  allot_t                    write_allot,
    input  logic                      write_valid,
    output allot_t                    read_data,
    output logic                      allotment_over,
    output cfg_port_t [NUM_PORTS-1:0] cfg_port
);

  localparam int ALLOT_SUM_W = ALLOT_W + VC_W;
  localparam int NUM_PAIRS = (NUM_VCS + 1) / 2;

  allot_t [  NUM_PORTS-1:0][    NUM_VCS-1:0] allotment_q;
  allot_t [  NUM_PORTS-1:0][    NUM_VCS-1:0] reservation_q;
  allot_t [  NUM_PORTS-1:0][    NUM_VCS-1:0] ds_allotment_q;
  allot_t [    NUM_VCS-1:0]                  allotment_row_q;
  allot_t [    NUM_VCS-1:0]                  other_row_q;
  allot_t                                    field_read_q;
  logic   [  NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] pair_sum_q;
  logic   [ALLOT_SUM_W-1:0]                  allotment_sum_q;

  // Fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_row_q <= '0;
      other_row_q     <= '0;
    end else if (fetch) begin
      allotment_row_q <= allotment_q[port];
      other_row_q <= (kind == KIND_RESERVATION) ? reservation_q[port] : ds_allotment_q[port];
    end
  end

  // Select, with the written allotment in place of the old one
  logic [NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] pair_sum;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_sum[pair] = '0;
      for (int lane = 2 * pair; lane < 2 * pair + 2 && lane < NUM_VCS; lane++) begin
        pair_sum[pair] = pair_sum[pair] +
            ALLOT_SUM_W'((lane == int'(vc)) ? write_allot : allotment_row_q[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_read_q <= '0;
      pair_sum_q   <= '0;
    end else if (select) begin
      field_read_q <= (kind == KIND_ALLOTMENT) ? allotment_row_q[vc] : other_row_q[vc];
      pair_sum_q   <= pair_sum;
    end
  end

  // Sum as a balanced tree
  function automatic logic [ALLOT_SUM_W-1:0] tree_sum(
      input logic [NUM_PAIRS-1:0][ALLOT_SUM_W-1:0] terms);
    for (int span = 1; span < NUM_PAIRS; span = span * 2) begin
      for (int i = 0; i + span < NUM_PAIRS; i = i + 2 * span) begin
        terms[i] = terms[i] + terms[i+span];
      end
    end
    return terms[0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allotment_sum_q <= '0;
    end else if (sum) begin
      allotment_sum_q <= tree_sum(pair_sum_q);
    end
  end

  assign read_data = field_read_q;
  assign allotment_over = (kind == KIND_ALLOTMENT) && (int'(allotment_sum_q) > IBUF_DEPTH);

  // Write at commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port_index = 0; port_index < NUM_PORTS; port_index++) begin
        for (int vc_index = 0; vc_index < NUM_VCS; vc_index++) begin
          allotment_q[port_index][vc_index]    <= ALLOT_W'(ALLOTMENT_RESET);
          reservation_q[port_index][vc_index]  <= ALLOT_W'(RESERVATION_RESET);
          ds_allotment_q[port_index][vc_index] <= ALLOT_W'(DS_ALLOTMENT_RESET);
        end
      end
    end else if (write_valid) begin
      for (int port_index = 0; port_index < NUM_PORTS; port_index++) begin
        for (int vc_index = 0; vc_index < NUM_VCS; vc_index++) begin
          if (int'(port) == port_index && int'(vc) == vc_index) begin
            if (kind == KIND_ALLOTMENT) begin
              allotment_q[port_index][vc_index] <= write_allot;
            end
            if (kind == KIND_RESERVATION) begin
              reservation_q[port_index][vc_index] <= write_allot;
            end
            if (kind == KIND_DS_ALLOTMENT) begin
              ds_allotment_q[port_index][vc_index] <= write_allot;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int port_index = 0; port_index < NUM_PORTS; port_index++) begin
      cfg_port[port_index].allotment    = allotment_q[port_index];
      cfg_port[port_index].reservation  = reservation_q[port_index];
      cfg_port[port_index].ds_allotment = ds_allotment_q[port_index];
    end
  end

endmodule
