# Kelvin-RTR

Kelvin-RTR is a 64-port, eight-VC dragonfly fabric router in SystemVerilog.
Every port carries 512-bit flits with per-VC credits, and the crossbar is
built from an 8 x 8 array of tiles with row and column buffers. Routing is
table-driven and minimal, with UGAL adaptive and progressive non-minimal
routing on top. The block runs on one clock, targeted at 450 MHz on ASAP7,
and is managed through an APB4 register block with one interrupt.

Release 1.0 is not declared yet: 450 MHz, DR-4 fairness, DR-15 and a
complete layout run are missed (see the known issues).

```
            row bus of row r (one per input, reaches the 8 tiles of the row)
  rx[p] --> input port p ===========+=================+======== ...
  (link)    (checks, credits, route,|                 |
             UGAL, 256-flit buffer  v                 v
             with a list per        tile (r,0)         tile (r,c)
             VC, class, column)     row buffers        row buffers (one per input of row r)
                                    subswitch 8x8      subswitch 8x8
                                        |                   |  column channel to row ro
                                        v                   v
                                    ... column c ... column buffers of tile (ro,c)
                                                            |  (one per row)
                                                       output allocator, congestion estimate,
                                                       fault and drain controller
                                                            |
                                                       output port o --> tx[o] (link)
```

The interface specification is `doc/interface.rst` and the
microarchitecture `doc/architecture.rst`. `doc/verification.rst` describes
CI, coverage and the mutant method, `doc/implementation.rst` synthesis and
layout, and `doc/design_review.rst` lists each design-review finding with
its test.

## Features

| feature | state |
|---|---|
| 64 credit-based flit ports, 512-bit, 8 VCs, `ready` and `partner_ready` | in, tested at the top |
| Input checks with counted reasons, drop whole or error tail, input timeout | in, tested at the top |
| Credit grants with allotment, reservation, total check and allotment-sum rule | in, tested at the top |
| 256-flit input buffer with 256 linked lists per port (arrival VC x service class x destination column), two-level row-bus arbiter with serving state per (column, VC), queued-packet count per output; row-buffer credits and blocked bits landed in flops, RAM read through an address register per macro group, a lone waiting packet held ready for the row bus | in, tested at the top |
| Routing from double-banked group and in-group tables, flow hash, next live link, level rule, atomic bank swap | in, tested at the top |
| UGAL adaptive and progressive non-minimal routing decided at enqueue, two distinct pre-drawn intermediate groups, least-loaded parallel link | in, tested at the top |
| Congestion estimate per output and its broadcast to all inputs in 8 cycles | in, tested at the top |
| Row buses, row buffers, subswitch VC and switch allocation, column channels, column buffers, output allocator; row buses and column-buffer credits registered on entry to the switch slice | in, tested at the top |
| Service-class deficit weights, requester-count fair shares, link-VC shares by summed requester counts with look-ahead row deficits, escalation by a head's whole wait at the row bus, subswitch and output, a link VC kept for an escalated head on its way, the row-bus lift from the input, the lift of a row-buffer front by an escalated head behind it | in, tested at the top; DR-4 missed, see known issues |
| Dead-link watchdog, drain with error tail and discard counts, drain completion, ordered-dead rule, re-enable | in, tested at the top |
| Port reset with minimum ready-low time, input flush with error tails in row buffers | in, tested at the top |
| APB4 register block, C header `sw/klv_regs.h`, interrupt with link-dead, drain-done and reset-done causes | in, tested at the top |
| Per-port and per-VC flit, packet, stall, drop and non-minimal counters, clear and read-clear | in, tested at the top |
| Formal checks on the reduced build (`make formal`) | in CI; see "Formal" |
| Synthesis and pre-placement timing (`make synth`) | runs; 450 MHz missed |
| Code coverage and cover points (`make coverage`) | outside CI; not measured at full size on this RTL |
| Layout (`make pnr`) and gate-level checks (`make gate`, `make gate-x`) | layout: no complete run, see "Layout and gate level"; gate level: passes on the tree before the input-side pipelining |

