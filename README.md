# Kelvin-RTR

Kelvin-RTR is a 64-port, eight-VC dragonfly fabric router in SystemVerilog.
Every port carries 512-bit flits with per-VC credits, and the crossbar is
built from an 8 x 8 array of tiles with row and column buffers. The block
runs on one clock, targeted at 450 MHz on ASAP7, and is managed through an
APB4 register block.

```
            row bus of row r (one per input, reaches the 8 tiles of the row)
  rx[p] --> input port p ===========+=================+======== ...
  (link)    (checks, credits,       |                 |
             route, 256-flit buf)   v                 v
                              tile (r,0)         tile (r,c)
                              row buffers        row buffers (one per input of row r)
                              subswitch 8x8      subswitch 8x8
                                  |                   |  column channel to row ro
                                  v                   v
                              ... column c ... column buffers of tile (ro,c)
                                                      |  (one per row)
                                                 output allocator
                                                      |
                                                 output port o --> tx[o] (link)
```

## Features

| feature | state |
|---|---|
| 64 credit-based flit ports, 512-bit, 8 VCs, `ready` and `partner_ready` | built |
| Input checks with counted reasons, drop whole or error tail, input timeout | built |
| Credit grants with allotment, reservation, total check and allotment-sum rule | built |
| 256-flit input buffer with 32 linked lists (VC x service class) | built |
| Routing from double-banked group and in-group tables, flow hash, next live link, level rule | built |
| Row buses, row buffers with reserved slots and blocked bits | built |
| Subswitch VC and switch allocation, column channels, column buffers | built |
| Output allocator with link-VC ownership, downstream credit counters | built |
| APB4 register block, C register header (`sw/klv_regs.h`) | built |
| Per-port and per-VC flit, packet, stall, discard and non-minimal counters in a RAM bank per tile, read-clear mode | unit-tested (`make unit`), no top-level test yet |
| Interrupt causes for link dead, drain done and reset done, port reset and re-enable registers | unit-tested (`make unit`), no top-level test yet |
| UGAL adaptive and progressive non-minimal routing, congestion estimate and broadcast, least loaded parallel link | built; top-level adaptive tests not written yet |
| Service-class deficit weights, requester-count fair shares and wait escalation at the row bus, subswitch and output | built |
| Dead-link watchdog, drain, port reset | not built |
| Formal proofs of the VC buffer, the round-robin arbiter and the output port (`make formal`) | built; input port and switch slice not proved |
| Coverage, synthesis and layout runs | not built |
| Dead-link watchdog, drain, port reset | in RTL; no top-level test yet |
| Formal proofs, coverage, synthesis and layout runs | not built |

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/klv_router.f` |
| `rtl/asap7/` | simulation models of the ASAP7 RAM macros the wrappers map to |
| `dv/tb/` | top-level testbench: link partners, APB model, reference model, scoreboard |
| `dv/tests/` | top-level tests, and in `cases/` the regression list and named seeds |
| `dv/unit/` | unit testbenches of the primitives and the harder units |
| `dv/mutants/` | the mutant table |
| `formal/` | SymbiYosys proofs, their harnesses and checkers, and the Verilator run of the checkers |
| `doc/` | interface specification, microarchitecture, design review |
| `sw/` | register header |
| `syn/`, `scripts/` | elaboration script and the short scripts behind the make targets |

## How to run

The tools are Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA and
GNU make. The test command is:

```
make lint elab test
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches, then every line of `dv/tests/cases/regression.list` on the 64-port build |
| `make probe` | runs `uniform_random` with the lost-cycle probes and prints, per arbitration point, the cycles lost by cause |
| `make mutants` | applies each row of the mutant table to a copy and runs its test; outside CI and not yet run |
| `make formal` | runs the harness checkers in Verilator (`make formal-sim`), then the prove and cover task of every `formal/*.sby` on the reduced build, three at a time with a 10-minute limit each; outside CI, about 3 minutes, needs SymbiYosys, abc and yices |
| `make tb` | builds the 64-port testbench once, in `build/tb` |
| `make unit` | builds and runs every unit testbench, each with a cycle watchdog bound in |
| `make mutants` | runs the mutant rows whose catching test is a unit testbench (see below) |
| `make regress` | runs every line of `dv/tests/cases/regression.list` on the built testbench and prints the tally of all results |
| `make test` | `tb`, `unit`, `mutants`, then `regress` |
| `make mutants-top` | runs the mutant rows caught by top-level tests, one full testbench build each; outside CI |
| `make soak` | runs `dv/tests/cases/soak.list` on the built testbench; outside CI |
| `make synth` | synthesis and pre-placement timing on ASAP7 (see below); outside CI |

