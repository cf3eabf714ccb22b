Verification
============

Continuous integration
----------------------

CI runs ``bash .ci/run`` in a fresh clone, as root with an empty ``HOME``.
It installs its Debian packages (one ``apt-get update``, then ``apt-get
install``), checks that Verilator, slang, Yosys and SymbiYosys are on the
path, and runs the steps of ``make lint elab test formal``. A
run must pass within 100 minutes on two cores (``taskset -c 0,1`` with
``CI_JOBS=2``) and within 120 minutes on an 8-core machine of this kind.
``CI_JOBS`` sets the parallel jobs of every step and defaults to ``nproc``.

On two cores the wall time is close to the summed CPU time over two, so the
order of the steps matters only in that both cores stay busy and the long
runs start early. The proofs and the 64-port testbench build start first.
Lint, elaboration, the unit testbenches and their mutant rows run beside
them at ``nice -n 10``, and the build at ``nice -n 5``. The regression
starts on the built testbench at once, longest line first. Proofs and simulations have
wall-clock limits and run at the normal priority, so each simulation keeps
most of a core. The unit runs are niced with their builds, but each takes
seconds of CPU against a limit of 600 or 900 s.

The last line is the tally over unit tests, mutant rows, proof tasks and
regression tests, ``N passed, N failed``, printed once every step has
finished (``RUN_TESTS_TALLY`` in ``scripts/run_tests.sh`` splits the runs
from the tally). A step that leaves no result, a proof that fails or is
left undecided at its limit, and a wall-clock time-out all count as
failures. A test or mutant row listed in ``dv/tests/cases/known_failures.list``
is run and reported but does not fail CI. Before the tally ``.ci/run`` prints the CPU
time of each step and of the whole run (``ci: cpu``).

Builds
~~~~~~

The unit testbenches run for a few seconds each, so they are built at
``-O0`` through ccache. A mutant build differs from the clean one in one
line and takes most of its objects from that cache.

The 64-port testbench is built in three parts by ``scripts/verilate_tb.sh``.
Verilator writes the tile once (``hier_block`` in ``dv/tb/sim.vlt``), then
the top, and one make compiles the tile library and the top side by side.
The generated makefiles would compile the simulation code at ``-Os``, which
took 1.3 to 8 times as long per file as ``-O1``, so ``make tb`` passes
``-O1`` for the simulation code and ``-O0`` for the construction code,
which runs once.

The script also changes how the tile is evaluated. The wrapper that
Verilator writes around the tile library evaluates the tile again whenever
any tile input changes, and tile outputs reach other tiles' inputs through
the top, so every tile was evaluated eight times per clock cycle. We hand
the tile all its inputs at each rising edge of ``clk`` and each edge of
``rst_n``, evaluate it once and take all its outputs. At the falling edge
the tile gets only ``clk`` and ``partner_ready`` and hands back
``rx_credit`` alone, the one output that is not a flop. The build fails if
the tile's input-change code drives any other output, or if the wrapper or
the library does not have the expected form. The tile is also verilated
without the testbench packages, because each of the 64 tile instances is a
model of its own and held its own copy of the scoreboard's packet tables
(2.4 GB a run, against 67 MB without).

Regression lists
~~~~~~~~~~~~~~~~

Every line of ``dv/tests/cases/regression.list`` names a test and a seed,
then a wall-clock limit in seconds, an expected run time (``~N`` seconds)
and any plusargs. ``scripts/run_tests.sh`` starts the lines longest first
by their expected run time, so that no long run starts late. The expected
run time is the line's CPU time in the measurement below, and the limit is
five times that plus 120 s, rounded up to 10 s. A line without figures gets
900 s and counts as one minute. A hang is caught by the testbench's cycle
watchdog, not by the wall clock. The unit runs get 600 s and the mutant runs
900 s, because they run niced beside the regression. The proofs get 2,400 s
each in CI (``FORMAL_TIMEOUT``).

The CI list holds one line for every test that measures a target of the
requirements or covers a row of the design review, with its full window.
The long tests are split over several lines, each a run of its own from
reset. ``framing_errors`` takes its cases from five files in
``dv/tests/cases/``, one line per file through ``+FRAMING_CASES``. The two
age tests run their 8-flit and 33-flit phases as separate lines through
``+HOTSPOT_FLITS``, and each phase still measures 50,000 cycles. The share
tests keep their one window of 100,000 cycles. Two adaptive-on lines stay in
CI because a figure or a review row names them, ``uniform_on_a`` and
``dr13_on_a``. The second seeds and the adaptive-on copies of the other
tests check again what the first lines check, so they are in
``dv/tests/cases/regression_extra.list``, which ``make regress-extra`` runs
outside CI.