## How to run

The tools are Verilator 5.052, clang 19 with LLVM 19, slang, Yosys with
`read_slang`, OpenSTA, SymbiYosys, eqy, OpenROAD-flow-scripts and GNU make.
The test command is:

```
make lint elab test
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make tb` | builds the 64-port testbench in `build/tb`, with the tile library compiled by clang 19 with a profile from four short training runs |
| `make unit` | builds and runs every unit testbench |
| `make mutants` | runs the mutant rows caught by unit testbenches |
| `make regress` | runs `dv/tests/cases/regression.list` on the built testbench and prints the tally |
| `make tb-small`, `make test-small` | the same testbench on the reduced build and `dv/tests/cases/regression_small.list` on it, for quick turns; outside CI |
| `make test` | `tb`, `unit`, `mutants`, then `regress` |
| `make formal` | the harness checkers in Verilator, then every proof task of `formal/*.sby` |
| `make formal-deep` | the unbounded and deeper proof attempts of `formal/deep/`, an hour each; outside CI |
| `make regress-extra` | second seeds and adaptive-on copies of `dv/tests/cases/regression_extra.list`; outside CI |
| `make mutants-top` | the mutant rows caught by top-level tests, one 64-port build each; outside CI |
| `make coverage` | the 64-port testbench with line, branch and cover-point counters, the regression list on it, and the report; outside CI |
| `make coverage-small` | the same counters on the reduced build with its list; outside CI |
| `make probe`, `make age-probe` | lost cycles per arbitration point in `uniform_random`, and where the longest head waits of `hotspot_age_min` go |
| `make synth` | synthesis and pre-placement timing on ASAP7; outside CI |
| `make pnr`, `make gate`, `make gate-x`, `make gate-rtl` | layout of the layout build and its gate-level checks; outside CI |

`JOBS` sets the parallel builds and runs (default `nproc`). The reduced
build (2 x 2 tiles, 2 VCs, 4-flit buffers, 128-bit flits) is selected with
`+define+KLV_SMALL`.

### Continuous integration

CI runs `bash .ci/run` in a fresh clone, as root with an empty `HOME`. It
installs its Debian packages (clang 19 and LLVM 19 among them, for the
tile library), checks that the EDA tools are on the path, runs the steps
of `make lint elab test formal` with the proofs, the unit testbenches and
their mutant rows beside the regression, and closes with one tally,
`N passed, N failed`. A test on `dv/tests/cases/known_failures.list` runs
and is reported but does not fail CI, and each has a row in the known
issues. `CI_JOBS` caps the parallel jobs. Every test that measures a
target or covers a design-review row is in CI with its full window.

