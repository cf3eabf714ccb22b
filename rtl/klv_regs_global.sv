// Global registers of the register block
//
// The register block's transfer sequence writes these two steps before its
// commit, so that the change reaches the tiles through the distribution
// registers on the cycle a commit would. We also give the read value of every
// register that is not per port and VC, the port status words included.
module klv_regs_global
  import klv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Access of the current transfer
    input  reg_kind_e                        kind,
    input  logic        [               1:0] word,
    input  logic                             write_valid,
    input  logic        [    APB_DATA_W-1:0] write_data,
    // Status words from klv_regs_status
    input  logic        [NUM_INT_CAUSES-1:0] int_status,
    input  logic        [NUM_INT_CAUSES-1:0] int_enable,
    input  logic        [     NUM_PORTS-1:0] port_reset,
    input  logic        [     NUM_PORTS-1:0] link_dead,
    input  logic        [     NUM_PORTS-1:0] drain_done,
    input  logic        [     NUM_PORTS-1:0] reset_done,
    output logic        [    APB_DATA_W-1:0] read_data,
    output logic                             read_clears,
    output cfg_global_t                      cfg_global,
    output logic                             cfg_update
);

  localparam int PORT_WORD_BITS = 32;
  localparam int PORT_WORDS = 2;
  localparam int ROLE_WORD_PORTS = 16;
  localparam int ROLE_WORDS = 4;

  logic                                   adaptive_enable_q;
  logic                                   read_clears_q;
  logic                                   active_bank_q;
  logic [GROUP_FIELD_W-1:0]               group_id_q;
  logic [              5:0]               router_id_q;
  logic [              2:0]               terminal_width_q;
  logic [              2:0]               router_width_q;
  logic [              3:0]               group_width_q;
  logic [    TIMEOUT_W-1:0]               input_timeout_q;
  logic [ CONG_SHIFT_W-1:0]               cong_filter_shift_q;
  logic [ CONG_SHIFT_W-1:0]               cong_scale_q;
  logic [       BIAS_W-1:0]               ugal_bias_q;
  logic [GROUP_COUNT_W-1:0]               group_count_q;
  logic [ NUM_SCLASSES-1:0][WEIGHT_W-1:0] class_weight_q;
  logic [        AGE_W-1:0]               age_threshold_q;
  logic [VTIME_SCALE_W-1:0]               vtime_scale_q;
  logic [   WATCHDOG_W-1:0]               watchdog_q;
  logic [ RESET_TIME_W-1:0]               reset_min_time_q;
  logic [    NUM_PORTS-1:0]               port_valid_q;
  logic [    NUM_PORTS-1:0][         1:0] port_role_q;

  // Control and identity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adaptive_enable_q <= 1'b0;
      read_clears_q     <= 1'b0;
      active_bank_q     <= 1'b0;
    end else if (write_valid && kind == KIND_CTRL) begin
      adaptive_enable_q <= write_data[0];
      read_clears_q     <= write_data[1];
      active_bank_q     <= active_bank_q ^ write_data[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_id_q  <= '0;
      router_id_q <= '0;
    end else if (write_valid && kind == KIND_ROUTER_ID) begin
      group_id_q  <= write_data[GROUP_FIELD_W-1:0];
      router_id_q <= write_data[21:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_width_q <= CFG_GLOBAL_RESET.terminal_width;
      router_width_q   <= CFG_GLOBAL_RESET.router_width;
      group_width_q    <= CFG_GLOBAL_RESET.group_width;
    end else if (write_valid && kind == KIND_FIELD_WIDTHS) begin
      terminal_width_q <= write_data[2:0];
      router_width_q   <= write_data[10:8];
      group_width_q    <= write_data[19:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_timeout_q <= TIMEOUT_W'(INPUT_TIMEOUT_RESET);
    end else if (write_valid && kind == KIND_INPUT_TIMEOUT) begin
      input_timeout_q <= write_data[TIMEOUT_W-1:0];
    end
  end

  // Routing, arbitration and fault registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cong_filter_shift_q <= CONG_SHIFT_W'(CONG_FILTER_SHIFT_RESET);
      cong_scale_q        <= CONG_SHIFT_W'(CONG_SCALE_RESET);
    end else if (write_valid && kind == KIND_CONG_CTRL) begin
      cong_filter_shift_q <= write_data[CONG_SHIFT_W-1:0];
      cong_scale_q        <= write_data[8+:CONG_SHIFT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ugal_bias_q <= BIAS_W'(UGAL_BIAS_RESET);
    end else if (write_valid && kind == KIND_UGAL_BIAS) begin
      ugal_bias_q <= write_data[BIAS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= GROUP_COUNT_W'(GROUP_COUNT_RESET);
    end else if (write_valid && kind == KIND_GROUP_COUNT) begin
      group_count_q <= write_data[GROUP_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_SCLASSES; class_index++) begin
        class_weight_q[class_index] <= WEIGHT_W'(CLASS_WEIGHT_RESET[class_index]);
      end
    end else if (write_valid && kind == KIND_CLASS_WEIGHT) begin
      for (int class_index = 0; class_index < NUM_SCLASSES; class_index++) begin
        class_weight_q[class_index] <= write_data[class_index*8+:WEIGHT_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_threshold_q <= AGE_W'(AGE_THRESHOLD_RESET);
    end else if (write_valid && kind == KIND_AGE_THRESHOLD) begin
      age_threshold_q <= write_data[AGE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_scale_q <= VTIME_SCALE_W'(VTIME_SCALE_RESET);
    end else if (write_valid && kind == KIND_VTIME_SCALE) begin
      vtime_scale_q <= write_data[VTIME_SCALE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= WATCHDOG_W'(WATCHDOG_RESET);
    end else if (write_valid && kind == KIND_WATCHDOG) begin
      watchdog_q <= write_data[WATCHDOG_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_min_time_q <= RESET_TIME_W'(RESET_MIN_TIME_RESET);
    end else if (write_valid && kind == KIND_RESET_MIN_TIME) begin
      reset_min_time_q <= write_data[RESET_TIME_W-1:0];
    end
  end

  // Port valid mask and roles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '1;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_valid && kind == KIND_PORT_VALID && int'(word[0]) == port / PORT_WORD_BITS) begin
          port_valid_q[port] <= write_data[port%PORT_WORD_BITS];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_role_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_valid && kind == KIND_PORT_ROLE && int'(word) == port / ROLE_WORD_PORTS) begin
          port_role_q[port] <= write_data[2*(port%ROLE_WORD_PORTS)+:2];
        end
      end
    end
  end

  // Marks the cycle a global register changes, for the distribution registers
  logic cfg_update_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_update_q <= 1'b0;
    end else begin
      cfg_update_q <= write_valid && (kind inside {KIND_CTRL, KIND_ROUTER_ID, KIND_FIELD_WIDTHS,
          KIND_INPUT_TIMEOUT, KIND_CONG_CTRL, KIND_UGAL_BIAS, KIND_GROUP_COUNT, KIND_CLASS_WEIGHT,
          KIND_AGE_THRESHOLD, KIND_VTIME_SCALE, KIND_WATCHDOG, KIND_RESET_MIN_TIME, KIND_PORT_VALID, KIND_PORT_ROLE});
    end
  end

  assign cfg_update  = cfg_update_q;
  assign read_clears = read_clears_q;

  always_comb begin
    cfg_global.group_id          = group_id_q;
    cfg_global.router_id         = router_id_q;
    cfg_global.terminal_width    = terminal_width_q;
    cfg_global.router_width      = router_width_q;
    cfg_global.group_width       = group_width_q;
    cfg_global.adaptive_enable   = adaptive_enable_q;
    cfg_global.active_bank       = active_bank_q;
    cfg_global.input_timeout     = input_timeout_q;
    cfg_global.port_role         = port_role_q;
    cfg_global.port_valid        = port_valid_q;
    cfg_global.cong_filter_shift = cong_filter_shift_q;
    cfg_global.cong_scale        = cong_scale_q;
    cfg_global.ugal_bias         = ugal_bias_q;
    cfg_global.group_count       = group_count_q;
    cfg_global.class_weight      = class_weight_q;
    cfg_global.age_threshold     = age_threshold_q;
    cfg_global.vtime_scale       = vtime_scale_q;
    cfg_global.watchdog_interval = watchdog_q;
    cfg_global.reset_min_time    = reset_min_time_q;
  end

  // Read value
  logic [ROLE_WORDS*APB_DATA_W-1:0] port_role_padded;
  logic [            NUM_PORTS-1:0] port_bits;
  logic [PORT_WORDS*APB_DATA_W-1:0] port_bits_padded;

  assign port_role_padded = (ROLE_WORDS * APB_DATA_W)'(port_role_q);
  assign port_bits_padded = (PORT_WORDS * APB_DATA_W)'(port_bits);

  always_comb begin
    unique case (kind)
      KIND_PORT_RESET: port_bits = port_reset;
      KIND_LINK_DEAD:  port_bits = link_dead;
      KIND_DRAIN_DONE: port_bits = drain_done;
      KIND_RESET_DONE: port_bits = reset_done;
      default:         port_bits = port_valid_q;
    endcase
  end

  always_comb begin
    read_data = '0;
    unique case (kind)
      KIND_ID: read_data = KLV_ID_VALUE;
      KIND_PARAMS: read_data = {16'(IBUF_DEPTH), 8'(NUM_VCS), 8'(NUM_PORTS)};
      KIND_CTRL: read_data = APB_DATA_W'({read_clears_q, adaptive_enable_q});
      KIND_STATUS: read_data = APB_DATA_W'(active_bank_q);
      KIND_ROUTER_ID: read_data = {10'd0, router_id_q, 6'd0, group_id_q};
      KIND_FIELD_WIDTHS:
      read_data = {12'd0, group_width_q, 5'd0, router_width_q, 5'd0, terminal_width_q};
      KIND_INPUT_TIMEOUT: read_data = APB_DATA_W'(input_timeout_q);
      KIND_CONG_CTRL: read_data = APB_DATA_W'({cong_scale_q, 4'd0, cong_filter_shift_q});
      KIND_INT_STATUS: read_data = APB_DATA_W'(int_status);
      KIND_INT_ENABLE: read_data = APB_DATA_W'(int_enable);
      KIND_UGAL_BIAS: read_data = APB_DATA_W'(ugal_bias_q);
      KIND_GROUP_COUNT: read_data = APB_DATA_W'(group_count_q);
      KIND_CLASS_WEIGHT: read_data = APB_DATA_W'(class_weight_q);
      KIND_AGE_THRESHOLD: read_data = APB_DATA_W'(age_threshold_q);
      KIND_VTIME_SCALE: read_data = APB_DATA_W'(vtime_scale_q);
      KIND_WATCHDOG: read_data = APB_DATA_W'(watchdog_q);
      KIND_RESET_MIN_TIME: read_data = APB_DATA_W'(reset_min_time_q);
      KIND_PORT_VALID, KIND_PORT_RESET, KIND_LINK_DEAD, KIND_DRAIN_DONE, KIND_RESET_DONE:
      read_data = port_bits_padded[word[0]*APB_DATA_W+:APB_DATA_W];
      KIND_PORT_ROLE: read_data = port_role_padded[word*APB_DATA_W+:APB_DATA_W];
      default: read_data = '0;
    endcase
  end

endmodule