Every run is given ``+verilator+coverage+file+`` with a data file beside its
log. A build without coverage points ignores it. A testbench built with
them leaves one data file per line, which the coverage report can merge
without running the list again.

Coverage in CI
~~~~~~~~~~~~~~

CI does not run ``make coverage``, so the coverage target is not checked
in CI. The coverage build is a second 64-port build with its own objects,
and its report needs every line of the list run on it. The counters also
halve the simulation speed. We built ``tb_tile_switch``, which
holds the row buffers and the subswitch of one tile, at ``-O1`` with and
without ``--coverage-line --coverage-user`` and ran seeds 1 to 8 of each in
turn: 3.70 s of CPU without the counters and 7.84 s with them. Most of the
difference is in the clocked logic itself, not in setting up or writing the
counters. At that ratio the list alone would take about 25,000 s of CPU on
the coverage build, against the 11,987 s of the plain one below, so
coverage fits in neither way of running it on two cores: a second pass over
the list, or the regression run once on a build with the counters. The
figures of the next section leave no room for either.

CPU time of each step
~~~~~~~~~~~~~~~~~~~~~

The table gives the CPU time (user and system) of each step of a
clean-clone ``bash .ci/run`` of this tree on the 8-core development machine,
from its ``ci: cpu`` lines and its result files. Cores 0 and 1 were held
by a two-core run of the same tree at the time, so the run had 6 cores in
effect with 8 jobs. It took 63 minutes 11 seconds and closed with
``127 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - step
     - CPU s
   * - 64-port testbench build, empty ccache, 8 jobs on 6 cores
     - 2,239
   * - ``make lint``, ``make elab``
     - 54, 40
   * - unit testbenches, 22 builds and runs
     - 924
   * - unit mutant rows, 30 live, with the eqy checks of the survivors
     - 1,042
   * - ``make formal``, 17 tasks and the Verilator run of the checkers
     - 868
   * - regression step, 65 lines
     - 14,046, of which 11,987 in the lines' own runs
   * - the 4 share lines (``hotspot_fair``, ``hotspot_classes``,
       ``hotspot_classes_split``, ``hotspot_rows``)
     - 1,066 to 1,105 each
   * - the 4 age lines
     - 584 to 649 each
   * - the other 57 lines
     - 16 to 221 each
   * - whole run
     - 17,157

Two cores therefore need at least 143 minutes, over the 100 minutes we aim
for and the 120 minutes CI allows. The same steps on the tree before the
column queues took 8,805 s of CPU for 57 lines in a two-core run, whose
regression ended after 98.5 minutes (the share lines took 727 to 778 s
each there). The column queues made every 64-port line 30 to 45% more
expensive to simulate, which is where the time went. The testbench build
took 854 s of CPU on two cores for the earlier tree; the 2,239 s above are
inflated by 8 jobs sharing 6 cores.

The limits of the list are five times each line's CPU time in this run
plus 120 s, rounded up to 10 s, and never lower than before. The ``~N``
figures are the same CPU times.

The top-level mutant rows moved out of CI to ``make mutants-top``. They
took 1,158 s of CPU in the two-core run of the earlier tree, 935 s of it
for M09, whose change in ``klv_regs`` recompiles 9 of the 85 files of the
testbench top, a third of its source. On this tree, run after the 8-core
CI run from its cache, they took 4,192 s of CPU (M06 2,128 s, M09 1,910 s,
M16 154 s), because M06 changes the tile and the tile library is compiled
again. All three were killed both times.

Simulation speed
~~~~~~~~~~~~~~~~

A 64-port simulation spends nearly all its time in the tile library. We
sampled ``hotspot_fair`` with ``perf record -e cpu-clock`` for 200 s of
wall time (45,000 samples) on the testbench built by the clean-clone run
of the tree before the column queues:

