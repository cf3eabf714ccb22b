# Kelvin-RTR

Kelvin-RTR is a 64-port, eight-VC dragonfly fabric router in SystemVerilog.
Every port carries 512-bit flits with per-VC credits, and the crossbar is
built from an 8 x 8 array of tiles with row and column buffers. Routing is
table-driven and minimal, with UGAL adaptive and progressive non-minimal
routing on top. The block runs on one clock, targeted at 450 MHz on ASAP7,
and is managed through an APB4 register block with one interrupt.

Release 1.0 is not declared yet: 450 MHz, DR-4 fairness, DR-15, the
escalation scope and the layout run are missed (see the known issues).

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
| 256-flit input buffer with 256 linked lists per port (arrival VC x service class x destination column), two-level row-bus arbiter with serving state per (column, VC), queued-packet count per output | in, tested at the top |
| Routing from double-banked group and in-group tables, flow hash, next live link, level rule, atomic bank swap | in, tested at the top |
| UGAL adaptive and progressive non-minimal routing decided at enqueue, two distinct pre-drawn intermediate groups, least-loaded parallel link | in, tested at the top |
| Congestion estimate per output and its broadcast to all inputs in 8 cycles | in, tested at the top |
| Row buses, row buffers, subswitch VC and switch allocation, column channels, column buffers, output allocator; row buses and column-buffer credits registered on entry to the switch slice | in, tested at the top |
| Service-class deficit weights, requester-count fair shares, escalation by a head's whole wait at the row bus, subswitch and output | in, tested at the top; DR-4 and the escalation scope missed, see known issues |
| Dead-link watchdog, drain with error tail and discard counts, drain completion, ordered-dead rule, re-enable | in, tested at the top |
| Port reset with minimum ready-low time, input flush with error tails in row buffers | in, tested at the top |
| APB4 register block, C header `sw/klv_regs.h`, interrupt with link-dead, drain-done and reset-done causes | in, tested at the top |
| Per-port and per-VC flit, packet, stall, drop and non-minimal counters, clear and read-clear | in, tested at the top |
| Formal checks on the reduced build (`make formal`) | in CI; see "Formal" |
| Synthesis and pre-placement timing (`make synth`) | runs; 450 MHz missed |
| Code coverage and cover points (`make coverage`) | runs outside CI; not measured on this RTL |
| Layout (`make pnr`) and gate-level checks (`make gate`, `make gate-x`) | layout: no complete run; gate level: passes |

## How to run

The tools are Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA,
SymbiYosys, eqy, OpenROAD-flow-scripts and GNU make. The test command is:

```
make lint elab test
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make tb` | builds the 64-port testbench in `build/tb` |
| `make unit` | builds and runs every unit testbench |
| `make mutants` | runs the mutant rows caught by unit testbenches |
| `make regress` | runs `dv/tests/cases/regression.list` on the built testbench and prints the tally |
| `make test` | `tb`, `unit`, `mutants`, then `regress` |
| `make formal` | the harness checkers in Verilator, then every proof task of `formal/*.sby` |
| `make formal-deep` | the unbounded and deeper proof attempts of `formal/deep/`, an hour each; outside CI |
| `make regress-extra` | second seeds and adaptive-on copies of `dv/tests/cases/regression_extra.list`; outside CI |
| `make mutants-top` | the mutant rows caught by top-level tests, one 64-port build each; outside CI |
| `make coverage` | the 64-port testbench with line, branch and cover-point counters, the regression list on it, and the report; outside CI |
| `make probe`, `make age-probe` | lost cycles per arbitration point in `uniform_random`, and where the longest head waits of `hotspot_age_min` go |
| `make synth` | synthesis and pre-placement timing on ASAP7; outside CI |
| `make pnr`, `make gate`, `make gate-x`, `make gate-rtl` | layout of the layout build and its gate-level checks; outside CI |

