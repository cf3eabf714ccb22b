// Writes of 1 to LINK_DEAD of a starved output, around its watchdog firing and well before it
`include "planned_write_helpers.svh"

localparam int StarveCredits = 4;
localparam int StarveFlits = 6;
localparam int StarveLimit = 4000;
localparam int SweepWatchdog = 64;
localparam int SweepFirst = -8;
localparam int SweepLast = 8;
localparam int LiveRounds = 3;
localparam int LiveWatchdogMin = 40;
localparam int LiveWatchdogMax = 70;

// The irq for a death rises at most 4 cycles after the declaration, which comes at most 4
// cycles after the count reaches WATCHDOG
localparam int DeathIrqSlack = 8;

// A re-enabling write acts within this many cycles of its apb_pready
localparam int WriteActs = 6;
localparam int ProbeFlits = 2;
localparam int ProbeSettle = 60;

// Activity and irq of the starved output
int starve_port = -1;
int starve_last_activity = -1;
int starve_irq_rises[$];
logic starve_irq_q = 1'b0;

always @(posedge clk) begin
  if (starve_port >= 0) begin
    if (tx_valid[starve_port] || tx_credit[starve_port] != '0) begin
      starve_last_activity = int'(cycle);
    end
    if (irq && !starve_irq_q) starve_irq_rises.push_back(int'(cycle));
  end
  starve_irq_q = irq;
end

function automatic int starve_irq_after(input int since);
  foreach (starve_irq_rises[i]) if (starve_irq_rises[i] >= since) return starve_irq_rises[i];
  return -1;
endfunction

task automatic starve_wait_irq(input int since, input int limit_cycle);
  while (starve_irq_after(since) < 0 && int'(cycle) < limit_cycle) @(negedge clk);
endtask

// The output's partner grants StarveCredits on VC 0 from here on; a packet uses up the
// difference from the reset allotment
task automatic starve_setup(input int input_port, input int output_port);
  logic [HEADER_W-1:0] header;
  int change;
  change = DS_ALLOTMENT_RESET - StarveCredits;
  bfm_set_allotment(output_port, 0, StarveCredits);
  if (change > 0) begin
    header = hdr_make(terminal_address(output_port), terminal_address(input_port), change, 0);
    pkt_send(pkt_create(input_port, 0, header));
  end
  tb_drain(StarveLimit);
  starve_port = output_port;
  reg_write(REG_INT_ENABLE, 32'(1) << INT_LINK_DEAD);
endtask

// The output holds StarveCredits on VC 0 and its partner returns no more. Two packets follow,
// the first stops on the wire after StarveCredits flits, and the watchdog counts from that
// last flit.
task automatic starve_start(input int input_port, input int output_port, output int last_flit,
                            output int ids[2]);
  logic [HEADER_W-1:0] header;
  int base;
  int waited;

  waited = 0;
  while (bfm_router_holds[output_port][0] != StarveCredits || bfm_owed[output_port][0] != 0) begin
    @(negedge clk);
    if (++waited > StarveLimit) begin
      tb_fail($sformatf("stimulus: output %0d holds %0d credits on vc 0, %0d owed",
                        output_port, bfm_router_holds[output_port][0], bfm_owed[output_port][0]));
      return;
    end
  end
  @(negedge clk);
  bfm_return_mode[output_port] = RETURN_STOPPED;
  int_status_clear('1);

  base = flits_out[output_port];
  for (int k = 0; k < 2; k++) begin
    header = hdr_make(terminal_address(output_port), terminal_address(input_port), StarveFlits,
                      0);
    ids[k] = pkt_create(input_port, 0, header);
    sb_expect_any(ids[k]);
    exp_in_count[input_port][CNT_IN_PACKETS]++;
    pkt_send(ids[k]);
  end
  waited = 0;
  while (flits_out[output_port] < base + StarveCredits) begin
    @(negedge clk);
    if (++waited > StarveLimit) begin
      tb_fail($sformatf("stimulus: output %0d sent %0d of its %0d credits", output_port,
                        flits_out[output_port] - base, StarveCredits));
      return;
    end
  end
  last_flit = starve_last_activity;
endtask

// Credits flow again, the port is re-enabled if dead and the packets are gone
task automatic starve_recover(input int output_port, input int ids[$]);
  logic [15:0] dead_addr;
  logic [31:0] dead_bit;
  logic [31:0] data;
  int quiet;
  int waited;

  @(negedge clk);
  bfm_return_mode[output_port] = RETURN_IDEAL;
  output_wait_owed(output_port, 0);
  dead_addr = port_word_addr(REG_LINK_DEAD_LO, output_port);
  dead_bit = port_word_bit(output_port);
  fault_read(dead_addr, data);
  if ((data & dead_bit) != 0) fault_write(dead_addr, dead_bit);

  quiet = 0;
  waited = 0;
  while (quiet < 32) begin
    @(negedge clk);
    quiet++;
    foreach (ids[i]) if (!pkt_done[ids[i]]) quiet = 0;
    if (tx_valid[output_port] || bfm_router_holds[output_port][0] != StarveCredits ||
        bfm_owed[output_port][0] != 0) begin
      quiet = 0;
    end
    if (++waited > StarveLimit) begin
      tb_fail($sformatf("output %0d did not settle after the recovery: %0d credits held",
                        output_port, bfm_router_holds[output_port][0]));
      return;
    end
  end
endtask

task automatic starve_finish();
  starve_port = -1;
  reg_write(REG_INT_ENABLE, 32'h0);
  int_status_clear('1);
endtask

// The write's apb_pready swept cycle by cycle around the cycle in which the count reaches
// WATCHDOG. Every flit on tx must use a credit that the partner granted, which the partner
// checks. The write either wins, and the count restarts, or re-enables the port after its
// death, so that a new packet leaves on it. A write that acted before the firing changes
// nothing.
task automatic test_link_dead_write_sweep();
  logic [HEADER_W-1:0] header;
  logic [15:0] dead_addr;
  logic [31:0] dead_bit;
  logic [31:0] data;
  logic error;
  int taken[$];
  int ids[2];
  int waiting[$];
  int input_port;
  int output_port;
  int last_flit;
  int setup;
  int pready;
  int probe;
  int first_death;
  int second_death;
  int cleared;
  int stayed;
  int restarted;
  int reenabled;

  cfg_terminal_fabric();
  cfg_watchdog(SweepWatchdog);
  input_port = draw_free_port(taken);
  taken.push_back(input_port);
  output_port = draw_free_port(taken);
  dead_addr = port_word_addr(REG_LINK_DEAD_LO, output_port);
  dead_bit = port_word_bit(output_port);
  $display("link_dead_write_sweep: input %0d, starved output %0d, WATCHDOG %0d", input_port,
           output_port, SweepWatchdog);
  starve_setup(input_port, output_port);

  stayed = 0;
  restarted = 0;
  reenabled = 0;
  for (int offset = SweepFirst; offset <= SweepLast; offset++) begin
    starve_start(input_port, output_port, last_flit, ids);
    waiting = '{ids[0], ids[1]};
    setup = last_flit + SweepWatchdog + offset - ApbSetupToReady;
    apb_write_planned(dead_addr, dead_bit, setup, pready, error);
    if (error) sb_error($sformatf("LINK_DEAD write 0x%08h: pslverr", dead_bit));
    $display("sweep: output %0d last flit %0d, LINK_DEAD write with apb_pready %0d at %s",
             output_port, last_flit, pready, cycle_offset_text("A+WATCHDOG", offset));

    // State once the write has acted and a death that the write left alone is seen. A write
    // before the firing does nothing, so the port dies as if it had not been made.
    while (int'(cycle) < pready + WriteActs
           || int'(cycle) <= last_flit + SweepWatchdog + DeathIrqSlack) begin
      tb_wait(1);
    end
    fault_read(dead_addr, data);
    first_death = starve_irq_after(last_flit);
    if (first_death >= 0 && (first_death - last_flit < SweepWatchdog ||
                             first_death - last_flit > SweepWatchdog + DeathIrqSlack)) begin
      sb_error($sformatf("output %0d: irq %0d cycles after the last flit, expected %0d to %0d",
                         output_port, first_death - last_flit, SweepWatchdog,
                         SweepWatchdog + DeathIrqSlack));
    end

    if ((data & dead_bit) != 0) begin
      stayed++;
      $display("sweep: death irq %0d, still dead", first_death);
      if (first_death < 0) begin
        sb_error($sformatf("output %0d: LINK_DEAD reads 1 in cycle %0d and irq never rose",
                           output_port, cycle));
      end else if (first_death < setup) begin
        sb_error($sformatf({"output %0d: dead from irq cycle %0d, before the LINK_DEAD write ",
                            "was set up in cycle %0d, and the write did not re-enable it"},
                           output_port, first_death, setup));
      end
    end else if (first_death >= 0) begin
      // Re-enabled. A packet on the other message class's VC, whose credits the output still
      // holds, must leave on the port. A probe on VC 0 would wait behind the starved packets.
      reenabled++;
      header = hdr_make(terminal_address(output_port), terminal_address(input_port), ProbeFlits,
                        1);
      probe = pkt_create(input_port, NUM_LEVELS, header);
      pkt_send(probe);
      waiting.push_back(probe);
      tb_wait(ProbeSettle);
      $display("sweep: death irq %0d, re-enabled, packet after it left %0d", first_death,
               pkt_out_done[probe]);
      if (!pkt_out_done[probe] || pkt_out_port[probe] != output_port) begin
        sb_error($sformatf({"output %0d: re-enabled by the LINK_DEAD write with apb_pready in ",
                            "cycle %0d (%s, A the last flit), but %s sent after it did not ",
                            "leave on it"}, output_port, pready,
                           cycle_offset_text("A+WATCHDOG", offset), pkt_text(probe)));
      end
    end else begin
      // The write won, the first packet still waits and the count restarted with the write
      restarted++;
      int_status_clear('1);
      cleared = int'(cycle);
      starve_wait_irq(cleared, pready + SweepWatchdog + WriteActs + DeathIrqSlack + 40);
      second_death = starve_irq_after(cleared);
      $display("sweep: write won, next death irq %0d", second_death);
      if (second_death < 0 || second_death < setup + SweepWatchdog ||
          second_death > pready + WriteActs + SweepWatchdog + DeathIrqSlack) begin
        sb_error($sformatf({"output %0d: LINK_DEAD write with apb_pready in cycle %0d (%s, A ",
                            "the last flit) left the port live, and its next death irq came in ",
                            "cycle %0d, expected %0d to %0d"}, output_port, pready,
                           cycle_offset_text("A+WATCHDOG", offset), second_death,
                           setup + SweepWatchdog,
                           pready + WriteActs + SweepWatchdog + DeathIrqSlack));
      end
    end
    starve_recover(output_port, waiting);
  end
  starve_finish();
  $display("link_dead_write_sweep: %0d writes, %0d won, %0d re-enabled, %0d acted before",
           SweepLast - SweepFirst + 1, restarted, reenabled, stayed);
  tb_figure("link_dead_write_sweep_positions", real'(SweepLast - SweepFirst + 1), ">=", 17.0);
endtask

// A write of 1 to the LINK_DEAD bit of a live, starving port halfway through its count does
// nothing, so the port dies on time
task automatic test_link_dead_write_live();
  logic [15:0] dead_addr;
  logic [31:0] dead_bit;
  logic [31:0] data;
  logic error;
  int taken[$];
  int ids[2];
  int waiting[$];
  int input_port;
  int output_port;
  int watchdog;
  int last_flit;
  int setup;
  int pready;
  int death;

  cfg_terminal_fabric();
  input_port = draw_free_port(taken);
  taken.push_back(input_port);
  output_port = draw_free_port(taken);
  dead_addr = port_word_addr(REG_LINK_DEAD_LO, output_port);
  dead_bit = port_word_bit(output_port);
  starve_setup(input_port, output_port);

  for (int round = 0; round < LiveRounds; round++) begin
    watchdog = rand_range(LiveWatchdogMin, LiveWatchdogMax);
    cfg_watchdog(watchdog);
    starve_start(input_port, output_port, last_flit, ids);
    setup = last_flit + watchdog / 2 + round - 1 - ApbSetupToReady;
    apb_write_planned(dead_addr, dead_bit, setup, pready, error);
    if (error) sb_error($sformatf("LINK_DEAD write 0x%08h: pslverr", dead_bit));

    // Still live after the write, and dead on time
    fault_read(dead_addr, data);
    if ((data & dead_bit) != 0 || starve_irq_after(last_flit) >= 0) begin
      sb_error($sformatf("output %0d: dead by cycle %0d, %0d cycles after its last flit",
                         output_port, cycle, int'(cycle) - last_flit));
    end
    starve_wait_irq(last_flit, last_flit + 2 * watchdog + 40);
    death = starve_irq_after(last_flit);
    $display("live write: output %0d, WATCHDOG %0d, last flit %0d, apb_pready %0d, death irq %0d",
             output_port, watchdog, last_flit, pready, death);
    if (death < 0 || death - last_flit < watchdog ||
        death - last_flit > watchdog + DeathIrqSlack) begin
      sb_error($sformatf({"output %0d, WATCHDOG %0d: LINK_DEAD written with 1 while live, ",
                          "apb_pready %0d cycles after the last flit; irq for the death %0d ",
                          "cycles after the last flit (%0d after apb_pready), expected %0d to ",
                          "%0d"}, output_port, watchdog, pready - last_flit,
                         (death < 0) ? -1 : death - last_flit, (death < 0) ? -1 : death - pready,
                         watchdog, watchdog + DeathIrqSlack));
    end
    tb_wait(DeathIrqSlack);
    fault_read(dead_addr, data);
    if ((data & dead_bit) == 0) begin
      sb_error($sformatf("output %0d: LINK_DEAD reads 0 after its death irq", output_port));
    end
    waiting = '{ids[0], ids[1]};
    starve_recover(output_port, waiting);
  end
  starve_finish();
  tb_figure("link_dead_write_live_rounds", real'(LiveRounds), ">=", 3.0);
endtask
