// Reset synchronizer, asynchronous assert and synchronous release
//
// The output is also gated by the raw reset, so it is low whenever rst_n_async
// is low, even in simulation when rst_n_async starts low with no falling edge
// and the stages hold random values. Every bound checker's disable follows it.
module klv_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[STAGES-1] & rst_n_async;

endmodule
