// APB4 completer and table write checks
module klv_regs_checker
  import klv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  table_write_valid,
    input logic                  counter_request_valid
);

  // A separate net keeps Verilator from flagging rst_n as used both
  // synchronously and asynchronously in the unit the checker is bound to.
  logic in_reset;

  assign in_reset = !rst_n;

  // Previous cycle
  logic                  waiting_q;
  logic                  pready_q;
  logic                  table_write_valid_q;
  logic                  counter_request_valid_q;
  logic                  write_q;
  logic [APB_ADDR_W-1:0] addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q               <= 1'b0;
      pready_q                <= 1'b0;
      table_write_valid_q     <= 1'b0;
      counter_request_valid_q <= 1'b0;
      write_q                 <= 1'b0;
      addr_q                  <= '0;
    end else begin
      waiting_q               <= apb_psel && apb_penable && !apb_pready;
      pready_q                <= apb_pready;
      table_write_valid_q     <= table_write_valid;
      counter_request_valid_q <= counter_request_valid;
      write_q                 <= apb_pwrite;
      addr_q                  <= apb_paddr;
    end
  end

  pready_in_access :
  assert property (@(posedge clk) disable iff (in_reset) !apb_pready || (apb_psel && apb_penable))
  else $error("apb_pready outside an access phase");

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (in_reset) !apb_pslverr || apb_pready)
  else $error("apb_pslverr without apb_pready");

  pready_is_pulse :
  assert property (@(posedge clk) disable iff (in_reset) !(apb_pready && pready_q))
  else $error("apb_pready high for two cycles");

  wait_state_taken :
  assert property (@(posedge clk) disable iff (in_reset)
      !(apb_pready && apb_psel && apb_penable && !waiting_q))
  else $error("APB access completed without a wait state");

  requester_holds_access :
  assert property (@(posedge clk) disable iff (in_reset)
      !waiting_q || (apb_psel && apb_penable && apb_paddr == addr_q && apb_pwrite == write_q))
  else $error("APB requester changed or dropped an access before apb_pready");

  table_write_is_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      !(table_write_valid && table_write_valid_q))
  else $error("table write valid for two cycles");

  counter_request_is_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      !(counter_request_valid && counter_request_valid_q))
  else $error("counter request valid for two cycles");

  // Corner cases reached
  access_during_reset :
  cover property (@(posedge clk) apb_psel && in_reset);

  access_refused :
  cover property (@(posedge clk) disable iff (in_reset) apb_psel && apb_penable && apb_pready &&
      apb_pslverr);

endmodule

bind klv_regs klv_regs_checker u_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .table_write_valid    (table_write.valid),
    .counter_request_valid(counter_request.valid)
);