.. list-table::
   :header-rows: 1

   * - where
     - share of samples
   * - the tile's clocked logic (``nba_sequent``, ``nba_comb``)
     - 79.9%
   * - sampling for the tile's assertions (``eval_sample``)
     - 5.3%
   * - testbench top, link partners, scoreboard and model
     - 5.4%
   * - calls into the tile library with their port copies
     - 3.4%
   * - the tile's input-change triggers
     - 3.1%
   * - C library, kernel and other tile code
     - 2.9%

The clocked logic is a few dozen straight-line functions of up to 36,000
lines each. They run for all 64 tiles on every rising edge, whether a tile
moves flits or not, and no one of them takes more than 9% of the samples.
The hottest has no loop or array copy to speak of, so there is no single
construct to fix, and the testbench code is not worth moving from every
cycle to events. A share line (``hotspot_fair``, ``hotspot_classes``) took
775 to 778 s of CPU in the clean-clone run below, under 8 ms per cycle of
the whole router.

``-O2`` in place of ``-O1`` was measured on a unit testbench, because a
64-port build took over an hour on the loaded machine. ``tb_tile_switch``,
which holds the row buffers and the subswitch of one tile, was built both
ways and run with seeds 1 to 8 in turn: 3.15 s of CPU at ``-O1`` and
3.08 s at ``-O2``, which is within the spread between runs, while the build
took 231 s of CPU at ``-O1`` and 456 s at ``-O2``. ``-O2`` therefore stays
off, for the tile library as for the rest.

These were not tried:

- GCC profile-guided optimization of the tile library. It needs a second
  compile of the library and a training run in every clean build, and with
  ``-O2`` giving nothing measurable we expect no gain that pays for them on
  two cores.
- ``--x-assign fast``. The RTL has no X assignments and the tile's clocked
  code calls no random function, so it would change nothing.
  ``--x-initial unique`` stays, because the tests start from random state.
- Leaving out the assertions. They run in every test (``--assert``).
- ``--threads``. Threads shorten one run but add CPU time, and CI already
  runs one simulation per core.

``+CYCLE_LIMIT=N`` lowers the testbench watchdog's cycle limit, so that a
long line can be cut short for a profile. The run then ends with the
watchdog's error, never with a pass.


Code coverage
-------------

``make coverage`` builds the 64-port testbench once more, in its own folder
``build/coverage/tb``, with Verilator line coverage and the cover properties
(``--coverage-line --coverage-user``). Line coverage also records each arm
of an if, else if, else and case item, and we count those arms as the
branches. The target runs the lines of ``dv/tests/cases/regression.list`` on
that binary, two to four at a time and longest first, merges the data files
with ``verilator_coverage`` and prints line and branch figures for each file
in ``rtl/``, then the hit count of every cover point. Annotated sources go to
``build/coverage/annotated``. It fails when a file is under 90% of its lines
or branches, when a cover point was never hit, when a run left no data file,
or when an exclusion has no reason.

The figures are per source line. Verilator keeps one set of counters for the
64 tiles (see below), so a line or arm counts as covered when any tile runs
it. Testbench files and the bound checkers get no line points, so only their
cover properties count. The lines in ``dv/coverage/exclusions`` are taken out
of both figures, each with its reason: the bound checkers, the polynomial
table of ``klv_lfsr`` (a constant function run at elaboration), and two flop
enable arms that no instance can take.

Three variables change what runs:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - variable
     - effect
   * - ``KLV_COV_LIST``
     - another list file in the format of the regression list
   * - ``KLV_COV_SKIP``
     - an extended regular expression of test names left out; the report
       names every line left out
   * - ``KLV_COV_RESULTS``
     - the result folder of a regression already run on the coverage build,
       whose data files and verdicts are merged instead of running the list
       again (this is how CI can take coverage from its own regression)

A failing test ends in ``$fatal``, which skips the coverage write of a normal
finish, so in the coverage build (``+define+KLV_COVERAGE``) the scoreboard
writes the data just before it stops. A run cut by its wall-clock limit,
which is twice the list's because the counters slow the simulation, leaves
no data and fails the target.

Memory of a coverage run
~~~~~~~~~~~~~~~~~~~~~~~~

A full-size coverage run used to take 3.3 GB against 63 MB without coverage.
Two things made up that figure.

* Each tile instance is a Verilator model of its own. At the time of that
  measurement the tile library also read ``klv_tb_age_probe.sv``, whose
  package imports gave every tile its own copy of the scoreboard's packet
  tables (about 40 MB a tile). ``scripts/verilate_tb.sh`` now leaves every
  file bound into the router or the testbench top out of the tile library,
  which removed that part for every build.