`JOBS` sets the parallel builds and runs (default `nproc`). The reduced
build (2 x 2 tiles, 2 VCs, 4-flit buffers, 128-bit flits) is selected with
`+define+KLV_SMALL`.

### Continuous integration

CI runs `bash .ci/run` in a fresh clone, as root with an empty `HOME`. It
installs its Debian packages, checks that the EDA tools are on the path,
runs the steps of `make lint elab test formal` with the proofs, the unit
testbenches and their mutant rows beside the regression, and closes with
one tally, `N passed, N failed`. A test on
`dv/tests/cases/known_failures.list` runs and is reported but does not fail
CI, and each has a row in the known issues. `CI_JOBS` caps the parallel
jobs. How the steps are packed is in `doc/verification.rst`.

The last clean-clone runs of this tree, each with an empty `HOME`:

| run | wall time | CPU time (user and system) | result |
|---|---|---|---|
| `bash .ci/run` on the 8-core machine, with cores 0 and 1 held by the two-core run below, so 6 cores in effect (`CI_JOBS` unset, 8 jobs) | 63 min 11 s | 17,157 s | `127 passed, 0 failed`, with the 6 known failures run and reported |
| `CI_JOBS=2 taskset -c 0,1 bash .ci/run` on the same machine | stopped by hand after 115 minutes, unfinished | not measured to the end | testbench built after 33 minutes; the proofs, the 22 unit testbenches, 35 of the 39 unit mutant rows and 25 of the 65 regression lines (8,920 s of their CPU) done, with no failure but the known ones |

The CPU time of each step, from the `ci: cpu` lines of the 8-core run:

| step | CPU s |
|---|---|
| 64-port testbench build, empty ccache, 8 jobs on 6 cores | 2,239 |
| `make lint`, `make elab` | 54, 40 |
| unit testbenches, 22 builds and runs | 924 |
| unit mutant rows, 30 live (with the eqy checks of the survivors) | 1,042 |
| `make formal`, 17 tasks and the Verilator run of the checkers | 868 |
| regression step, 65 lines | 14,046, of which 11,987 in the lines' own runs: the 4 share lines 1,066 to 1,105 each, the 4 age lines 584 to 649 each, the other 57 lines 16 to 221 each |
| whole run | 17,157 |

On two cores that is at least 143 minutes, over the 100 minutes aimed at
and the 120 minutes CI allows. The column queues made every 64-port line
30 to 45% more expensive to simulate (the share lines took 727 to 778 s of
CPU on the tree before them). The second seeds and adaptive-on copies of
`dv/tests/cases/regression_extra.list` (`make regress-extra`) have not run
on this tree. The top-level mutant rows run outside CI in `make mutants-top`, each a
64-port build with the mutant in it. On this tree, from the cache of the
8-core run, it took 38 minutes and 4,192 s of CPU (M06 2,128 s, M09 1,910 s,
M16 154 s) and killed all three.


## Measured results

The figures below are printed by the tests of `make test` (64-port build,
Verilator 5.052, random initial state, assertions on), taken from the
clean-clone CI run of this tree on 8 cores (21 December 2026), and collected by
`make regress` from the lines that start with `FIGURE`.