`JOBS` sets the parallel builds and runs (default `nproc`). Full-size
simulations run in parallel up to the free memory at about 2.6 GB each, and
`KLV_SIM_JOBS` caps them further on a shared machine.

The reduced build (2 x 2 tiles, 2 VCs, 4-flit buffers, 128-bit flits) is
selected with `+define+KLV_SMALL`.

### Continuous integration

CI runs `bash .ci/run`. It installs its Debian packages (one `apt-get
update`, then `apt-get install`), checks that Verilator, slang and Yosys are on
the path, and runs the steps of `make lint elab test`. The full-size
testbench build takes most of the time, so it runs in the background while
lint, elaboration, the unit testbenches and their mutants run beside it.
The regression then runs on the one binary, and the last line is the tally
over unit tests, mutant rows and regression tests, `N passed, N failed`.

One run of `.ci/run` from a clean clone was measured on the shared 8-core
development machine, under a load average of about 17 from other work and
with `KLV_SIM_JOBS=2`, because at most two full-size simulations may run at
once there. Lint and elaboration took 3.5 minutes, the unit testbenches 5,
their mutants 5.5, and the testbench build, beside them, 17.8 minutes.
The regression runs took 47 to 263 seconds each, except the two seeds of
`framing_errors`, which took 964 and 1,128 seconds, with the simulations
getting about a quarter of a core each on the loaded machine. The whole run took 52 minutes 44 seconds and
closed with `51 passed, 0 failed` (9 unit runs, 20 killed mutant rows and 22
regression runs, besides the known failure and 6 mutant rows that left the
table or are equivalent). On a dedicated machine with memory for eight
simulations, the regression is bound by one `framing_errors` seed.
Splitting its 59 cases over several runs (the test already takes a case file
through `+FRAMING_CASES`) is the next step toward ten minutes and has not
been done.

The unit testbenches run for a few seconds each but took minutes to compile
at `-O1`, so they are built at `-O0` through ccache. The mutant builds differ
from the clean ones in one line, so most of their objects come from the
cache. The 64-port testbench keeps `-O1` for the simulation code, where the
regression spends its time, and builds the run-once construction code at
`-O0`.

## Measured results

The figures below were printed by the tests of `make test` (64-port build,
Verilator 5.052, random initial state, assertions on). Nothing has been laid
out yet.

| figure | target | measured | test |
|---|---|---|---|
| zero-load head latency, worst port pair | at most 16 cycles | 13 cycles | `latency` (`make test`) |
| zero-load head latency with adaptive routing on, worst port pair | at most 16 cycles | 14 cycles | `latency` and `dr13_latency` with `+ADAPTIVE` (outside `make test`) |
| zero-load head latency with adaptive routing on, terminal ports to other groups | at most 16 cycles | 14 cycles | `latency` with `+ADAPTIVE +LATENCY_GROUPS` (outside `make test`) |
| uniform random 8-flit traffic, accepted flits per port per cycle | at least 0.87 | 0.872 | `uniform_random` (`make test`); lost cycles by cause in `make probe` |
| owner streaming past a waiting head of the same input (DR-2) | 1 cycle per flit | 1.0 cycle per flit | `dr2_owner_streams` (`make test`) |
| `rst_n` release to `ready` | at most 3 cycles | 3 cycles | `global_reset` (`make test`) |

The unit testbenches report their own rates. `tb_klv_dwrr` gives the four
classes 0.533, 0.267, 0.133 and 0.067 of the flits under weights 8:4:2:1
with 8-flit, 33-flit and mixed packets, and an escalated head waits at most
66 cycles against a threshold of 100 plus one 33-flit packet. In `tb_tile_switch` a column
output and a row input each move 1.0 flit per cycle and eight inputs sharing
one column VC hand it over 47 times with no idle cycle. In `tb_tile_output`
back-to-back packets on one link VC from one, two or eight rows leave with no
idle cycle. `tb_klv_adaptive` checks the UGAL compare against the
specification's decision function on 20,000 random cases and the estimator
cycle by cycle against a model of its filter, and `tb_klv_adaptive_port`
checks decisions, header rewrite and queued heads in one input port.

