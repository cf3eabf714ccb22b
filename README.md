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
| 256-flit input buffer with 256 linked lists per port (arrival VC x service class x destination column), two-level row-bus arbiter with serving state per (column, VC), queued-packet count per output; row-buffer credits and blocked bits landed in flops, RAM read through an address register per macro group, an early read of a waiting open packet's front | in, tested at the top |
| Routing from double-banked group and in-group tables, flow hash, next live link, level rule, atomic bank swap; dead mask and estimates registered with the head | in, tested at the top |
| UGAL adaptive and progressive non-minimal routing decided at enqueue, two distinct pre-drawn intermediate groups, least-loaded parallel link | in, tested at the top |
| Congestion estimate per output and its broadcast to all inputs in 8 cycles | in, tested at the top |
| Row buses, row buffers, subswitch VC and switch allocation, column channels, column buffers, output allocator; row buses and column-buffer credits registered on entry to the switch slice | in, tested at the top |
| Service-class deficit weights, requester-count fair shares, link-VC shares by summed requester counts with look-ahead row deficits, escalation by a head's whole wait at the row bus, subswitch and output, the row-bus lift from the input, the lift of a row-buffer front by an escalated head behind it | in, tested at the top; DR-4 missed, see known issues |
| Ranking by virtual time (`VTIME_SCALE` register) | not in this tree: the register is stored and read back, and has no effect yet |
| Dead-link watchdog, drain with error tail and discard counts, drain completion, ordered-dead rule, re-enable | in, tested at the top |
| Port reset with minimum ready-low time, input flush with error tails in row buffers | in, tested at the top |
| APB4 register block, C header `sw/klv_regs.h`, interrupt with link-dead, drain-done and reset-done causes | in, tested at the top |
| Per-port and per-VC flit, packet, stall, drop and non-minimal counters, clear and read-clear | in, tested at the top |
| Formal checks on the reduced build (`make formal`) | in CI; see "Formal" |
| Synthesis and pre-placement timing (`make synth`) | runs; 450 MHz missed |
| Code coverage and cover points (`make coverage`) | outside CI; not measured at full size on this RTL |
| Layout (`make pnr`) and gate-level checks (`make gate`, `make gate-x`) | layout: no complete run; gate level passes, see "Layout and gate level" |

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
| `make test` | `tb`, `unit`, `mutants`, then `regress` |
| `make tb-small`, `make test-small` | the same testbench on the reduced build and `dv/tests/cases/regression_small.list` on it, for quick turns; outside CI |
| `make tb-small-narrow`, `make test-small-narrow` | the reduced build with 13-bit age stamps and 14-bit virtual time, which wrap within a test, and `dv/tests/cases/regression_small_narrow.list`; in CI |
| `make formal` | the harness checkers in Verilator, then every proof task of `formal/*.sby` |
| `make formal-deep` | the unbounded and deeper proof attempts of `formal/deep/`, an hour each; outside CI |
| `make regress-extra` | second seeds and adaptive-on copies of `dv/tests/cases/regression_extra.list`; outside CI |
| `make mutants-top` | the mutant rows caught by top-level tests, one 64-port build each; outside CI |
| `make coverage`, `make coverage-small` | line, branch and cover-point counters on the 64-port or the reduced testbench with its list, and the report; outside CI |
| `make probe`, `make age-probe` | lost cycles per arbitration point in `uniform_random`, and where the longest head waits of `hotspot_age_min` go |
| `make synth` | synthesis and pre-placement timing on ASAP7; outside CI |
| `make pnr`, `make gate`, `make gate-x`, `make gate-rtl` | layout of the layout build and its gate-level checks; outside CI |
| `make debian-packages` | prints the Debian packages that the build uses, which `.ci/run` installs |

`JOBS` sets the parallel builds and runs (default `nproc`). The reduced
build (2 x 2 tiles, 2 VCs, 4-flit buffers, 128-bit flits) is selected with
`+define+KLV_SMALL`.

### Continuous integration