| figure | target | measured | test (`make test`) |
|---|---|---|---|
| zero-load head latency, worst port pair, adaptive off and on (DR-16) | at most 16 cycles | 13 cycles in both | `latency`, `dr13_latency` |
| zero-load latency of the pairs where a UGAL decision is taken | at most 16 cycles | 13 cycles | `adaptive_latency` |
| uniform random 8-flit traffic, accepted flits per port per cycle, adaptive off and on | at least 0.87 | 0.913 and 0.914 | `uniform_random`; lost cycles in `make probe` |
| 16 terminals to one remote group, minimal link at quarter-rate credits, adaptive on over off | at least 4 times | 36.7 times | `adaptive_target` |
| the same with 4 groups programmed (DR-18) | at least 4 times | 7.24 times | `adaptive_target_4groups` |
| progressive switch to non-minimal at the first local hop | every eligible packet | all of them | `adaptive_progressive` |
| intra-group packets sent non-minimally under a terminal hotspot (DR-3) | 0 | 0 | `dr3_terminal_hotspot` |
| ordered flows moved with adaptive routing on (DR-6) | 0 | 0 | `dr6_adaptive` |
| congestion estimate staleness | at most 8 cycles | 8 cycles | `adaptive_staleness` |
| owner streaming past a waiting head of the same input (DR-2) | 1 cycle per flit | 1.000 cycle per flit | `dr2_owner_streams` |
| idle cycles between back-to-back packets on one link VC (DR-11) | 0 | 0 | `dr11_back_to_back` |
| one flow of back-to-back 1-, 2-, 8- and 33-flit packets (DR-17) | 1 cycle per flit, no idle cycle | 1.000 cycle per flit, 0 idle cycles | `dr17_one_flow` |
| packets of an input to seven free columns while its packets to a stalled output wait (column queues) | the input's full offered rate | 1.000 flits per cycle into the input, free outputs 0.000 below their offered load | `column_queue_stall` |
| VC-1 packets past a stalled VC-0 packet of the same input (DR-15) | at least 0.99 flits per cycle | 0.392, missed | `dr15_vc_past_stalled` (known failure) |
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
| each class's share, four classes on every input, weights 8:4:2:1 | 0.95 to 1.05 of its weight | 0.964 to 1.009 | `hotspot_classes` |
| the same with one class per input | 0.95 to 1.05 of its weight | 0.997 to 1.001 | `hotspot_classes_split` |
| each input's share with inputs alone on their VC in their row (DR-4) | 0.95 to 1.05 of an equal share | 0.719 to 9.898, missed | `hotspot_rows` (known failure) |
| longest head wait at the reset threshold 32,768, 8- and 33-flit packets | at most 32,832 cycles | 10,788 and 21,758 | `hotspot_age_default` |
| longest head wait at the minimum threshold 2,176, 8- and 33-flit packets | at most 2,240 cycles | 497 and 2,179; 407 of the 33-flit heads escalated for sure (at most 1,515), none of the 8-flit heads for sure | `hotspot_age_min` |
| head held at its input and then at its output, minimum threshold | at most 2,240 cycles | 2,198 | `age_two_points` |
| head waiting for a link VC or a column VC held by a slow class-3 owner | at most 2,240 cycles | 2,200 and 2,203 | `age_slow_owner` |
| escalated head behind a row-mate at a row-buffer front, and at an input behind a packet holding its row-buffer slots | at most 2,240 cycles, ahead of any next owner not escalated | 2,235 cycles, but the next owner took the link VC first; 2,504 cycles | `escalation_row_front`, `escalation_row_slots` (known failures) |
| drain discards at a dead global port after `DRAIN_DONE`, UGAL followers queued behind ordered packets | 0 | 0 | `drain_adaptive` |

### Synthesis and timing

`make synth` synthesizes with Yosys (`read_slang`) to the ASAP7 cells at the
slow corner (SS, RVT) and times the netlists with OpenSTA before placement,
at 2,222 ps (450 MHz) with the budgets of `syn/klv.sdc`. The tile is
synthesized as a whole with every unit kept and timed on its own, the
register block alone, and the top with 64 tile and register-block models.
The table is from `make synth` of this tree's RTL, started on 21 December
2026 on the loaded development machine; it took 2 hours 53 minutes beside other work on the machine, 2 hours 29 minutes of it for the tile, whose ABC step took 85 minutes, most of them on the subswitch allocator.