### Synthesis and timing

`make synth` synthesizes with Yosys (`read_slang`) to the ASAP7 cells of
OpenROAD-flow-scripts at the slow corner (SS, RVT) and times the netlists
with OpenSTA before placement. The setup is in `syn/config.tcl` and the
constraints in `syn/klv.sdc`, which is commented with the reason for every
delay and exception. The clock is 2,222 ps (450 MHz) with 50 ps of setup
uncertainty. Ports inside a tile get a quarter of the cycle on each side,
link and APB pins a third, and the tile ports that cross the array (row
buses, column channels, their credits and blocked bits, configuration and
counters) 60 % of the cycle as wire budget, because they are meant to be
registered at both ends. Only data pins are timed. The reset is unbuffered
before placement, so its recovery is left to the layout run.

One tile is about 374,000 cells, so the flattened router would be about 24
million and does not fit the 24 GB machine. It is synthesized in three parts
instead. The tile is synthesized once as a whole, with every unit kept as
its own module so that each unit is also timed on its own, the register
block is synthesized alone, and the top is synthesized with the 64 tiles and
the register block as instances and timed against timing models written from
their netlists. A unit placed several times (the VC buffer as row and as
column buffer) is timed once per place. The tile run needs about 25 minutes
and 0.9 GB, the timing about 15 minutes.

| block | cells | area (um2) | macros | worst slack (ps) | worst flop-to-flop slack (ps) |
|---|---|---|---|---|---|
| `klv_tile` (whole tile) | 373,585 | 69,895 | 218 | -1185.9 | -280.1 |
| `klv_input_port` | 76,866 | 17,873 | 26 | -847.0 | -280.1 |
| `klv_input_front` (alone) | 14,401 | 2,164 | 0 | 258.7 | 728.0 |
| `klv_route_unit` (alone) | 16,434 | 4,711 | 8 | -92.9 | 110.6 |
| `klv_input_buffer` | 40,818 | 10,184 | 18 | 402.3 | 958.5 |
| `klv_rowbus_arbiter` | 9,045 | 1,200 | 0 | -603.4 | 949.0 |
| `klv_tile_switch` | 222,725 | 34,160 | 96 | -1185.9 | -268.7 |
| `klv_subswitch_alloc` | 77,943 | 8,153 | 0 | -1034.5 | 481.8 |
| `klv_crossbar` | 65,696 | 7,837 | 0 | 704.5 | 1757.4 |
| `klv_vc_buffer` (row buffer) | 7,819 | 1,933 | 12 | 541.2 | 1225.2 |
| `klv_tile_output` | 73,990 | 17,862 | 96 | 307.4 | 518.0 |
| `klv_output_alloc` | 2,015 | 249 | 0 | 463.1 | 1441.4 |
| `klv_output_port` | 11,362 | 1,378 | 0 | 585.0 | 1525.0 |
| `klv_vc_buffer` (column buffer) | 5,834 | 1,730 | 12 | 755.9 | 1359.6 |
| `klv_regs` | 99,944 | 12,723 | 0 | 582.9 | 1480.9 |

The worst slack covers all paths, including those that start or end at a
port with the budgets above. The flop-to-flop slack leaves the ports out.

The input front and route unit rows come from runs of each unit alone with
the same scripts, after both were changed to take the configuration from a
register of their own. The input front now keeps a copy of the port's
allotments and of its own port role, and the route unit a copy of every
routing field except the active bank. Run on main before the change, the
same commands gave -476.8 ps for the input front (`cfg_global[214]`, the
port role, to `delta_claim_q`) and -701.2 ps for the route unit
(`cfg_global[156]`, the port roles, to `route_front_reason_s4`). After it,
the route unit's worst path starts at `cong_estimate` from the congestion
estimator, a port inside the tile with the quarter-cycle budget, and runs
1.7 ns through the least loaded pick to `route_front_side_s4`. Its
configuration inputs now have +188.4 ps, from `active_bank` to the group
table address. Each unit takes under two minutes with these commands, shown
for the route unit:

