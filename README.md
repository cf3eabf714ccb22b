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
| UGAL adaptive and progressive non-minimal routing, congestion estimate and broadcast, least loaded parallel link | built; top-level adaptive tests not written yet |
| Service-class deficit weights, requester-count fair shares and wait escalation at the row bus, subswitch and output | built |
| Dead-link watchdog, drain, port reset | not built |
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
| `doc/` | interface specification, microarchitecture, design review |
| `sw/` | register header |
| `syn/`, `scripts/` | elaboration script and the short scripts behind the make targets |

## How to run

The tools are Verilator 5.052, slang, Yosys with `read_slang` and GNU make.
CI runs `bash .ci/run`, which calls the test command:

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

The reduced build (2 x 2 tiles, 2 VCs, 4-flit buffers, 128-bit flits) is
selected with `+define+KLV_SMALL`.

## Measured results

The figures below were printed by the tests of `make test` (64-port build,
Verilator 5.052, random initial state, assertions on). Nothing has been
synthesized, timed or laid out yet.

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

## Known issues

| issue | reason |
|---|---|
| Adaptive routing at the top level | the tests `adaptive_target`, `adaptive_progressive`, `dr3_terminal_hotspot`, `dr5_estimate_rises` and `adaptive_staleness` are not written yet, so the four-times adaptive target has no figure, and the reference model gives exact ports only with adaptive routing off. With `+ADAPTIVE` the terminal-fabric latency tests pass but make no decision (DR-3) |
| Adaptive registers | `CONG_CTRL`, `UGAL_BIAS`, `GROUP_COUNT` and `IN_COUNTER` select 18 are specified, but the register block still drives their reset values and does not count the non-minimal event; the dead-link vector of the route unit is tied to zero until the fault controller drives it |
| Hotspot shares and waits (DR-1, DR-4, DR-12) | the arbitration is built and its unit testbenches pass, but the top-level hotspot tests (`hotspot_fair`, `hotspot_classes`, `hotspot_age_default`, `hotspot_age_min`) and the class queueing of the link partner model have not been run against it yet |
| An owner that starts after a waiting packet of the same input | `tb_switch_waiting_first` fails: a waiting 8-flit packet fills its row buffer while nothing of its input streams there, and a packet of the same input that then takes a free column VC streams 33 flits in 46 cycles instead of at most 37 until the waiting head gets its VC. This is the price of letting whole waiting packets leave the input queue, which the throughput target needs (see the architecture document, "Throughput under uniform traffic") |
| Dead-link watchdog, drain and port reset | not built; reasons 13 and 14 are reserved |
| Formal proofs, coverage, `make synth` and `make pnr` | not built; no timing figure exists. Two estimates from unsized runs of single units put the subswitch switch allocation and the row-bus arbiter loop near 2.2 ns against the 2.22 ns clock, so both are at risk |
| Mutants | the table of 30 deliberate test bugs is drawn and committed in `dv/mutants/mutants.tsv`, and `make mutants` runs it, but it has not been run and is not part of CI |
| Full-size lint and elaboration | Verilator `-Wall` and Yosys run on one full-size tile and on the whole router in the reduced build, and slang reads the whole full-size router; Verilator and Yosys on the whole full-size router take over ten minutes and 9 GB, so CI does not run them |
| Input bypass handover | one idle row-bus cycle can appear when an input switches from the zero-load bypass to reading its buffer |
| Register block | has no unit testbench of its own; it is exercised by every top-level test through the APB model |
| Bound checkers at time zero | in simulation, with `rst_n` low from time zero and no falling edge, some checkers fire in the first cycle from random initial state; the testbench drives a reset edge at 0.5 ns, and the checkers should be disabled on the raw reset |
| Arrival order across service classes | packets of different service classes on one input VC may pass each other, as the interface specification now states; `+ORDER_PER_VC` makes the scoreboard check the stricter order and shows it |