| block | cells | area (um2) | macros | worst slack (ps) | flop to flop (ps) |
|---|---|---|---|---|---|
| `klv_tile` (whole tile) | 709,610 | 109,324 | 218 | -2591.6 | -2586.8 |
| `klv_input_port` | 166,503 | 29,004 | 26 | -2988.3 | -2586.8 |
| `klv_input_front` | 14,607 | 2,188 | 0 | 217.6 | 616.2 |
| `klv_route_unit` | 17,212 | 4,801 | 8 | -144.5 | 79.7 |
| `klv_input_buffer` | 62,591 | 12,939 | 18 | -303.0 | 543.2 |
| `klv_rowbus_arbiter` | 57,419 | 7,263 | 0 | -1873.6 | -218.8 |
| `klv_tile_switch` | 381,573 | 52,157 | 96 | -758.1 | -758.1 |
| `klv_subswitch_alloc` | 135,681 | 14,800 | 0 | -936.5 | -88.4 |
| `klv_crossbar` | 67,959 | 8,133 | 0 | 702.5 | 1752.9 |
| `klv_vc_buffer` (row buffer) | 19,476 | 3,234 | 12 | 727.8 | 1227.7 |
| `klv_tile_output` | 142,393 | 25,411 | 96 | -114.7 | -114.7 |
| `klv_output_alloc` | 33,063 | 4,094 | 0 | -12.2 | 305.6 |
| `klv_output_port` | 10,295 | 1,101 | 0 | 748.6 | 1673.9 |
| `klv_vc_buffer` (column buffer) | 10,235 | 2,157 | 12 | 707.9 | 1368.4 |
| `klv_regs` | 92,602 | 12,213 | 0 | 582.9 | 1273.0 |
| `klv_router` (top, with the tiles and the register block as timing models) | 19,792 | 6,994,104 | 0 | -1344.8 | -1344.8 |

The worst slack includes the paths from and to the unit's ports with their
budgets, and the flop-to-flop slack leaves the ports out. The tile misses by
2.6 ns, nearly all of it in the input port: the row-buffer blocked bits
(`rowbuf_input_blocked`, which cross the array) and the class weights run
through the row-bus arbiter's pick over 64 (column, VC) pairs into the input
buffer's list tails, heads and links. The switch slice misses by 758 ps and
the tile output by 115 ps. The top's worst path (-1344.8 ps) runs from a
tile's `rowbuf_blocked` output through the top's wiring into the blocked-bit
input of the input port of the same row, the same crossing seen from the
tile models. The area of the top includes the 64 tile models. Details and
the earlier runs are in `doc/implementation.rst`.

### Formal

`make formal` on the reduced build (2 x 2 tiles, 2 VCs, 4-flit buffers),
CPU times from the 8-core CI run:

| check | result | CPU s |
|---|---|---|
| VC buffer (`klv_formal_vc_buffer`) | proved (unbounded) | 250 |
| round-robin arbiter (`klv_formal_rr_arbiter`) | proved (unbounded) | 0 |
| output port, link up and link drops (`klv_formal_output`, `klv_formal_output_link`) | proved (unbounded) | 52, 12 |
| subswitch allocator: column-VC ownership and column-buffer credits | proved (unbounded) | 6 |
| input buffer: list order, no loss or duplication, truncation, slot returns | bounded, no failure to depth 8 | 16 |
| input front: every flit written or counted as dropped, credits, allotment, reservation | bounded, no failure to depth 16 | 50 |
| switch slice: tracked flit, column-VC owners, both credit loops | bounded, no failure to depth 12 | 83 |
| reduced router with link partners: tracked packet once and intact, flow order, column-VC and link-VC owners, credits on every loop | bounded, no failure to depth 20 | 252 |
| every property of the harnesses as assertions in a Verilator run of 20,000 cycles (`make formal-sim`) | pass | within the step's 868 |

`make formal-deep` holds the unbounded attempts of the bounded checks; each
was left undecided at 900 s.

### Mutants