CI runs `bash .ci/run` in a fresh clone, as root with an empty `HOME`. It
installs the Debian packages that `make debian-packages` names (clang 19
and LLVM 19 among them, for the tile library), checks that the EDA tools
are on the path, runs the steps of `make lint elab test formal` and the
narrow-stamp reduced list with the proofs, the unit testbenches and their
mutant rows beside the regression, and closes with one tally,
`N passed, N failed`. A test on `dv/tests/cases/known_failures.list` runs
and is reported but does not fail CI, and each has a row in the known
issues. `CI_JOBS` caps the parallel jobs. Every test that measures a
target or covers a design-review row is in CI with its full window. The
wall-clock limits of `dv/tests/cases/regression.list` are five times each
line's measured CPU time plus 120 s.

| run (clean clone, empty `HOME`, 24 December 2026) | wall time | CPU time (user and system) | result |
|---|---|---|---|
| `bash .ci/run`, all 8 cores of the development machine, commit bda9210 (this tree's RTL and tests; later commits change only README.md and doc/), with other builds running beside it | 55 min 58 s | 16,184 s | `170 passed, 0 failed`, 36 known failures run |

The CPU time of its steps, from the `ci: cpu` lines: testbench build with
an empty ccache 2,239 s, `make formal` 634 s, `make lint` 49 s, `make elab`
38 s, unit testbenches 1,147 s, unit mutant rows 810 s, the narrow-stamp
reduced build and its list 215 s, and the regression of 118 lines
11,050 s. The machine ran two unit syntheses and a testbench build at the
same time, so the wall time is longer than the CPU time alone would give.
A two-core run of this tree has not been made (see the known issues).

The second seeds and adaptive-on copies of
`dv/tests/cases/regression_extra.list` (`make regress-extra`) and the
top-level mutant rows (`make mutants-top`) run outside CI and have not run
on this tree. The compiler trials and the simulation profile are in
`doc/verification.rst`.

## Measured results

The figures below are printed by the tests of `make test` (64-port build,
Verilator 5.052, random initial state, assertions on) and collected by
`make regress` from the lines that start with `FIGURE`. They come from the
clean-clone CI run of this tree named above, except where a row names
another target.

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| zero-load head latency, worst port pair, adaptive off and on (DR-16) | at most 16 cycles | 13 cycles in both | `latency`, `dr13_latency` |
| zero-load latency of the pairs where a UGAL decision is taken | at most 16 cycles | 13 cycles | `adaptive_latency` |
| uniform random 8-flit traffic, accepted flits per port per cycle, adaptive off and on | at least 0.87 | 0.905 and 0.904 | `uniform_random`; lost cycles in `make probe` |
| 16 terminals to one remote group, minimal link at quarter-rate credits, adaptive on over off | at least 4 times | 35.1 times | `adaptive_target` |
| the same with 4 groups programmed (DR-18) | at least 4 times | 7.29 times | `adaptive_target_4groups` |
| progressive switch to non-minimal at the first local hop | every eligible packet | all of them | `adaptive_progressive` |
| intra-group packets sent non-minimally under a terminal hotspot (DR-3) | 0 | 0 | `dr3_terminal_hotspot` |
| ordered flows moved with adaptive routing on (DR-6) | 0 | 0 | `dr6_adaptive` |
| congestion estimate staleness | at most 8 cycles | 8 cycles | `adaptive_staleness` |
| owner and a follower that waited behind it, 33 flits each (DR-2) | owner 33 cycles, follower at most 34 | 1.000 cycle per flit for both | `dr2_owner_streams` |
| idle cycles between back-to-back packets on one link VC (DR-11) | 0 | 0 | `dr11_back_to_back` |
| one flow of back-to-back 1-, 2-, 8- and 33-flit packets (DR-17) | 1 cycle per flit, no idle cycle | 1.000 cycle per flit, 0 idle cycles | `dr17_one_flow` |
| packets of an input to seven free columns while its packets to a stalled output wait (column queues) | the input's full offered rate | 1.000 flits per cycle into the input | `column_queue_stall` |
| VC-1 packets past a stopped VC-0 owner of the same input, in the row buffer and through the owner's column buffer (DR-15, DR-19) | at least 0.99 flits per cycle | 0.331 and 0.313, missed | `dr15_vc_past_stalled`, `dr15_stalled_column` (known failures) |
| the same with a slow VC-0 owner, one credit per 250 cycles (DR-19) | at least 0.99 flits per cycle | 0.482 and 0.321, missed | `dr15_slow_owner`, `dr15_slow_column` (known failures) |
| link death with dead and live packets in one column list at several inputs: drain discards counted, discards after drain done (DR-14) | all counted, 0 | 262 counted, 0 | `dr14_dead_in_column` |
| `rst_n` release to `ready` | at most 3 cycles | 3 cycles | `global_reset` |
| port reset: `ready` fall after the write, rise after the release | at most 4 cycles | 1 cycle each | `port_reset_*` |
| link declared dead after the last activity, `WATCHDOG` = 200 | at most 208 cycles | 204 cycles | `link_dead_three_waiting` |
| other ports' rate while a link dies | at least 0.95 | 0.997 | `link_dead_three_waiting` |
| flits sent without a credit when a `LINK_DEAD` write is swept over 17 cycles around the watchdog firing of a starved output | 0 | 0, with the write winning once, re-enabling five times and acting before the firing eleven times | `link_dead_write_sweep` |
| death of a live, starving port after a `LINK_DEAD` write halfway through its count | `WATCHDOG` to `WATCHDOG` + 8 cycles after the last flit, as without the write | in range in all three rounds | `link_dead_write_live` |
| heads on `rx` in `P - 2` to `P + 1` of a write to each routing register | old value before `P`, new value from `P` | every head | `route_reg_*` (six tests) |
| input's new packet after its port reset, with its old flits in row buffers | 33 flits in at most 32 cycles after the head | 32 cycles | `port_reset_rowbuf` |
| head held at its output past a wrap of the narrow stamps, then given credits beside a young head (DR-23) | leaves first, within 2,240 cycles | 6 cycles after its credit, first in every round (`make test-small-narrow`) | `dr23_stamp_wrap` |

The 63-to-1 hotspot tests run 100,000 cycles each (the age tests 50,000 per
packet length). A head's wait is measured by the testbench's age probe from
the cycle it reaches the front of its input queue, or earlier, to its
departure on `tx`, over the whole run (`doc/verification.rst`, "Head
waits"):

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| each input's share, one VC | 0.95 to 1.05 of an equal share | 0.998 to 1.003 | `hotspot_fair` |
| each class's share, four classes on every input, weights 8:4:2:1 | 0.95 to 1.05 of its weight | 0.974 to 1.006 | `hotspot_classes` |
| the same with one class per input | 0.95 to 1.05 of its weight | 1.000 to 1.000 | `hotspot_classes_split` |
| each input's share with inputs alone on their VC in their row (DR-4) | 0.95 to 1.05 of an equal share | 0.903 to 4.982, missed | `hotspot_rows` (known failure) |
| rows of 1 to 8 senders on random levels, 36 inputs (DR-4) | 0.95 to 1.05 of an equal share | 0.806 to 1.615, missed | `hotspot_row_sizes` (known failure) |
| 1- and 33-flit packets mixed at random (DR-20) | 0.95 to 1.05 of an equal share | 0.863 to 1.216, missed | `hotspot_mixed_lengths` (known failure) |
| one row of 33-flit senders among 1-flit senders (DR-20) | 0.95 to 1.05 of an equal share | 0.998 to 1.019 | `hotspot_long_row` |
| 31 inputs on two VCs, 32 on one (DR-21) | 0.95 to 1.05 of an equal share | 0.523 to 1.498, missed | `hotspot_two_vcs` (known failure) |
| 1-flit packets at the reset threshold (DR-22) | 0.95 to 1.05 of an equal share | 1.000 to 1.000 | `hotspot_one_flit` |
| longest head wait at the reset threshold 32,768, 8- and 33-flit packets | at most 32,832 cycles | 13,824 and 28,391 | `hotspot_age_default` |
| longest head wait at the minimum threshold 2,176, 8- and 33-flit packets | at most 2,240 cycles | 1,129 and 2,195 | `hotspot_age_min` |
| head held at its input and then at its output, minimum threshold | at most 2,240 cycles | 2,198 | `age_two_points` |
| head waiting for a link VC or a column VC held by a slow class-3 owner | at most 2,240 cycles | 2,200 and 2,204 | `age_slow_owner` |
| escalated head behind a row-mate at a row-buffer front, ahead of any next owner not escalated | at most 2,240 cycles | 2,203 | `escalation_row_front` |
| escalated head at an input behind a packet holding its row-buffer slots | at most 2,240 cycles | 2,208 | `escalation_row_slots` |
| drain discards at a dead global port after `DRAIN_DONE`, UGAL followers queued behind ordered packets | 0 | 0 | `drain_adaptive` |

Shorter share tests put a few senders on one output for 5,000 cycles:

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| class 0 on one input and class 3 on another, in one row and in two rows, 1- and 8-flit packets | 0.95 to 1.05 of each class's weight share | 0.997 to 1.001 | `share_class_pair` |
| 63 inputs, input `p` in class `p % 4`, 1-flit packets | 0.95 to 1.05 of each class's weight share | 0.994 to 1.003 | `share_class_per_input` |
| one input alone in its row against six in another row (DR-4) | 0.95 to 1.05 of an equal share | 1.000 to 1.001 | `share_lone_row` |
| one input alone in its row against three in another, 8-flit packets, `VTIME_SCALE` 4 | 0.95 to 1.05 of an equal share | 0.998 to 1.002 | `share_vtime_rows` |
| class 0 from two inputs and class 3 from two, one of each in one row, 1-flit packets, `VTIME_SCALE` 4 | 0.95 to 1.05 of each class's weight share and of each input's share in its class | classes 1.000 to 1.001, inputs 0.999 to 1.001 | `share_vtime_classes` |

### Synthesis and timing

`make synth` synthesizes with Yosys (`read_slang`) to the ASAP7 cells at the
slow corner (SS, RVT) and times the netlists with OpenSTA before placement,
at 2,222 ps (450 MHz) with the budgets of `syn/klv.sdc`. The tile is
synthesized as a whole with every unit kept and timed on its own, the
register block alone, and the top with 64 tile and register-block models.

The last complete `make synth` ran on commit 2446695, whose RTL is this
tree's, in 90 minutes with three synthesis jobs on a machine shared with
other builds. Its figures:

| block | cells | area (um2) | macros | worst slack (ps) | flop to flop (ps) |
|---|---|---|---|---|---|
| `klv_tile` (whole tile) | 793,526 | 119,413 | 218 | -2,291.8 | -2,291.8 |
| `klv_input_port` | 190,864 | 31,666 | 26 | -971.4 | -971.4 |
| `klv_input_front` | 14,593 | 2,184 | 0 | 240.6 | 666.4 |
| `klv_route_unit` | 18,667 | 5,102 | 8 | 37.3 | 37.3 |
| `klv_input_buffer` | 75,547 | 14,292 | 18 | 8.9 | 1,034.0 |
| `klv_rowbus_arbiter` | 67,526 | 8,292 | 0 | -849.2 | 20.3 |
| `klv_tile_switch` | 400,835 | 54,607 | 96 | -2,291.8 | -2,291.8 |
| `klv_subswitch_alloc` | 159,531 | 17,396 | 0 | -933.7 | -112.9 |
| `klv_crossbar` | 67,959 | 8,133 | 0 | 702.5 | 1,752.9 |
| `klv_vc_buffer` (row buffer) | 18,035 | 3,096 | 12 | 603.5 | 1,163.3 |
| `klv_tile_output` | 182,645 | 30,383 | 96 | -122.4 | -122.4 |
| `klv_output_alloc` | 63,841 | 7,780 | 0 | -89.3 | 233.8 |
| `klv_output_port` | 10,331 | 1,106 | 0 | 709.5 | 1,699.5 |
| `klv_vc_buffer` (column buffer) | 10,751 | 2,257 | 12 | 723.8 | 1,155.1 |
| `klv_regs` | 92,653 | 12,220 | 0 | 582.9 | 1,396.2 |
| `klv_router` (top, with 64 tile and register-block models) | 20,032 | 7,639,332 | 0 | -312.1 | 1,367.8 |

| block | reset recovery (ps) | reset removal (ps) |
|---|---|---|
| `klv_tile` and every unit in it | 151.5 | 7.2 |
| `klv_regs` | 151.5 | 7.2 |
| `klv_router` (its own flops and the blocks' reset pins) | 27.3 | 74.3 |

The worst slack includes the paths from and to the unit's ports with their
budgets, and the flop-to-flop slack leaves the ports out. The tile misses by
2,292 ps in the switch slice, from a row buffer's count through the
subswitch allocator's column-VC allocation into its round-robin pointers
and reservations. On commit b7bf02b, before the next-owner change that lets
the owner's own next head compete at the subswitch and ranks switch
allocation by class, the switch slice missed by 567 ps and the subswitch
allocator by 737 ps, so that change cost about 1.7 ns on this path and must
be pipelined or taken back. The input port misses by 971 ps from the input
front's write control into the row-bus arbiter's error tails and the input
buffer's list heads, and the row-bus arbiter by 849 ps from its list
inputs. The RTL of the input port is the same as on commit 0e34740, whose
run gave -1,084.7 ps there, so two runs of the flow on one input port can
differ by about 110 ps; we have not traced why. The per-class row deficits
took the output allocator from 37,305 to 63,841 cells and its worst slack
from -110.3 to -89.3 ps, and the tile output from -227.4 to -122.4 ps. The
top misses by 312 ps from the `partner_ready` pin into the tile. Before
placement the reset tree is an ideal net with a budget of 700 ps for its
buffers, taken from the layout run below (`doc/implementation.rst`, "Reset
release").

### Formal

`make formal` on the reduced build (2 x 2 tiles, 2 VCs, 4-flit buffers,
128-bit flits, of which the harnesses drive 1 or 2 data bits):

| task | result |
|---|---|
| VC buffer (`klv_formal_vc_buffer`) | proved (unbounded) |
| round-robin arbiter (`klv_formal_rr_arbiter`) | proved (unbounded) |
| output port, link up and link drops (`klv_formal_output`, `klv_formal_output_link`) | proved (unbounded) |
| subswitch allocator: column-VC ownership and column-buffer credits, with free lift requests | proved (unbounded) |
| input front: every flit written or counted as dropped, credits, allotment, reservation | proved (unbounded, k-induction over 3 steps with lemmas) |
| input buffer: list order, no loss or duplication, truncation, slot returns, read timing, early reads of any non-empty list, slot conservation | bounded, no failure to depth 8 |
| switch slice: tracked flit, column-VC owners, exact row-buffer and column-buffer credit balances | bounded, no failure to depth 12 |
| reduced router with link partners: tracked packet at most once and intact, flow order, column-VC and link-VC owners, exact credit balances on the row and column loops | bounded, no failure to depth 20 |
| cover tasks of the harnesses | every cover reached |
| every property of the harnesses as assertions in a Verilator run of 20,000 cycles (`make formal-sim`) | pass |

The router check from reset does not reach the pins within depth 20.
`formal/deep/klv_formal_router_configured.sby` (`make formal-deep`, outside
CI) starts from the configured state and reached the pins with two senders
(no failure to depth 17). The unbounded attempts of the input buffer were
undecided (abc pdr stopped at frame 7 after 19 minutes; k-induction to
depth 12 fails its step without lemmas). Details are in
`doc/verification.rst`.

### Mutants

`dv/mutants/mutants.tsv` holds deliberate test bugs, one-line RTL faults
drawn by `scripts/draw_mutants.sh`, each applied to a copy of the tree and
never to the product. A row whose drawn line is gone leaves the table, and
a row whose line moved more than 200 lines fails. For a survivor, the
runner first compares the mutant's netlist with the clean one under the
unit's eqy gold script, and only then runs eqy within 60 s of CPU.

From the clean-clone CI run of this tree (`make mutants`, unit rows), 37
live rows:

| verdict | rows |
|---|---|
| killed by their unit testbench | 27: M01, M04, M05, M07, M08, M10, M11, M13, M22, M23, M25, M26, M27, M29, M33, M35 to M42, M44, M47, M48, M49 |
| equivalent | M21, M24, M34, M50 (same netlist as the clean tree), M31, M32 (proved by eqy) |
| waived, with the reason in the table | M19 |
| known failures | M43, M46, M51 (survivors, not proved equivalent) |
| left the table, line gone | M02, M03, M12, M14, M15, M17, M28 |
| do not build | M18, M30 |

M34 was waived before `klv_regs` was split. With the global registers in a
module of their own its netlist is the clean one, so one of the two allowed
waivers is free.

M06, M09 and M16 are the top-level rows of `make mutants-top`, outside CI
and not run on this tree, and the line of the top-level row M20 is gone.
Method and waivers are in `doc/verification.rst`.

### Coverage

`make coverage` (the 64-port testbench with line, branch and cover-point
counters and the regression list on it) has not run on this RTL.
`make coverage-small` builds the same counters into the reduced build and
runs `dv/tests/cases/regression_small.list` on it; the reduced list leaves
out the 64-port tests, so its figures are not the design's coverage. The
method is in `doc/verification.rst`.

### Layout and gate level

`make pnr` lays out the reduced build's input port with its three RAM
macros, because the reduced router is far past what routes here, and
`scripts/pnr_report.py` fails the run on any missing report, unrouted net,
DRC violation, corner without a timed path, or negative setup or hold
slack at either corner, and on a missing or negative reset recovery or
removal figure. No run has completed. The last ran the flow on the input
port of commit b7bf02b through global route (clock tree and global route
stages of the flow, `NUM_CORES=2`, with `syn/pnr/signoff.tcl` run by hand on
each stage's database), and was not taken through detailed routing:

| stage | setup, slow corner (ps) | hold, fast corner (ps) | reset recovery, slow / fast (ps) | reset removal, slow / fast (ps) |
|---|---|---|---|---|
| after the clock tree | -0.3 | +0.6 | 576.9 / 743.8 | 76.8 / 4.9 |
| after global route | +1.6 | +0.0 | 513.2 / 683.5 | 110.5 / 29.7 |

These figures have no routed parasitics, and about 217 ps of the recovery
slack is clock insertion delay at the capturing flop, which the input
delays of the layout constraints do not have. Removal at the fast corner
holds only through the hold buffers that the flow put at the root of the
reset net. This tree's input port, with its route unit change, has not been
laid out.

`make gate`, `make gate-x` and `make gate-rtl` synthesize the whole reduced
router through the flow and run the netlist in Icarus with the ASAP7 cell
models. On the RTL of commit e9441ac (this tree's route unit, with the input's
ready picks still in) the netlist (226,898 cells) passed the directed port
testbench `dv/gate/klv_gate_tb.sv` in 324 cycles, the same as the RTL
(`make gate-rtl`), and left reset with every control output known
(`make gate-x`). The earlier one-cycle difference came from the testbench,
which started its traffic on the falling edge that also woke the link
partners, and Icarus and Verilator ran those processes in different
orders. Details are in `doc/implementation.rst`.

## Known issues

| issue | figure and reason |
|---|---|
| Timing at 450 MHz (`make synth`) | missed. The complete run of this tree (commit 2446695, see "Synthesis and timing") gives the tile -2,291.8 ps in the switch slice, from a row buffer's count through the subswitch allocator's column-VC allocation, a path the next-owner change of the subswitch lengthened by about 1.7 ns (the switch slice was at -567.0 ps on commit b7bf02b); the input port -971.4, the row-bus arbiter -849.2, the subswitch allocator -933.7, the tile output -122.4, the output allocator -89.3 and the top -312.1 ps (`partner_ready` into the tile). The pick path of the input needs splitting into a pick and a grant cycle, which is not done |
| Early reads of the input | the early read of a waiting open packet's front keeps the DR-2 follower at 34 cycles for 33 flits (35 without it, on `tb_ibuf_tile_stream`), but on the input port's unit synthesis it misses 450 MHz by 199.8 ps into `early_list_q` and 769.4 ps into `early_valid_q`, so it stands against the rule that a speculative read is kept only if it times |
| DR-4, fair shares across rows, VCs and packet lengths | the next-owner choices now let the owner's own next head compete at the subswitch and the output, and switch allocation ranks by class, so the few-sender cases pass (`share_class_pair`, `share_class_per_input`, `share_lone_row`), but the 63-to-1 cases with uneven rows still miss: `hotspot_rows` 0.903 to 4.982, `hotspot_row_sizes` 0.806 to 1.615, `hotspot_mixed_lengths` 0.863 to 1.216 and `hotspot_two_vcs` 0.523 to 1.498 of an equal share against 0.95 to 1.05 (known failures). The few-sender tests with `VTIME_SCALE` set to the sender count show the same faults: `share_vtime_lengths` gives a 1-flit sender 0.087 (one row) and 0.059 (two rows) of its share against a 33-flit sender, and `share_vtime_two_vcs` an input on two VCs 1.334 and one on one VC 0.666 (known failures); `share_vtime_rows` and `share_vtime_classes` pass. Ranking by virtual time (the architecture's Arbitration section) is not in this tree, and `VTIME_SCALE` is stored and read back with no effect. A build of it with stamps per input, output and class at the input and ranks within a class at the subswitch and the output (kept apart, not in this tree) gave, on the 64-port testbench, `hotspot_rows` 0.997 to 1.002, `hotspot_row_sizes` 0.998 to 1.002, `hotspot_mixed_lengths` 0.979 to 1.023, `hotspot_two_vcs` 0.925 to 1.017, `share_vtime_lengths` 1.000 and `share_vtime_two_vcs` 0.999 to 1.001, with latency 13 and `hotspot_age_min` 1,177 and 2,195, but `uniform_random` fell to 0.819 and 0.818 against 0.87, and `share_lone_row` (0.899 to 1.568), `share_mixed_column_c_row_first` and `_b_row_first` (0.307 to 1.693 with 1-flit packets) and `share_vtime_classes` (0.666 to 1.336) failed, so it was not merged. 41 of the 118 regression lines were run on it. |
| Shares with two classes in one column-buffer queue | input a sends classes 0 and 3 on one VC, b class 0 and c class 3. The output keeps its row deficits per row, link VC and class, and keeps a row in a class's rounds while its heads of that class wait behind a flit of another class, so with a, b and c in three rows `share_mixed_column_c_row_first` and `share_mixed_column_b_row_first` give every input 1.000 of its share with 1- and 4-flit packets. With a and c in one row, `share_mixed_column_shared_row` still misses: class 3 gets 0.871 (1-flit) and 0.772 (4-flit packets) of its weight share, and the inputs 0.581 to 1.451 and 0.514 to 1.543 of theirs, against 0.95 to 1.05 (known failure). There the class mix is set at the subswitch, where a and c share one column output. A subswitch change that keeps class activity, switch tokens and round robin per class (kept on its own branch, not in this tree) made the 1-flit line pass but left the 4-flit line at the same figures, failed its own 4- and 8-flit unit test, and took `hotspot_mixed_lengths` from 0.863 to 0.723 at its low end, so it was not merged. In the abstract cycle model of one output, `dv/unit/output_share_model/share_model.py` (run by hand, `--table`, `--placements`; not in CI), the deficit rules miss every 4-flit shared-row placement. Self-clocked stamps per input, output and class pass the 20 placements of `dv/tests/cases/share_mixed_placements.txt` but weight a class by its number of inputs, against the rule, in the cases of `dv/tests/cases/share_unequal_counts.txt`; only such stamps advanced by the class's count of waiting inputs over its weight (rule `R4ns`) passed every model case, and they need per-class counts fed back to every input. None of this is built. Single-class inputs of two classes in one row show the same fault: in `share_split_classes_two_rows` (x0 of class 0 and x3 of class 3 in one row, y3 of class 3 in another) class 0 gets 0.900 (1-flit) and 0.818 (4-flit packets) of its weight in all six placements, and in `share_split_classes_three_rows` (z0 of class 0 added in a third row) the inputs of the shared row get 0.666 of their share with 1-flit packets (known failures; the 4-flit line passes). The share model's rules with one global clock (`VT`, `VTb...`, the architecture's virtual time with stamps per input, output and class) pass every single-class case when `VTIME_SCALE` is the sender count, over 100,000 cycles, but miss the mixed-class placements over 20,000 cycles and these split-class cases, because the subswitch's class deficits rank above any order within a class and set the class mix of the shared queue. The output allocator with those ranks (on its own branch, not in this tree) failed `tb_output_alloc_mixed_row` (a, b and c at 0.500, 1.500 and 1.500 of their shares), which passes in this tree, so it was not merged |
| Inputs within a class, one class per input | `hotspot_class_per_input` is the 63-to-1 hotspot with input `p` in class `p % 4`, and checks each input's share within its class as well as the class shares. At outputs 41, 12, 48 and 40 with the reset weights and at output 7 with weights 2, 10, 5 and 11 the classes hold (1.000 of their weights), but the input of class `out % 4` in the output's own row, the only one of its class there, gets 1.618 to 1.680 of an equal share in its class and its row-mates 0.789 to 0.937 (known failure). `hotspot_classes_split` deals the classes out otherwise and checks the class shares only. The subswitch of that row feeds the row's classes into one column-buffer queue by the class weights, so the lone input takes its class's weight of the row's flits, and the output cannot reorder the queue |
| DR-15 and DR-19, VC-1 past a stopped or slow VC-0 owner | `dr15_vc_past_stalled` 0.331, `dr15_stalled_column` 0.313, `dr15_slow_owner` 0.482 and `dr15_slow_column` 0.321 flits per cycle against 0.99 (known failures), and `tb_switch_stalled_owner` 0.333 on one switch slice (known failure). The stalled VC-0 packet owns its column VC, so it is not blocked and keeps every shared slot. The architecture's fix (shared slots only against downstream credits forwarded to the owner) is not built |
| An owner that starts after a waiting packet of the same input | `tb_switch_waiting_first` streams 33 flits in 41 cycles against at most 37 (known failure), the price of letting whole waiting packets leave the input queue |
| Row-front lift and stamp wrap | the stamps of heads behind a row-buffer front are compared, but not those behind a column-buffer front, and a head behind a front has no wait counter, so a wait past the 17-bit stamp's wrap (threshold plus 65,536 cycles) would read as not escalated there. Escalation is not sticky in this tree. `dr23_stamp_wrap` passes on it, so it does not show a wrap fault here, and at the pins it cannot tell a rank from an escalation. `escalation_row_slots` passes by 32 cycles on one seed |
| Coverage | `make coverage` has not run at full size on this RTL, so there are no line, branch or cover-point figures for it; the last (99.7% of lines, 99.0% of branches, 4 of 39 cover points never hit) are from the tree before the column queues. It is not in CI: the coverage build's tile library is not profiled, and the list would take about 18,000 s of CPU on it |
| Formal | the input buffer (depth 8), the switch slice (depth 12) and the reduced router (depth 20) are bounded checks, not proofs; the unbounded attempts were undecided. The router check from reset does not reach the pins, and the check from the configured state (outside CI) reached them only with two senders. "Exactly once" is checked as at most once, intact and in order. The output port's harnesses hold the fault controller's drain request at zero, so drain mode has no formal check; it is checked by the unit testbench `tb_output_drain` and the top-level tests |
| Mutant rows | M43 (an extra generate pass that writes only past the end of an array) and M46 in `klv_output_alloc` survive and are not proved equivalent. M51 reads one element past the end of a packed array, which two-state simulation cannot see. M10, M13 and M42 are killed by the same two ordering errors of `tb_subswitch_age` |
| Layout (`make pnr`) | no complete run. The input port of commit b7bf02b went through the clock tree and global route (setup +1.6 ps at the slow corner and hold +0.0 ps at the fast corner after global route, reset recovery and removal met, see "Layout and gate level") and was not taken through detailed routing, so there are no routed-parasitic figures, no router DRC count and no gate-level run of it. Removal at the fast corner holds by 29.7 ps only through the flow's hold buffers on the reset net. The layout constraints give the input delays no clock insertion delay, which flatters the slack after the clock tree |
| Gate level | `make gate`, `make gate-x` and `make gate-rtl` passed on commit e9441ac, not on this tree, whose input buffer has lost its ready picks since. The gate test is the directed `dv/gate/klv_gate_tb.sv`, not a test of `dv/tests`, because Icarus does not take the package's unpacked array parameters |
| Profiled testbench build | the tile library's profile comes from four short training lines; three lines outside the training were checked and gained 45 to 57%. `make mutants-top` copies also train and build the tile library twice |
| Full-size lint and elaboration | Verilator and Yosys run on one full-size tile and on the whole reduced router, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB |
| `make regress-extra`, `make mutants-top` | not run on this tree |
| Arrival order across service classes | packets of different service classes on one input VC may pass each other, as the interface specification states; `+ORDER_PER_VC` makes the scoreboard check the stricter order |
| `GROUP_COUNT` lowered under traffic | `route_reg_group_count` checks a raise only. An intermediate group drawn under the old count can stay held after a decrease, and the reference model's rule that the intermediate group is below `GROUP_COUNT` would then reject an exit that the draw rules allow, so the specification does not yet say which is meant |
| CI on two cores | not run on this tree. The clean-clone run here used 16,184 s of CPU on 8 cores, so a two-core run would take at least 135 minutes, over the 120-minute limit. The 19 share lines added for single-class inputs of two classes in one row account for about 3,800 s of it, 3,300 s of that in the five 63-to-1 lines of `hotspot_class_per_input`. It has not been cut down yet |
