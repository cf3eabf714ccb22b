// Progress watchdog and cycle limit
module klv_tb_watchdog
  import klv_pkg::*;
  import klv_tb_sb_pkg::*;
(
  input logic clk,
  input logic [NUM_PORTS-1:0] rx_valid,
  input logic [NUM_PORTS-1:0] tx_valid
);

  int idle_limit = 4000;
  int cycle_limit = 2_000_000;
  int idle_cycles = 0;
  int total_cycles = 0;
  bit enable = 1'b1;

  // A shorter cycle limit stops a long run early, to profile it
  initial void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));

  always_ff @(posedge clk) begin
    total_cycles++;
    if (|rx_valid || |tx_valid || outstanding == 0) idle_cycles = 0;
    else idle_cycles++;
    if (enable && idle_cycles > idle_limit) begin
      idle_cycles = 0;
      for (int id = 1, shown = 0; id < next_id && shown < 8; id++) begin
        if (pkt_done[id] || pkt_state[id] == PKT_CREATED) continue;
        $display("  outstanding: %s state %0d sent %0d out %0d, credits held for it %0d",
                 pkt_text(id), pkt_state[id], pkt_flits_sent[id], pkt_flits_out[id],
                 (pkt_exp_port[id] >= 0 && pkt_exp_vc[id] >= 0) ?
                     bfm_router_holds[pkt_exp_port[id]][pkt_exp_vc[id]] : -1);
        shown++;
      end
      sb_error($sformatf("watchdog: no flit moved for %0d cycles with %0d packets outstanding",
                         idle_limit, outstanding));
    end
    if (enable && total_cycles > cycle_limit) begin
      total_cycles = 0;
      sb_error($sformatf("cycle limit of %0d reached", cycle_limit));
    end
  end

endmodule