`dv/mutants/mutants.tsv` holds deliberate test bugs, one-line RTL faults
drawn by `scripts/draw_mutants.sh`, each applied to a copy of the tree. In
the 8-core CI run, of the 30 live rows with a unit testbench, 23 were
killed by their test, 4 proved equivalent by eqy (M21, M24, M31, M32), 2
waived with their reason (M19, M34), and M43 survived without an eqy proof
(known failure). M02, M03, M12, M14, M15, M17 and M28 left the table with
their lines, and M18 and M30 do not build. M06, M09 and M16 are the live
top-level rows of `make mutants-top` (M20's line is gone), so 33 rows stand.

### Coverage

`make coverage` has not run on this RTL (see the known issues). The method
and the last figures are in `doc/verification.rst`.

### Layout and gate level

`make pnr` lays out the reduced build's input port with its RAM macros,
because the reduced router is far past what routes here (see
`doc/implementation.rst`). No run has completed on this RTL; the best setup
figure after the clock tree was -548 ps, with hold at 0.00 ps after repair
at both corners.

`make gate` and `make gate-x` take the whole reduced router through the
flow's synthesis (213,326 cells) and run the netlist in Icarus with the
ASAP7 cell models and our RAM macro models. On this RTL the netlist passed
the directed port testbench `dv/gate/klv_gate_tb.sv`, which stands in for a
top-level test because Icarus cannot read the top-level testbench's package
(26 of 26 packets, one on every route, in 325 cycles), and, started from X,
left reset with every control output known (`gate_reset_x: PASS`).
`make gate-rtl` runs the same testbench on the RTL and passes.


## Known issues

| issue | figure and reason |
|---|---|
| Timing at 450 MHz (`make synth`) | missed. `make synth` of this RTL gives the whole tile -2,591.6 ps (-2,586.8 ps flop to flop), with the input port at -2,988.3 ps, the row-bus arbiter -1,873.6, the subswitch allocator -936.5, the switch slice -758.1, the input buffer -303.0, the route unit -144.5, the tile output -114.7 and the output allocator -12.2 ps, and the top -1,344.8 ps (see "Synthesis and timing"). Two attempts were made. The first, in this tree, registers the row buses and the column-buffer credits and blocked bits on entry to the switch slice and the output allocator's pick, checks escalation a cycle ahead and shares one configuration stage: the switch slice went from -1,972.6 to -758.1 ps and the tile output from -1,503.3 to -114.7 ps against the last run before it, with zero-load latency still 13 cycles and `uniform_random` at 0.913. The input port got worse with the column queues (-1,451.8 to -2,988.3 ps), because the row-bus pick now runs over 64 (column, VC) pairs into 256 list tails. The second attempt lands the blocked bits and class weights in flops, keeps the bypass off the pair arbiter, reads the RAM through an address register per macro group and takes two 256:1 selects off the pick, and registers the subswitch's column-VC lifts; it exists outside this tree and has not run at full size, so it is not merged |
| DR-4, an input alone on its VC in its row | `hotspot_rows` gives inputs 0.719 to 9.898 of an equal share against 0.95 to 1.05 (known failure). A rework of the output's link-VC and row shares exists outside this tree; at unit level it gives every (row, VC) queue 1.000 of its share (`tb_output_alloc_shares`), but it has not been measured at full size, so it is not merged |
| DR-15, VC-1 past a stalled VC-0 packet to the same column | `dr15_vc_past_stalled` gives 0.392 flits per cycle against 0.99 (known failure). The stalled VC-0 packet owns its column VC, so by the row-buffer sharing rule it is not blocked and keeps every shared slot of its row buffer; VC-1 packets to that column then move on their one reserved slot (0.200) and their backlog fills the input's VC-1 allotment, which slows VC 1 to every column. The sharing rule and the DR-15 expectation conflict; the rule has not been changed |
| Escalation scope | an escalated head behind a row-mate at a row-buffer front can lose the link VC to a next owner that is not escalated (`escalation_row_front`, the head left after 2,235 cycles but behind the next owner), and an escalated head at an input does not lift the packet whose waiting flits hold its row-buffer slots (`escalation_row_slots`, 2,504 cycles, against 2,240). Both are known failures. The fix for both exists outside this tree and has not run at full size |
| Minimum age threshold | `hotspot_age_min` holds the bound (2,179 cycles with 33-flit packets against 2,240) only by escalation: 407 of its 33-flit heads escalated for sure, where fair service within the derivation of `AGE_THRESHOLD_MIN` would escalate none. The last `make age-probe`, on the tree before the column queues, showed the output's row deficits letting a row fall 4 to 13 packets behind where the derivation allows one. Neither a tighter row fairness nor a corrected derivation is in this tree |
| An owner that starts after a waiting packet of the same input | `tb_switch_waiting_first` streams 33 flits in 41 cycles against at most 37 (known failure), the price of letting whole waiting packets leave the input queue |
| DR-2 follower after an owner of the same input | `tb_ibuf_tile_stream` (input buffer, row-bus arbiter, one switch slice and one output slice) gives the follower 33 cycles for 33 flits with the two packets written interleaved, but 34 cycles against 33 with one written after the other (known failure). The follower is blocked behind the owner and restarts from the input buffer RAM when its blocked bit falls, and the owner's flits left in the column buffer must cover that restart. The landed blocked bit and the read address register each added a cycle to it. The early read takes back the second cycle. The first stays, because the input sees the blocked bit fall a cycle later through its landing flop, and a probe outside this tree that uses the blocked bits before that flop passes every case. With the input buffer and the row-bus arbiter of the tree before the input-side pipelining, every case passes |
| CI on two cores | a clean-clone run restricted to two cores needs at least 143 minutes (17,157 s of CPU in the 8-core run), over the 100 minutes aimed at and the 120 minutes CI allows; see "Continuous integration". The column queues made each 64-port line 30 to 45% more expensive to simulate, and no faster model of the tile was found (`perf` puts 80% of the samples in the tile's clocked logic, spread over straight-line functions with none above 9%, and `-O2` gave no gain at twice the build time) |
| Coverage | `make coverage` has not run on this RTL, so there are no line, branch or cover-point figures for it; the last figures (99.7% of lines, 99.0% of branches, 4 of 39 cover points never hit) are from the tree before the column queues. Coverage is not in CI, because the counters double the simulation's CPU time (`tb_tile_switch` 3.70 s to 7.84 s), which two cores cannot give |
| Formal | the input buffer (depth 8), the input front (depth 16), the switch slice (depth 12) and the reduced router (depth 20) are bounded checks, not proofs; their unbounded attempts in `make formal-deep` were left undecided at 900 s. The router check does not reach the pins. The new properties run in the reduced-build Verilator run of the harnesses, not in the full-size testbench |
| Mutant rows | M43 (an extra generate pass in `klv_output_alloc` that writes only past the end of an array) survives its test, and eqy did not prove it equivalent, neither in CI (191 s of CPU) nor in a longer run by hand (4,194 of 11,542 partitions proved and none failed at its 1,800 s limit); it is on the known-failures list. M19 and M34 are waived. The top-level rows M06, M09 and M16 run in `make mutants-top`, outside CI for their cost (4,192 s of CPU on this tree, where all three were killed) |
| Layout (`make pnr`) | no complete run. On the layout build (the reduced build's input port with its 3 RAM macros, 17,172 cells) setup missed by 548 ps at best after the clock tree, on paths from the input ports through the row-bus arbiter's pick into the list tails, because the blocked bits and class weights are not landed in flops; routing was not reached. A version of the input port that lands them has no setup miss after synthesis (+329 ps flop to flop), but it is not in this tree. `make gate` and `make gate-x` pass on the reduced router's netlist |
| Full-size lint and elaboration | Verilator and Yosys run on one full-size tile and on the whole reduced router, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB |
| `make regress-extra` | not run on this tree |
| Arrival order across service classes | packets of different service classes on one input VC may pass each other, as the interface specification states; `+ORDER_PER_VC` makes the scoreboard check the stricter order |