| run (clean clone, empty `HOME`, 22 December 2026) | wall time | CPU time (user and system) | result |
|---|---|---|---|
| `CI_JOBS=2 taskset -c 0,1 bash .ci/run`, two cores, on the tree before the input-side pipelining and the row-front lift were merged | 59 min 55 s | 7,069 s | `135 passed, 0 failed`, 7 known failures run |
| `CI_JOBS=4 taskset -c 2-5 bash .ci/run`, four cores beside the two-core run, this tree's RTL | 38 min 18 s | 8,421 s | `138 passed, 0 failed`, 7 known failures run |
| `bash .ci/run`, all 6 cores of the development machine, this tree (a first attempt stopped in the testbench build when the machine's disk filled) | 28 min 26 s | 8,175 s | `138 passed, 0 failed`, 7 known failures run |

The CPU time of each step, from the `ci: cpu` lines:

| step | two cores | four cores |
|---|---|---|
| 64-port testbench build, empty ccache (tile library instrumented, trained and rebuilt) | 1,689 | 1,959 |
| `make lint`, `make elab` | 34, 27 | 35, 30 |
| unit testbenches | 598 | 857 |
| unit mutant rows, with the netlist and eqy checks of the survivors | 793 | 700 |
| `make formal`, the proof tasks and the Verilator run of the checkers | 513 | 591 |
| regression, 65 lines | 3,412 | 4,248 |
| of which the 4 share lines, each | 275 to 308 | 370 to 411 |
| of which the 4 age lines, each | 161 to 169 | 214 to 224 |
| whole run | 7,069 | 8,421 |

The four-core run shared the machine with the two-core run, which inflates
its CPU times, and this tree's tile is larger, so part of the difference is
the RTL. The 6-core run of the tree before (14,791 s, regression 9,149 s,
share lines 910 to 958 s each) had the tile library built by gcc at `-O1`;
the profiled clang build took about 60% off every 64-port line. The
wall-clock limits of `dv/tests/cases/regression.list` are five times each
line's larger CPU time of the two runs above plus 120 s. The second seeds
and adaptive-on copies of `dv/tests/cases/regression_extra.list`
(`make regress-extra`) and the top-level mutant rows (`make mutants-top`)
run outside CI and have not run on this tree. The compiler trials and the
simulation profile are in `doc/verification.rst`.

## Measured results

The figures below are printed by the tests of `make test` (64-port build,
Verilator 5.052, random initial state, assertions on), taken from the
clean-clone CI run of this tree on 4 cores (22 December 2026), and collected by
`make regress` from the lines that start with `FIGURE`.

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| zero-load head latency, worst port pair, adaptive off and on (DR-16) | at most 16 cycles | 13 cycles in both | `latency`, `dr13_latency` |
| zero-load latency of the pairs where a UGAL decision is taken | at most 16 cycles | 13 cycles | `adaptive_latency` |
| uniform random 8-flit traffic, accepted flits per port per cycle, adaptive off and on | at least 0.87 | 0.905 and 0.908 | `uniform_random`; lost cycles in `make probe` |
| 16 terminals to one remote group, minimal link at quarter-rate credits, adaptive on over off | at least 4 times | 36.0 times | `adaptive_target` |
| the same with 4 groups programmed (DR-18) | at least 4 times | 6.49 times | `adaptive_target_4groups` |
| progressive switch to non-minimal at the first local hop | every eligible packet | all of them | `adaptive_progressive` |
| intra-group packets sent non-minimally under a terminal hotspot (DR-3) | 0 | 0 | `dr3_terminal_hotspot` |
| ordered flows moved with adaptive routing on (DR-6) | 0 | 0 | `dr6_adaptive` |
| congestion estimate staleness | at most 8 cycles | 8 cycles | `adaptive_staleness` |
| owner streaming past a waiting head of the same input (DR-2) | 1 cycle per flit | 1.000 cycle per flit | `dr2_owner_streams` |
| idle cycles between back-to-back packets on one link VC (DR-11) | 0 | 0 | `dr11_back_to_back` |
| one flow of back-to-back 1-, 2-, 8- and 33-flit packets (DR-17) | 1 cycle per flit, no idle cycle | 1.000 cycle per flit, 0 idle cycles | `dr17_one_flow` |
| packets of an input to seven free columns while its packets to a stalled output wait (column queues) | the input's full offered rate | 1.000 flits per cycle into the input, free outputs 0.000 below their offered load | `column_queue_stall` |
| VC-1 packets past a stalled VC-0 packet of the same input (DR-15) | at least 0.99 flits per cycle | 0.331, missed | `dr15_vc_past_stalled` (known failure) |
| link death with dead and live packets in one column list at several inputs: drain discards counted, discards after drain done (DR-14) | all counted, 0 | 262 counted, 0 | `dr14_dead_in_column` |
| `rst_n` release to `ready` | at most 3 cycles | 3 cycles | `global_reset` |
| port reset: `ready` fall after the write, rise after the release | at most 4 cycles | 1 cycle each | `port_reset_*` |
| link declared dead after the last activity, `WATCHDOG` = 200 | at most 208 cycles | 204 cycles | `link_dead_three_waiting` |
| other ports' rate while a link dies | at least 0.95 | 0.997 | `link_dead_three_waiting` |
| input's new packet after its port reset, with its old flits in row buffers | 33 flits in at most 32 cycles after the head | 32 cycles | `port_reset_rowbuf` |

The 63-to-1 hotspot tests run 100,000 cycles each (the age tests 50,000 per
packet length):

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| each input's share, one VC | 0.95 to 1.05 of an equal share | 0.998 to 1.003 | `hotspot_fair` |
| each class's share, four classes on every input, weights 8:4:2:1 | 0.95 to 1.05 of its weight | 0.978 to 1.007 | `hotspot_classes` |
| the same with one class per input | 0.95 to 1.05 of its weight | 1.000 to 1.003 | `hotspot_classes_split` |
| each input's share with inputs alone on their VC in their row (DR-4) | 0.95 to 1.05 of an equal share | 0.903 to 4.982, missed | `hotspot_rows` (known failure) |
| longest head wait at the reset threshold 32,768, 8- and 33-flit packets | at most 32,832 cycles | 11,276 and 23,639 | `hotspot_age_default` |
| longest head wait at the minimum threshold 2,176, 8- and 33-flit packets | at most 2,240 cycles | 497 and 2,080; no head escalated for sure, against 407 of the 33-flit heads before the output rework (the test also counts the heads that could have escalated: at most 6,250 and 1,515) | `hotspot_age_min` |
| head held at its input and then at its output, minimum threshold | at most 2,240 cycles | 2,199 | `age_two_points` |
| head waiting for a link VC or a column VC held by a slow class-3 owner | at most 2,240 cycles | 2,200 and 2,204 | `age_slow_owner` |
| escalated head behind a row-mate at a row-buffer front, ahead of any next owner not escalated | at most 2,240 cycles | 2,203 | `escalation_row_front` |
| escalated head at an input behind a packet holding its row-buffer slots | at most 2,240 cycles | 2,208 | `escalation_row_slots` |
| drain discards at a dead global port after `DRAIN_DONE`, UGAL followers queued behind ordered packets | 0 | 0 | `drain_adaptive` |

### Synthesis and timing

`make synth` synthesizes with Yosys (`read_slang`) to the ASAP7 cells at the
slow corner (SS, RVT) and times the netlists with OpenSTA before placement,
at 2,222 ps (450 MHz) with the budgets of `syn/klv.sdc`. The tile is
synthesized as a whole with every unit kept and timed on its own, the
register block alone, and the top with 64 tile and register-block models.

The last `make synth` ran to its end on the tree just before this one
(commit 7d350f9, 22 December 2026, just under two hours). This tree
differs from it in the input port, which now has the input-side
pipelining, and in the switch slice, which now compares the stamps of the
heads behind each row-buffer front; neither has been through `make synth`
in this form.

| block | cells | area (um2) | macros | worst slack (ps) | flop to flop (ps) |
|---|---|---|---|---|---|
| `klv_tile` (whole tile) | 715,327 | 110,075 | 218 | -2,533.6 | -2,533.6 |
| `klv_input_port` | 165,684 | 28,942 | 26 | -2,923.4 | -2,533.6 |
| `klv_input_front` | 14,412 | 2,169 | 0 | 127.1 | 601.8 |
| `klv_route_unit` | 16,912 | 4,768 | 8 | -208.6 | -14.8 |
| `klv_input_buffer` | 62,101 | 12,906 | 18 | -248.3 | 614.3 |
| `klv_rowbus_arbiter` | 57,419 | 7,263 | 0 | -1,873.6 | -218.8 |
| `klv_tile_switch` | 385,414 | 52,651 | 96 | -563.0 | -563.0 |
| `klv_subswitch_alloc` | 139,481 | 15,282 | 0 | -756.2 | 79.2 |
| `klv_crossbar` | 67,959 | 8,133 | 0 | 702.5 | 1,752.9 |
| `klv_vc_buffer` (row buffer) | 19,476 | 3,234 | 12 | 727.8 | 1,227.7 |
| `klv_tile_output` | 145,076 | 25,728 | 96 | -123.7 | -46.6 |
| `klv_output_alloc` | 35,898 | 4,451 | 0 | 13.6 | 323.8 |
| `klv_output_port` | 10,295 | 1,101 | 0 | 748.6 | 1,673.9 |
| `klv_vc_buffer` (column buffer) | 10,235 | 2,157 | 12 | 707.9 | 1,368.4 |
| `klv_regs` | 92,602 | 12,213 | 0 | 582.9 | 1,273.0 |
| `klv_router` (top, with 64 tile and register-block models) | 19,792 | 7,041,883 | 0 | -1,280.0 | -1,280.0 |

The worst slack includes the paths from and to the unit's ports with their
budgets, and the flop-to-flop slack leaves the ports out. In that tree the
tile misses by 2.5 ns in the input port, from the input front's write
control through the bypass decision and the row-bus arbiter's pick over
64 (column, VC) pairs into the input buffer's list state, and the top by
1,280 ps on the row-buffer blocked bits that cross the array unregistered.
A `make synth` of the input-side pipelining without the ready picks gave
the whole tile -1,071.2 ps (input port -1,071.2, row-bus arbiter -905.4,
input buffer +9.4). The switch slice misses by 563 ps from a row buffer's
count into its RAM read enable and the subswitch allocator by 756 ps from
its row-front inputs. Details and the earlier runs are in
`doc/implementation.rst`.

### Formal

`make formal` on the reduced build (2 x 2 tiles, 2 VCs, 4-flit buffers,
128-bit flits, of which the harnesses drive 1 or 2 data bits), from the
4-core CI run of this tree (CPU time as sby reports it):

| task | result | CPU s |
|---|---|---|
| VC buffer (`klv_formal_vc_buffer`) | proved (unbounded) | 181 |
| round-robin arbiter (`klv_formal_rr_arbiter`) | proved (unbounded) | 0 |
| output port, link up and link drops (`klv_formal_output`, `klv_formal_output_link`) | proved (unbounded) | 38, 9 |
| subswitch allocator: column-VC ownership and column-buffer credits, with free lift requests | proved (unbounded) | 3 |
| input front: every flit written or counted as dropped, credits, allotment, reservation | proved (unbounded, k-induction over 3 steps with lemmas) | 2 |
| input buffer: list order, no loss or duplication, truncation, slot returns, with the read address stage | bounded, no failure to depth 8 | 5 |
| switch slice: tracked flit, column-VC owners, exact row-buffer and column-buffer credit balances | bounded, no failure to depth 12 | 50 |
| reduced router with link partners: tracked packet at most once and intact, flow order, column-VC and link-VC owners, exact credit balances on the row and column loops | bounded, no failure to depth 20 | 206 |
| cover tasks of the harnesses | every cover reached | 9 together |
| every property of the harnesses as assertions in a Verilator run of 20,000 cycles (`make formal-sim`) | pass | in the step's 591 |

The router check from reset does not reach the pins within depth 20.
`formal/deep/klv_formal_router_configured.sby` (`make formal-deep`, outside
CI) starts from the configured state instead: with ports 0 and 3 sending it
finds no failure to depth 17 (399 s), its covers show the tracked packet's
tail and an ordered second packet at the pins by step 14, and with all four
partners sending it found no failure to depth 14 before it was stopped
after 54 minutes. The unbounded attempts of the switch and the input
buffer were left undecided at a 590 s limit. The input buffer harness ties
the early and ready picks of the input-side pipelining to zero. Details
are in `doc/verification.rst`.

### Mutants

`dv/mutants/mutants.tsv` holds deliberate test bugs, one-line RTL faults
drawn by `scripts/draw_mutants.sh`, each applied to a copy of the tree and
never to the product. A row whose drawn line is gone leaves the table, and
a row whose line moved more than 200 lines fails. For a survivor, the
runner first compares the mutant's netlist with the clean one under the
unit's eqy gold script (equal netlists are equivalent), and only then runs
eqy, within 60 s of CPU. From the 4-core CI run of this tree (`make
mutants`, unit rows), 37 live rows:

| verdict | rows |
|---|---|
| killed by their unit testbench | 27: M01, M04, M05, M07, M08, M10, M11, M13, M22, M23, M25, M26, M27, M29, M33, M35 to M42, M44, M47, M48, M49 |
| equivalent | M21, M24, M50 (same netlist as the clean tree), M31, M32 (proved by eqy) |
| waived, with the reason in the table | M19, M34 |
| known failures | M43, M46, M51 (survivors, not proved equivalent) |
| left the table, line gone | M02, M03, M12, M14, M15, M17 (the input buffer before its pipelining), M28 |
| do not build | M18, M30 |

M06, M09 and M16 are the top-level rows of `make mutants-top`, outside CI
and not run on this tree. Method and waivers are in `doc/verification.rst`.

### Coverage

`make coverage` (the 64-port testbench with line, branch and cover-point
counters and the regression list on it) has not run on this RTL.
`make coverage-small` builds the same counters into the reduced build and
runs `dv/tests/cases/regression_small.list` on it. Its largest run took
45 MB against 42 MB without counters, so the counters are not what makes a
full-size coverage run large; the full-size run's memory has not been
measured again. The reduced list leaves out the 64-port tests, so its
figures are not the design's coverage and the target fails by design
(`klv_regs` under 90%, 15 of 47 cover points not hit). The method is in
`doc/verification.rst`.

### Layout and gate level

`make pnr` lays out the reduced build's input port with its three RAM
macros, because the reduced router is far past what routes here, and
`scripts/pnr_report.py` fails the run on any missing report, unrouted net,
DRC violation, corner without a timed path, or negative setup or hold
slack at either corner. No run has completed. The last, on the input port
of the tree before the input-side pipelining (commit 7d350f9), was stopped
in detailed routing after 2 hours with 695 router violations left:

| stage (`make pnr`) | worst setup, WC (ps) | failing setup endpoints | worst hold, BC (ps) |
|---|---|---|---|
| detailed placement | -835.2 | 603 | -9.1 |
| clock tree | -544.9 | 573 | +0.1 |
| global route | -602.9 | 582 | +2.2 |

Its worst path runs from the input `rowbuf_input_blocked` through the
row-bus arbiter into the input buffer's list tails, the path that the
input-side pipelining of this tree registers. A second attempt with LVT
cells beside RVT reached -179.6 ps after the clock tree. The input port of
this tree has not been laid out; on the pipelining without the ready picks
the last run missed setup by 6.2 ps after global route. `make gate`,
`make gate-x` and `make gate-rtl` synthesize the whole reduced router
through the flow and run the netlist in Icarus with the ASAP7 cell models:
on the tree before the input-side pipelining the netlist (213,106 cells,
12 macros) passed the directed port testbench `dv/gate/klv_gate_tb.sv`
(26 of 26 packets in 325 cycles, against 324 for the RTL) and left reset
with every control output known. Details are in `doc/implementation.rst`.

## Known issues

| issue | figure and reason |
|---|---|
| Timing at 450 MHz (`make synth`) | missed. The last complete run, on the tree before the input-side pipelining, gave the whole tile -2,533.6 ps and the top -1,280.0 ps, almost all in the input port's path from the write control and the blocked bits through the row-bus arbiter into the input buffer's list state; the switch slice misses by 563.0, the subswitch allocator by 756.2, the route unit by 208.6 and the tile output by 123.7 ps. The input-side pipelining of this tree gave the tile -1,071.2 ps in a run without the ready picks. This tree as a whole has not been through `make synth`, and the row-front stamp compares it adds (one 17-bit compare per row-buffer slot, 128 a tile) have not been timed |
| DR-4, an input alone on its VC in its row | `hotspot_rows` gives inputs 0.903 to 4.982 of an equal share against 0.95 to 1.05 (known failure). The level-0 inputs get 0.903 to 0.908 and the lone level-1 and level-2 inputs of the mixed row 2.7 and 5.0 times their share. Two attempts are behind this figure: the output rework of this tree (from 0.719 to 9.898 before it) and link-VC deficits with carry-over in place of the token reload, which gave 0.908 to 5.334 and is not in this tree, so the reload is not the cause |
| DR-15, VC-1 past a stalled VC-0 packet to the same column | `dr15_vc_past_stalled` gives 0.331 flits per cycle against 0.99 (known failure; 0.392 before the input-side pipelining), and `tb_switch_stalled_owner` shows it on one switch slice at 0.333 (known failure). The stalled VC-0 packet owns its column VC, so by the row-buffer sharing rule it is not blocked and keeps every shared slot. Blocking a VC whose front lacks column-buffer credit gave 1.000 but cost `dr2_owner_streams` and `escalation_row_front`; blocking only a body front gives 1.000 on the switch-slice testbench and has not run at full size |
| An owner that starts after a waiting packet of the same input | `tb_switch_waiting_first` streams 33 flits in 41 cycles against at most 37 (known failure), the price of letting whole waiting packets leave the input queue |
| Row-front lift | the stamps of heads behind a row-buffer front are compared, but not those behind a column-buffer front, and a head behind a front has no wait counter, so a wait past the 17-bit stamp's wrap (threshold plus 65,536 cycles) would read as not escalated there. `escalation_row_slots` passes by 32 cycles on one seed |
| Ready picks of the input | while a list is held ready, a new packet for another column cannot take the bypass and comes from the RAM two cycles later, and a normal pick right after a run of ready picks leaves the row bus idle for two cycles. The input buffer's formal harness ties the early and ready picks to zero |
| Coverage | `make coverage` has not run at full size on this RTL, so there are no line, branch or cover-point figures for it; the last (99.7% of lines, 99.0% of branches, 4 of 39 cover points never hit) are from the tree before the column queues. It is not in CI: the coverage build's tile library is not profiled, and the list would take about 18,000 s of CPU on it |
| Formal | the input buffer (depth 8), the switch slice (depth 12) and the reduced router (depth 20) are bounded checks, not proofs; the unbounded attempts were undecided. The router check from reset does not reach the pins, and the check from the configured state (outside CI) reached them only with two senders. "Exactly once" is checked as at most once, intact and in order |
| Mutant rows | M43 (an extra generate pass that writes only past the end of an array) and M46 in `klv_output_alloc` survive and are not proved equivalent; M43's netlist differs from the clean one by 45 gates on one VC slice's enables, so its equivalence is argued, not shown. M51 reads one element past the end of a packed array, which two-state simulation cannot see. M19 and M34 are waived, so both allowed waivers are used. M10, M13 and M42 are killed by the same two ordering errors of `tb_subswitch_age` |
| Layout (`make pnr`) | no complete run. On the input port of the tree before the input-side pipelining, setup missed by 602.9 ps after global route (hold met) on the unregistered blocked bits, and the run was stopped in detailed routing; LVT cells reached -179.6 ps after the clock tree. The layout constraints give the input delays no clock insertion delay, which flatters the slack after the clock tree. This tree's input port has not been laid out |
| Gate level | `make gate`, `make gate-x` and `make gate-rtl` passed on the tree before the input-side pipelining, not on this tree. The netlist takes one cycle more than the RTL in `klv_gate_tb` (325 against 324), not yet explained. The gate test is the directed `dv/gate/klv_gate_tb.sv`, not a test of `dv/tests`, because Icarus does not take the package's unpacked array parameters |
| Profiled testbench build | the tile library's profile comes from four short training lines; three lines outside the training were checked and gained 45 to 57%. `make mutants-top` copies now also train and build the tile library twice |
| Full-size lint and elaboration | Verilator and Yosys run on one full-size tile and on the whole reduced router, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB |
| `make regress-extra`, `make mutants-top` | not run on this tree |
| Arrival order across service classes | packets of different service classes on one input VC may pass each other, as the interface specification states; `+ORDER_PER_VC` makes the scoreboard check the stricter order |
