// APB writes and heads placed in chosen cycles
`ifndef PLANNED_WRITE_HELPERS_SVH
`define PLANNED_WRITE_HELPERS_SVH
`include "fault_helpers.svh"

// Cycles from the setup phase of a transfer to its apb_pready cycle
localparam int ApbSetupToReady = 8;

// Raw write whose setup phase is in setup_cycle, with the bus driven here. The mirror is the
// caller's.
task automatic apb_write_planned(input logic [15:0] addr, input logic [31:0] data,
                                 input int setup_cycle, output int pready_cycle,
                                 output logic error);
  logic [31:0] unused;
  apb_take_bus();
  if (int'(cycle) > setup_cycle) begin
    tb_fail($sformatf("stimulus: APB bus free in cycle %0d, write planned for cycle %0d",
                      cycle, setup_cycle));
  end
  while (int'(cycle) < setup_cycle) begin
    @(negedge clk);
    #0.1;
  end
  u_apb.transfer(1'b1, addr, data, 4'hF, unused, error, 1'b1);
  pready_cycle = int'(cycle);
  @(negedge clk);
  u_apb.idle();
  apb_busy = 1'b0;
  if (pready_cycle != setup_cycle + ApbSetupToReady) begin
    sb_error($sformatf("APB write 0x%04h set up in cycle %0d has apb_pready in cycle %0d", addr,
                       setup_cycle, pready_cycle));
  end
endtask

// The partner of a port sends its next flit so that it is on rx in head_cycle. The partner
// must hold a credit and a queued packet, and send nothing else meanwhile.
task automatic partner_send_at(input int port, input int head_cycle);
  do begin
    @(negedge clk);
    #0.1;
  end while (int'(cycle) < head_cycle - 1);
  if (int'(cycle) != head_cycle - 1) begin
    tb_fail($sformatf("stimulus: flit for cycle %0d on port %0d planned too late", head_cycle,
                      port));
  end
  bfm_inject_rate[port] = 100;
  @(negedge clk);
  bfm_inject_rate[port] = 0;
endtask

// Word and bit of a port in a register pair with one bit per port
function automatic logic [15:0] port_word_addr(input logic [15:0] low_addr, input int port);
  return (port < 32) ? low_addr : 16'(low_addr + 4);
endfunction

function automatic logic [31:0] port_word_bit(input int port);
  return 32'(1) << (port % 32);
endfunction

// A cycle named by its distance from a reference cycle, such as P-1 or P+2
function automatic string cycle_offset_text(input string name, input int offset);
  if (offset == 0) return name;
  return (offset < 0) ? $sformatf("%s%0d", name, offset) : $sformatf("%s+%0d", name, offset);
endfunction

`endif
