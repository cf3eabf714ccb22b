// ALLOTMENT writes against the per-port sum rule, and what the link sees of them
`include "link_fault_helpers.svh"

function automatic logic [15:0] allotment_address(input int port, input int vc);
  return 16'(REG_ALLOTMENT_BASE + 4 * (VC_STRIDE * port + vc));
endfunction

// Every allotment of the port reads as the mirror holds it
task automatic allotment_expect_port(input int port);
  for (int v = 0; v < NUM_VCS; v++) begin
    reg_expect(allotment_address(port, v), 32'(m_allotment[port][v]));
  end
endtask

// No grant beyond the allotment reaches the partner for a while
task automatic allotment_expect_credits(input int port, input int vc, input int credits);
  tb_wait(64);
  if (bfm_credits_held[port][vc] != credits) begin
    tb_fail($sformatf("port %0d vc %0d: partner holds %0d credits, allotment %0d", port, vc,
                      bfm_credits_held[port][vc], credits));
  end
endtask

task automatic test_allotment_sum();
  logic [HEADER_W-1:0] header;
  int ports[$];
  int port;
  int vc;
  int other;
  int neighbour;
  int id;
  int sum;

  cfg_terminal_fabric();
  ports.push_back(rand_range(2, NUM_PORTS - 3));
  ports.push_back(0);
  ports.push_back(NUM_PORTS - 1);

  foreach (ports[i]) begin
    port = ports[i];
    neighbour = port ^ 1;

    // Terminal ports carry VCs 0 and NUM_LEVELS, the two we move credits between
    vc = rand_range(0, 1) * NUM_LEVELS;
    other = NUM_LEVELS - vc;
    $display("allotment_sum: port %0d vc %0d, credits taken from vc %0d", port, vc, other);

    // Reset values fill the buffer exactly
    sum = 0;
    for (int v = 0; v < NUM_VCS; v++) sum += m_allotment[port][v];
    if (sum != IBUF_DEPTH) tb_fail($sformatf("reset allotments sum to %0d", sum));
    allotment_expect_port(port);

    // One credit too many, far too many, the field maximum and a partial strobe
    reg_write(allotment_address(port, vc), 32'(ALLOTMENT_RESET + 1));
    reg_write(allotment_address(port, vc), 32'(IBUF_DEPTH + 1));
    reg_write(allotment_address(port, vc), 32'h0000_01FF);
    reg_write(allotment_address(port, vc), 32'(ALLOTMENT_RESET - 1), 4'b0011);
    allotment_expect_port(port);
    allotment_expect_port(neighbour);
    allotment_expect_credits(port, vc, ALLOTMENT_RESET);

    // Rewriting the same value keeps the sum and is taken
    reg_write(allotment_address(port, vc), 32'(ALLOTMENT_RESET));

    // Lowering another VC makes room, then a raise that fills the sum exactly is taken
    reg_write(allotment_address(port, other), 32'd2);
    reg_write(allotment_address(port, vc), 32'(2 * ALLOTMENT_RESET - 2 + 1));
    reg_write(allotment_address(port, vc), 32'(2 * ALLOTMENT_RESET - 2));
    allotment_expect_port(port);
    allotment_expect_port(neighbour);

    // The neighbour still has its own full sum
    reg_write(allotment_address(neighbour, vc), 32'(ALLOTMENT_RESET + 1));
    allotment_expect_port(neighbour);

    // The partner still holds the old credits of the lowered VC; once it spends them the
    // raised VC grows to its new allotment and no further. The reduced build's reset
    // allotment is already 2, so there is nothing to spend.
    if (ALLOTMENT_RESET > 2) begin
      header = hdr_make(terminal_address(neighbour), terminal_address(port), ALLOTMENT_RESET - 2,
                        other / NUM_LEVELS);
      id = pkt_create(port, other, header);
      pkt_send(id);
      tb_drain(20000);
    end
    partner_wait_credits(port, vc, 2 * ALLOTMENT_RESET - 2);
    allotment_expect_credits(port, vc, 2 * ALLOTMENT_RESET - 2);
    allotment_expect_credits(port, other, 2);

    // And a raise past the sum is still refused from the new state
    reg_write(allotment_address(port, other), 32'd3);
    allotment_expect_port(port);
  end
endtask