```
mkdir -p build/synth_unit
KLV_SYN_TOP=klv_route_unit KLV_SYN_OUT=build/synth_unit \
  yosys -q -l build/synth_unit/klv_route_unit.log -c syn/synth.tcl
KLV_STA_NETLIST=build/synth_unit/klv_route_unit.v KLV_STA_BLOCKS=klv_route_unit \
  KLV_STA_REPORTS=build/synth_unit sta -no_splash -exit syn/sta.tcl
```

The other rows and the paths below come from the tile run and have not been
repeated. These are the ten worst paths of that run, with the bits of one
bus counted once. The first eight start at a tile input that crosses the
array and feeds allocation logic with no register at the receiving tile,
and the last two run between flops of the input port and of the switch
slice. The configuration paths of the input front and the route unit among
them no longer fail in the unit runs above:

| slack (ps) | block | start | end |
|---|---|---|---|
| -1185.9 | `klv_tile` | `subsw_colbuf_blocked[6]` | `u_tile_switch/g_row_input[7].u_row_buffer/front_meta_q[23]` |
| -1034.5 | `klv_subswitch_alloc` | `colbuf_blocked[6]` | `column_source[20]` |
| -1000.5 | `klv_subswitch_alloc` | `colbuf_blocked[6]` | `read_valid[7]` |
| -847.0 | `klv_input_port` | `rowbuf_input_blocked[40]` | `u_input_buffer/freed_slot_q[4]` |
| -770.3 | `klv_input_port` | `rowbuf_input_blocked[40]` | `u_input_buffer/link_q[552]` |
| -603.4 | `klv_rowbus_arbiter` | `rowbuf_input_blocked[40]` | `arbiter_buffer_bypass` |
| -472.7 | `klv_input_front` | `cfg_port[162]` | `delta_claim_q[4]` |
| -428.5 | `klv_route_unit` | `cfg_global[101]` | `route_front_port_s4[4]` |
| -280.1 | `klv_input_port` | `u_input_front/write_control_q[0]` | `u_input_buffer/link_q[552]` |
| -268.7 | `klv_tile_switch` | `g_row_input[7].u_row_buffer/count_q` | `g_row_input[7].u_row_buffer/front_meta_q` |

Each failing path is listed with its logic and a proposed fix in the known
issues below. The top's own logic is the reset synchronizer and 72 cells in
all. Its worst path, `table_write` from the register block to all 64 tiles,
shows -15,048 ps because it is one unbuffered net before placement, so it
is not a figure of the logic but a reminder that the broadcast needs a
buffer tree.

These figures come from the scripts behind `make synth` (`syn/synth.tcl`,
then `syn/sta.tcl` on its netlists), run one step at a time on this branch,
whose RTL is main's plus the reset synchronizer and RAM wrapper changes
described here. A complete `make synth` run from a
clean clone was started but cancelled in the queue for the large-build
slots, so the printed table of the target itself has not been seen yet.

## Mutants

`dv/mutants/mutants.tsv` holds 30 deliberate test bugs, one-line RTL faults
drawn once by `scripts/draw_mutants.sh` and committed before any run. Each
row is applied to a copy of the tree, never to the product. A row keeps the
text of its line as drawn, and the runner applies it to the line with exactly
that text nearest to the recorded number (within 200 lines), so rows follow
their lines while the designers edit the files. A row leaves the table only
when its line is gone or when the mutant does not build.

A row is killed only by a failing check of its testbench or by the cycle
watchdog. A build error or a wall-clock time-out is not a kill. A survivor
gets a new test or is shown equivalent in `dv/mutants/waivers.tsv`, and at most
two may be waived. Rows in a file with a unit testbench name that testbench,
and the others name a top-level test. `make mutants` runs the unit rows and
is part of `make test` and CI.

| result | rows |
|---|---|
| killed | M01, M02, M03, M04, M05, M07, M08, M10, M11, M12, M13, M14, M15, M17, M22, M23, M25, M26, M27, M29 |
| shown equivalent | M19, M21, M24 (an extra loop pass that only writes an element past the end of an array) |
| left, does not build | M18 (macro build of `klv_ram_1r1w`), M30 (the width check of `klv_lfsr` rejects the 32-bit LFSR of `tb_klv_misc`) |
| left, line gone | M28 (the macro choice moved from `klv_ram_1r1w` into `klv_pkg::macro_pick`) |
| waived | none |
| not run | M06 (`routing`), M09, M16, M20 (`allotment_sum`) |