* Every model registers every coverage point of the tile with the coverage
  context. A full-size tile has about 28,600 points and registers each
  twice (its own counter and the symbol table's), about 57,100
  registrations of 288 bytes each (a record of 33 key and 33 value indices
  and a counter pointer), so the 64 tiles held about 1.05 GB of point
  records whose counts are added per source line in the end anyway.

``scripts/share_tile_coverage.sh`` therefore edits the generated tile
library after verilation: the counter arrays become static members, so every
tile model counts into one array, and only the first model registers the
points. It fails when the generated code does not have the expected form, or
when the model set-up it skips does anything but register coverage. On the
reduced build the data file of one run was the same point for point and
count for count with and without the change, and the run went from 52 MB to
46 MB. The per-tile hierarchy names are lost, which the report does not use.

The tile library's final call deletes its model, but the generated ``main()``
writes the coverage data after the final blocks, so the coverage rule also
removes that delete and fails if it is not found exactly once.

Coverage results
~~~~~~~~~~~~~~~~

This tree has no full-size coverage figures. Its coverage build, with the
shared tile counters, waited for one of the machine's slots for heavy builds
from 13:38 and had not started when the work on it stopped, so neither the
build's cost nor a run's memory at full size was measured, and no line of
the regression list ran on it. The last figures, on an older tree and on 44
lines of the list, were 99.7% of lines and 99.0% of branches in total, with
``queue_escalated``, ``column_head_escalated``, ``blocked_vc_in_row_buffer``
and ``buffer_full`` never hit. The column queues and the pipelined
allocators have no cover points of their own yet.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs: one-line RTL
faults, applied to a copy of the tree and never to the product.
``scripts/draw_mutants.sh`` drew them with ``shuf`` from a fixed seed, half
in control logic (``==``, ``!=``, ``&&``, ``||``, ``1'b0``, ``1'b1``) and
half in data logic (``+``, ``-``, ``&``, ``|``, ``>``, ``<``), and every
draw was committed before any run. The first draw gave rows M01 to M30,
the second five data rows outside the input port and the switch and output
slices (M31 to M35), and the third four control and four data rows on the
column-queue input and the pipelined allocators (M36 to M43). Later draws
only add rows. A row names the unit testbench of its file where there is
one, and a top-level test otherwise.

A row keeps the text of its line as drawn, and ``scripts/run_mutants.sh``
applies the change to the line with exactly that text nearest to the drawn
number, within 200 lines, so rows follow their lines while files are edited.
A row leaves the table only when its line is gone or the mutant does not
build. A row is killed only by a failing check of its testbench or by the
testbench's cycle watchdog, whose limit is three times the longest clean
run of the catching testbenches. A build error or a wall-clock time-out is
no kill.

A survivor in a file that has an eqy check (``dv/mutants/UNIT.eqy``) is
checked against the clean tree at once, and counts as equivalent only when
eqy proves it. Otherwise a survivor needs a new test, or a line in
``dv/mutants/waivers.tsv`` with its reason, and at most two may be waived.
``make mutants`` runs the rows with a unit testbench and is part of
``make test``. ``make mutants-top`` runs the others, each on a 64-port
testbench built with the mutant in it.

Mutant results
~~~~~~~~~~~~~~

The unit rows were run by ``scripts/run_mutants.sh unit`` on this tree, two
rows at a time on a machine at a load of 25 to 32. The CPU time of a row is
that of its copy, build, run and any eqy check. The whole run, with the
clean runs of the 13 catching testbenches (455 s), took 1,677 s of CPU and
80 minutes of wall time, and 515 MB at most.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - result
     - rows
   * - killed by a check
     - M01, M04, M05, M07, M08, M10, M11, M13, M22, M23, M25, M27, M29,
       M33, M35, M36, M37, M38, M39, M40, M41, M42 (3 to 94 s of CPU each)
   * - killed by the cycle watchdog
     - M26 (the extra generate pass of the row inputs in ``klv_tile_switch``
       hangs the switch, and ``tb_tile_switch`` stopped at 46,951 cycles)
   * - proved equivalent by eqy
     - M21, M24 (``klv_input_front``), M31 (``klv_wrr_arbiter``), M32
       (``klv_fault_ctrl``)
   * - waived
     - M19 and M34, each an extra loop pass that only writes an element
       past the end of an array (``dv/mutants/waivers.tsv``)
   * - left, does not build
     - M18 (the macro build of ``klv_ram_1r1w``), M30 (the width check of
       ``klv_lfsr`` rejects the 32-bit LFSR of ``tb_klv_misc``)
   * - left, line gone
     - M02, M03, M12, M14, M15, M17 (the input buffer was rewritten for
       the column queues), M20 (the counter read-back left ``klv_regs``),
       M28 (the macro choice moved into ``klv_pkg``)

   * - survived, not proved
     - M43, an extra generate pass of the escalation order in
       ``klv_output_alloc`` that only writes ``before_q[TILE_ROWS]``, past
       the end of the array. Its eqy check proved 4,194 of the 11,542
       partitions, failed none, and stopped at its 1,800 s limit as M19's
       did. Both waivers are taken, so this row fails ``make mutants``
       until eqy proves it in time.

That leaves 33 live rows. M26 first ran into the 900 s wall-clock limit,
because the watchdog was then set from the longest clean run of any unit
testbench (about 1,038,000 cycles of ``tb_input_buffer``) and
``tb_tile_switch`` needs 12,317. Each testbench now gets three times its own
clean count plus 10,000 cycles.

The rows caught by top-level tests are M06 (``routing``), and M09 and M16
(``allotment_sum``). Each was tried on the unit testbench of its file first
and survived there (``tb_klv_input_front`` for the route unit,
``tb_klv_regs`` for the register block), so they keep their top-level test.
M39 of the same draw, also in the route unit, was killed by
``tb_klv_input_front`` (2,360 route writes against 2,339 in the model), so
it names that testbench. The lines of M06, M09 and M16 still read as drawn,
and ``make mutants-top`` killed all three on this tree.


Input buffer and row-bus arbiter
--------------------------------

``tb_ibuf_rowbus`` (in ``dv/unit/ibuf``) drives ``klv_input_buffer`` and
``klv_rowbus_arbiter`` together, wired to each other as in the input port,
and checks what leaves on the row bus against a packet model written from
the unit interfaces in the microarchitecture document ("Input front to input
buffer", "Input port to the row" and "Column queues"). It runs in ``make
unit`` like the other unit testbenches, with their bound checkers.

The testbench plays the input front and the eight row buffers of the row.
As the front it writes routed flits of 1- to 33-flit packets on all eight
VCs, interleaved flit by flit, keeps ``held`` per VC from its writes and
``buffer_front_release``, and writes only while the VC is under its
allotment and the buffer has a free slot. It also truncates open packets,
sometimes in the same cycle as a new head on the same VC. As the row buffers
it drains each (column, VC) queue at a rate set per column, returns one
credit per flit, and raises and drops the blocked bits at random.

The model checks the following on every row-bus flit:

* packets of one list (column, VC and class) leave in the order of their
  heads' writes;
* every written flit leaves exactly once, in order and unchanged, and
  nothing else leaves;
* the flits of a packet are contiguous on their (column, VC) pair, and a
  head never starts while another packet is open on the pair;
* a truncated packet ends either with its last written flit marked as an
  error tail or with a synthesized error tail (zero data) right behind it;
* no row buffer ever holds more than one flit per VC beyond the eight shared
  slots, and a VC takes a shared slot only if its blocked bit has not been
  high for six cycles or more;
* ``buffer_front_release`` never runs ahead of the row bus by more than two
  flits, and at the end every written slot has been released.

After each seed's random phase the front finishes its open packets, every
row buffer drains at full rate, and the model requires every packet closed,
every list empty and every slot released.

.. list-table:: Seeds of ``tb_ibuf_rowbus``
   :header-rows: 1

   * - seed
     - traffic
     - last run
   * - ``steady``
     - 90% load on all eight columns, 30% of packets 33 flits, row buffers
       draining at half rate, reset age threshold
     - passed; 2,016 packets, 92 error tails, 25 marked tails, 161 early
       picks, 29 ready picks (4 from the row bus register)
   * - ``crowded``
     - full load on three columns, half the packets 33 flits, column 0
       draining at 3% and column 1 at 20%, VC 0 allowed the whole buffer
     - passed; the buffer reached all 256 slots and the row buffers all
       eight shared slots, no early or ready pick
   * - ``escalating``
     - 95% load, uneven drain rates, an age threshold of 64 cycles
     - passed; 2,525 packets, 68 error tails, 39 marked tails, 43 early
       picks, 5 ready picks
   * - ``lone``
     - 30% load on one column, 60% of packets 33 flits, row buffers draining
       at a quarter rate, truncations five times as often as ``steady``
     - passed; 936 packets, 593 error tails, 17 marked tails, 207 early
       picks, 365 ready picks (222 from the row bus register)

The testbench also counts the RAM picks that were read early and those
that were ready (see "Row-bus arbiter" in the microarchitecture document).
In ``crowded`` some other list always holds flits, so that seed reaches
neither. The ``lone`` seed keeps one list queued at a time, so most of the
ready picks and held fronts come from it. The four seeds take
about 30 s of CPU to build and 20 s to run. The flush
input (``fault_input_flush``) is held low, so a flush is covered only by the
top-level port reset tests. The row-bus stamp is not checked here.

``tb_ibuf_tile_stream`` (also in ``dv/unit/ibuf``) is the DR-2 case at unit
level. It wires the input buffer and the row-bus arbiter to one
``klv_tile_switch`` and one ``klv_tile_output``, so the row-buffer credits,
the blocked bits and the column-buffer credits come from the RTL and not
from a model. Two 33-flit packets of one input, on VCs 0 and 1, go to link
VC 3 of one output. The testbench plays the input front against the reset
allotment with a 10-cycle link credit return, gives no link credit until
everything has piled up, and then gives one link credit per cycle. Each case
requires the owner and the follower to take 33 cycles for their 33 flits,
and the follower to start right after the owner's tail. The four cases
write the two packets interleaved flit by flit or one after the other, each
with one class for both packets or with two different classes. The
``+trace`` plusarg prints the pick, the row bus, the credits and blocked
bits of the two VCs, the column channel and the link for every cycle with
link credit.

In its last run all four cases passed, with 33 cycles for the owner and
the follower each and no cycle between them. Before the ready picks the
follower took 34 cycles in both cases with one packet after the other, and
before the early read 34 cycles (interleaved) and 35 cycles (one after the
other). With the input buffer and the row-bus arbiter of the tree before
the input-side pipelining, every case passes.

Column queues and escalation scope at the top level
---------------------------------------------------

``column_queue_stall`` checks the property that the column queues exist
for. One local input sends on VC 0 only, alternately a one-flit packet to
an output whose partner returns no credit and a 16- to 33-flit packet to one
output in each of the other seven columns. The input's other VCs give up
their allotments and VC 0 takes the rest of the buffer (242 flits), so the
stalled packets can pile up over the 4,500 cycles of the run. The input must
take one flit per cycle and the free outputs must send what it takes, both
within 0.01, while nothing leaves on the stalled output.

Two directed tests check how far an escalation reaches, at
``AGE_THRESHOLD_MIN`` with class weights 4, 128, 2 and 1. Loaders send class
1 to the output, so a class-3 packet there is served at 1/129 of the link.
Every head of a run must leave within the threshold plus 64 cycles.

* ``escalation_row_front``: a class-3 packet B holds the column VC and the
  link VC, and its row-mate's head H waits at its row-buffer front. A
  class-3 packet N from another row, whose partner sends its body at 10% of
  the link, arrives 300 cycles after H and becomes the next owner of the
  link VC. When H escalates it lifts B, and it must then take the link VC
  ahead of N, although it reaches its column-buffer front only after B's
  tail has left.
* ``escalation_row_slots``: a row-mate's class-3 packet X holds the column
  VC toward the output. At the measured input a class-3 packet P holds the
  (column, VC 0) pair while its own output grants nothing, and the
  class-0 head H waits behind it. A class-2 packet W arrives 300 cycles
  later. A class-0 flow of the same input leaves class 0 without deficit,
  so the pair picks W when P's output grants again. W then waits at its
  row-buffer front for X's column VC with its eight flits there, and H
  waits at the input for the row-buffer slots that W holds. H escalates 300
  cycles before W and must lift W, and through W the holder of the column
  VC. The test fails with its own message if the pair picks H first.

Both are known failures until the escalation reaches that far. The
minimum-threshold hotspot test (``hotspot_age_min``) now also prints how
many heads reached the threshold, counted once from the lower bound of each
head's wait and once from its upper bound, for the 8-flit and the 33-flit
phase.