The four rows with a top-level catching test are not run. Each needs its own
full-size testbench build with the mutant in it, which took 17.8 minutes in
the measured CI run, and then its test (105 to 121 seconds for `routing`,
and 107 seconds for `allotment_sum`). That is over an hour of builds for four
rows, each needing one of the two machine-wide slots for large builds, so
they stay outside CI in `make mutants-top`, which has not been run.

M04 survived the first run. It was killed after `tb_klv_input_front` gained a
check that a body flit without credit between packets starts no discard, so
the next body flit counts as an orphan.

## Known issues

| issue | reason |
|---|---|
| `uniform_random` fails: 0.813 flits per port per cycle against the target of 0.87 | The test keeps all traffic of an input on two VCs and one service class, so one input queue blocks behind a packet whose row buffer is full. A head that waits for a column VC is blocked and holds only its reserved row-buffer slot, so after a handover its body arrives a few cycles behind the head. Neither cause has been measured apart yet. |
| Adaptive routing at the top level | the tests `adaptive_target`, `adaptive_progressive`, `dr3_terminal_hotspot`, `dr5_estimate_rises`, `dr6_adaptive`, `adaptive_staleness`, `adaptive_latency` and `adaptive_random`, and the `+ADAPTIVE=1` seeds of the other tests, are in `make test` but listed as known failures. Each of them writes `GROUP_COUNT`, `CONG_CTRL` or `UGAL_BIAS` before it turns adaptive routing on, as the specification requires, and the register block refuses these writes, so every run stops at its setup. The four-times adaptive target therefore has no figure yet. The reference model checks each adaptive exit against its legal set (minimal candidates, or a non-minimal port of an intermediate group below `GROUP_COUNT`), and the UGAL compare alone passes `tb_ugal_model` |
| Adaptive registers | `CONG_CTRL`, `UGAL_BIAS`, `GROUP_COUNT` and `IN_COUNTER` select 18 are specified, but the register block still drives their reset values and does not count the non-minimal event; the dead-link vector of the route unit is tied to zero until the fault controller drives it |
| Hotspot tests fail: `hotspot_fair`, `hotspot_rows`, `hotspot_classes`, `hotspot_classes_split`, `hotspot_age_default`, `hotspot_age_min` | Service-class weights, requester-count weighting and aging are not built, and every arbiter is plain round robin. Measured on the `make tb` build, in `hotspot_fair` the seven inputs in the output's own row get 1.129 of an equal share against at most 1.05, and in `hotspot_rows` an input alone on its VC in its row gets 20.6 times an equal share. The other four stop at the first write of `CLASS_WEIGHT` or `AGE_THRESHOLD`, which the register block does not have yet. |
| Adaptive routing at the top level | the tests `adaptive_target`, `adaptive_progressive`, `dr3_terminal_hotspot`, `dr5_estimate_rises` and `adaptive_staleness` are not written yet, so the four-times adaptive target has no figure, and the reference model gives exact ports only with adaptive routing off. With `+ADAPTIVE` the terminal-fabric latency tests pass but make no decision (DR-3) |
| Adaptive registers | `CONG_CTRL`, `UGAL_BIAS`, `GROUP_COUNT` and `IN_COUNTER` select 18 are specified, but the register block still drives their reset values and does not count the non-minimal event; the dead-link vector of the route unit is tied to zero until the fault controller drives it |
| Hotspot shares and waits (DR-1, DR-4, DR-12) | the arbitration is built and its unit testbenches pass, but the top-level hotspot tests (`hotspot_fair`, `hotspot_classes`, `hotspot_age_default`, `hotspot_age_min`) and the class queueing of the link partner model have not been run against it yet |
| An owner that starts after a waiting packet of the same input | `tb_switch_waiting_first` fails: a waiting 8-flit packet fills its row buffer while nothing of its input streams there, and a packet of the same input that then takes a free column VC streams 33 flits in 46 cycles instead of at most 37 until the waiting head gets its VC. This is the price of letting whole waiting packets leave the input queue, which the throughput target needs (see the architecture document, "Throughput under uniform traffic") |
| Dead-link watchdog, drain and port reset | not built; reasons 13 and 14 are reserved |
| Coverage, `make synth` and `make pnr` | not built; no timing figure exists. Two estimates from unsized runs of single units put the subswitch switch allocation and the row-bus arbiter loop near 2.2 ns against the 2.22 ns clock, so both are at risk |
| Formal coverage | the input port, the input buffer and the switch slice have no proof, so ownership on the column channel and drop accounting rest on simulation; the output proofs check credits only with the link up, and reset is proved only at the start (see the microarchitecture's "Formal proofs" section) |
| Service-class weights, requester-count weighting and aging at the arbiters | not built; every arbiter is plain round robin, so DR-1, DR-4, DR-12 and the hotspot targets have no test yet |
| Dead-link watchdog, drain and port reset | built and checked by the `tb_klv_fault_ctrl` unit testbench only; the top-level tests are not written yet. Flits that the input flush of a port reset discards are not counted under any reason |
| Formal proofs, coverage, `make synth` and `make pnr` | not built; no timing figure exists. Two estimates from unsized runs of single units put the subswitch switch allocation and the row-bus arbiter loop near 2.2 ns against the 2.22 ns clock, so both are at risk |
| Mutants | the table of 30 deliberate test bugs is drawn and committed in `dv/mutants/mutants.tsv`, and `make mutants` runs it, but it has not been run and is not part of CI |
| Full-size lint and elaboration | Verilator `-Wall` and Yosys run on one full-size tile and on the whole router in the reduced build, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB, so CI does not run them |
| Input bypass handover | one idle row-bus cycle can appear when an input switches from the zero-load bypass to reading its buffer |
| Counters without a source yet | `OUT_COUNTER` select 3 and the drain part of `VC_COUNTER` kind 4 read 0 until the drain is built |
| Bound checkers at time zero | in simulation, with `rst_n` low from time zero and no falling edge, some checkers fire in the first cycle from random initial state; the testbench drives a reset edge at 0.5 ns, and the checkers should be disabled on the raw reset |
| Formal proofs, coverage and `make pnr` | not built |
| Timing at 450 MHz (`make synth`) | missed by the tile. Column-buffer blocked bits from other tiles feed subswitch VC and switch allocation and the row buffer read without a register at the tile (2.0 ns of logic after the port, -1186 ps with the wire budget). Row-buffer blocked bits feed the row-bus arbiter and the input buffer's free list the same way (-847 ps). The input front and the route unit now register the configuration they use (alone, the input front went from -476.8 to +258.7 ps and the route unit from -701.2 to -92.9 ps, see Synthesis and timing). The route unit's remaining failure is the least loaded pick behind `cong_estimate`, which is timed here with a quarter-cycle input budget and has not been checked in a tile run. Inside the input port, a written flit goes through the buffer's bypass, the arbiter and the free-list update in one cycle (-280 ps flop to flop). The fixes are with the owners of those units: register the crossing credit and blocked bits and the configuration at the receiving tile, split VC from switch allocation, and register the arbiter's pop. The configuration broadcast from the register block to 64 tiles also needs a buffer tree or a pipelined distribution that keeps the bank swap at the cycle the interface specification fixes. |
| Mutant rows caught by top-level tests | M06, M09, M16 and M20 are not run in CI because each needs its own full-size testbench build; `make mutants-top` runs them and has not been run yet |
| Full-size lint and elaboration | Verilator `-Wall` and Yosys run on one full-size tile and on the whole router in the reduced build, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB, so CI does not run them |
| Input bypass handover | one idle row-bus cycle can appear when an input switches from the zero-load bypass to reading its buffer |
| Register block | has no unit testbench of its own; it is exercised by every top-level test through the APB model |
| Arrival order across service classes | packets of different service classes on one input VC may pass each other, as the interface specification now states; `+ORDER_PER_VC` makes the scoreboard check the stricter order and shows it |
| `link_dead_three_waiting`, `port_reset_terminal` and `port_reset_local` fail | On the last `make tb` build the drain completes and `DRAIN_DONE` and `RESET_DONE` set, and the three tests failed only on `INT_STATUS` bit 14. The reference model counted an ordered packet toward a down terminal or in-group port as ordered dead, where the interface specification makes it unroutable; the model now follows the specification, and the tests have not been run against it yet. |
| `link_cut_ordered` fails | Ordered packets hashed to the dead link are dropped as ordered dead (1728 in seed `cut_ordered_a`), but `OUT_COUNTER` select 0 of the cut port reads 2872 flits sent where the scoreboard saw 2874. The cause is not known yet. |
