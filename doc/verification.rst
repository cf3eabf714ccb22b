Verification
============

Continuous integration
----------------------

CI runs ``bash .ci/run`` in a fresh clone, as root with an empty ``HOME``.
It installs its Debian packages (one ``apt-get update``, then ``apt-get
install`` of ``make`` and of the list that ``make debian-packages`` prints
from the Makefile), checks that Verilator, slang, Yosys and SymbiYosys are
on the path, and runs the steps of ``make lint elab test formal``. The
compiler of the tile library is checked by ``make tb`` itself. A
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

Reduced-build regression
~~~~~~~~~~~~~~~~~~~~~~~~

The 64-port testbench takes tens of minutes to build (2,239 s of CPU in
the CI run below), so a designer who changes the switch or the input waits
a long time for the first top-level run of a fix. ``make tb-small`` builds the same testbench with
``+define+KLV_SMALL`` in ``build/tb_small`` (2 x 2 tiles, 4 ports, 2 VCs,
4-flit buffers, 128-bit flits). On the loaded development machine it built
in 8 to 13 minutes with ``JOBS=2``, and a run takes one to three seconds.
``make test-small`` runs ``dv/tests/cases/regression_small.list`` on it
through ``scripts/run_tests.sh``, so the result files, figures and tally
have the same form as those of ``make regress``. It is not part of CI.

The testbench, scoreboard and reference model take their sizes from the
package. A 128-bit flit has no bits above the header, so the testbench puts
the packet id and the flit index in header bits 127:90, which the interface
specification reserves and the router carries unchanged. At full size they
stay at 165:128. Tests that draw ports by row or column fail at once with
"no port left" where the build has too few, rather than loop.

The list keeps the seeds of the full-size list. It holds the tests whose
pass rule holds at any size: all pairs, routing in both banks, zero-load
latency, random lengths under backpressure, two-flit allotments, the
allotment sum rule, the global and port resets, the link death and reset
counts, the counters, the register words of ports the build lacks
(``port_words``), the input timeout (DR-10), the per-link flow rule
(DR-6) and the escalation of a head behind a stalled output. Routing and
DR-6 use smaller tables on the reduced build, written in the tests. Tests
that only exist at full size stay out, each named with its reason at the
top of the list. These are the 63-to-1 hotspots and the other age tests,
the adaptive runs, the framing cases (sized against an allotment of 32),
DR-2 (with one level per message class, two arrival VCs of one class do not
exist), DR-9 (with 4 slots and at least 2 credits per VC, no VC can be
raised while another holds the buffer) and DR-14 (each input must hold 137
flits).

The rate targets need the full build's buffers. A reduced input grants at
most 2 credits per VC, and one flow of ``dr17_one_flow`` took 1,050 cycles
for 264 flits, so one VC carries about 0.25 flits per cycle. The tests with
a rate rule still run from the list so that their traffic goes through the
scoreboard. The two escalation-scope tests need four and five tile rows and
stop at once with "no port left". All of these are listed in
``dv/tests/cases/known_failures_small.list``, which ``make test-small`` adds
to the full-size known failures. ``dr15_vc_past_stalled`` runs with
``+DR15_BASELINE``, which first
runs its VC-1 traffic alone for the same window, so that the cost of the
stalled VC-0 packet can be read on this build too.

``make tb-small-narrow`` builds the reduced testbench once more with
``+define+KLV_NARROW_STAMP`` in ``build/tb_small_narrow``. Its age stamp is
13 bits and its virtual time 14 bits, so a head held for 9,192 cycles is
past a wrap of the stamp and past half the range of virtual time, and the
age threshold must stay below 4,096 there. ``make
test-small-narrow`` runs ``dv/tests/cases/regression_small_narrow.list``
on it, which holds ``dr23_stamp_wrap``. The same test is also on the
reduced list, where it holds its head past the wraps of the full-width
stamps. Neither target is part of CI.

.. list-table:: Reduced-build figures, ``make test-small``
   :header-rows: 1

   * - figure
     - target
     - measured
     - test
   * - zero-load head latency, worst port pair
     - at most 16 cycles
     - 13 cycles
     - ``latency``, ``dr13_latency``
   * - ``rst_n`` release to ``ready``
     - at most 3 cycles
     - 3 cycles
     - ``global_reset``
   * - port reset, ``ready`` fall after the write and rise after the release
     - at most 4 cycles
     - 1 cycle each
     - ``port_reset_*``, ``link_reset_counts``
   * - error tail after the input timeout of 200 cycles
     - at least 200 cycles
     - 219 cycles
     - ``dr10_partner_stops``
   * - idle cycles between back-to-back packets on one link VC
     - 0
     - 0, but 6 flits took 8 cycles (a tail 3 cycles after its head)
     - ``dr11_back_to_back`` (known failure here)
   * - VC-1 flits per cycle past a stalled VC-0 packet, and alone
     - at least 0.99
     - 0.203 with the stalled packet, 0.250 alone
     - ``dr15_vc_past_stalled`` (known failure here)
   * - uniform random 8-flit traffic, accepted flits per port per cycle
     - at least 0.87
     - 0.361
     - ``uniform_random`` (known failure here)
   * - one flow of back-to-back packets, cycles per flit
     - 1
     - 3.973
     - ``dr17_one_flow`` (known failure here)
   * - input's rate beside its packets to a stalled output
     - at least 0.99
     - 0.013
     - ``column_queue_stall`` (known failure here)
   * - 33-flit packet after an input's port reset, head to tail
     - at most 32 cycles
     - 128 cycles
     - ``port_reset_rowbuf`` (known failure here)

The run of this tree gave ``20 passed, 0 failed``, with the 8 known
failures run and reported. The changes to the shared tests keep every
full-size draw, length and limit as it was, but the full-size lines have
not been run on them from this branch.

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
counters. The coverage build's tile library is built by gcc without a
profile, so at that ratio the list alone would take about 18,000 s of CPU
on it, against the 3,412 s of the regression on the profiled build in the
next section. Two cores have no room for that in CI, either as a second
pass over the list or as the regression run once on a build with the
counters.

CPU time of each step
~~~~~~~~~~~~~~~~~~~~~

The table gives the CPU time (user and system) of each step of a
clean-clone ``CI_JOBS=2 taskset -c 0,1 bash .ci/run`` with an empty
``HOME`` on 22 December 2026, from its ``ci: cpu`` lines and its result
files. It ran the tree with the profiled tile library and the mutant
runner's netlist check, before the input-side pipelining and the row-front
lift were merged, took 59 minutes 55 seconds and closed with
``135 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - step
     - CPU s
   * - 64-port testbench build, empty ccache, with the instrumented tile
       library, four training runs and the profiled rebuild
     - 1,689
   * - ``make lint``, ``make elab``
     - 34, 27
   * - unit testbenches
     - 598
   * - unit mutant rows, with the netlist and eqy checks of the survivors
     - 793
   * - ``make formal``, 17 tasks and the Verilator run of the checkers
     - 513
   * - regression step, 65 lines
     - 3,412
   * - the 4 share lines (``hotspot_fair``, ``hotspot_classes``,
       ``hotspot_classes_split``, ``hotspot_rows``)
     - 275 to 308 each
   * - the 4 age lines
     - 161 to 169 each
   * - whole run
     - 7,069

The same steps took 14,791 s of CPU in the 6-core run of the tree before,
with the tile library built by gcc at ``-O1`` (regression 9,149 s, share
lines 910 to 958 s each). The profiled clang build of the tile library is
what took the regression from 9,149 s to 3,412 s.

The limits of the list are five times each line's CPU time plus 120 s,
rounded up to 10 s, taking the larger of its CPU times in this run and in
the 4-core run of this tree (README, Continuous integration). The ``~N``
figures are those CPU times.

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

``make tb`` therefore builds the tile library with clang 19 at ``-O2`` and a
profile, while the top stays with gcc 12. The library is first compiled with
``-fprofile-generate`` and linked into the testbench with clang's profile
runtime. ``scripts/train_tile.sh`` then runs four short lines on that
binary, ``JOBS`` at a time, through ``scripts/run_tests.sh``, so a training
run starts the simulation with the same arguments as a regression line:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - cycle limit
   * - ``uniform_random``
     - ``training_uniform``
     - 3,000
   * - ``hotspot_fair``
     - ``training_hotspot``
     - 5,000
   * - ``adaptive_random``
     - ``training_adaptive``
     - 2,000
   * - ``port_reset_rowbuf``
     - ``training_reset``
     - 4,000

Most of them end at the watchdog's cycle limit, which is expected here. A
run that leaves no verdict line or no profile stops the build. The profiles
are merged with ``llvm-profdata-19``, the library is compiled again with
``-fprofile-use``, and the testbench is linked once more without the
runtime. A profile changes how clang arranges and optimizes the code, never
what it computes, so a line the training does not cover still runs
correctly. Its speed can differ, which is why untrained lines were measured
too. We did not profile the new build, so the reason for the gain is not
measured. A likely one is that much of the clocked code sits behind branches
that no cycle takes (assertion failures and idle enables), which the profile
lets clang move off the path that runs.

Each trial below rebuilt only the tile library of the ``make tb`` build
from the clean-clone CI of this tree and relinked the top. The trial binary
ran beside the unchanged one, on the same line at the same time, with the
plusargs of ``make regress``. ``hotspot_fair`` was cut at 20,000 cycles with
``+CYCLE_LIMIT``. Every pair gave the same ``STATS`` line and the same log
apart from Verilator's timing lines. The machine was shared and loaded
throughout (load average 15 to 22 on six cores), and two copies of the
baseline ran 1% apart. The first profile build was trained on
``uniform_random`` and ``hotspot_fair`` alone, with the limits above.

.. list-table::
   :header-rows: 1

   * - tile library
     - build CPU s
     - line
     - CPU s, against gcc 12 ``-O1``
   * - clang 19 ``-O1``
     - 85
     - ``uniform_random uniform_a``
     - 66.1 against 69.4 (-5%)
   * - clang 19 ``-O1``
     -
     - ``hotspot_fair`` (20,000 cycles)
     - 136.1 against 144.3 (-6%)
   * - clang 19 ``-O2``
     - 114
     - ``uniform_random uniform_a``
     - 58.9 against 72.0 (-18%)
   * - clang 19 ``-O2``
     -
     - ``hotspot_fair`` (20,000 cycles)
     - 121.7 against 148.6 (-18%)
   * - clang 19 ``-O1``, profile
     - 128 and 129, training 58
     - ``uniform_random uniform_a``
     - 34.1 against 72.9 (-53%)
   * - clang 19 ``-O1``, profile
     -
     - ``hotspot_fair`` (20,000 cycles)
     - 66.3 against 141.5 (-53%)
   * - clang 19 ``-O1``, profile
     -
     - ``all_pairs pairs_a`` (not trained)
     - 13.0 against 28.6 (-55%)
   * - clang 19 ``-O1``, profile
     -
     - ``port_reset_local preset_local_a`` (not trained)
     - 61.8 against 113.1 (-45%)
   * - clang 19 ``-O2``, profile
     - 153 and 131, training 50
     - ``uniform_random uniform_a``
     - 27.7 against 31.1 for ``-O1`` with a profile (-11%)
   * - clang 19 ``-O2``, profile
     -
     - ``hotspot_fair`` (20,000 cycles)
     - 57.1 against 64.4 for ``-O1`` with a profile (-11%)

A full ``make tb`` with this setting and the four training lines, with a
relative ``BUILD`` and the top's objects found in ccache, took 476 s of CPU.
Its testbench ran ``uniform_random uniform_a`` in 29.4 s of CPU against
69.5 s for the gcc 12 ``-O1`` one beside it (-58%), and ``hotspot_fair`` cut
at 20,000 cycles in 51.4 s against 133.0 s (-61%), each with the same log.

The gcc 12 ``-O1`` build of the tile library took 173 s of CPU in the same
way as the trials, without ccache. The profile build therefore adds about 200 s of CPU to
a clean build: two clang compiles instead of one gcc compile, and the
training. Nearly all of the rest of the 2,246 s that the clean-clone CI
spends on the testbench build is the top, which did not change.

Building only the top's objects that hold test coroutines and no clocked
code at ``-O0`` was tried and not adopted. The 31 objects, 67% of the top's
optimized C++, were chosen by their content and compiled in 99 s of CPU.
Beside the same profile build of the tile library, ``port_reset_local
preset_local_a`` then took 55.4 s against 50.7 s (+9%) and ``uniform_random
uniform_a`` 27.1 s against 26.1 s (+4%), while ``all_pairs`` and
``hotspot_fair`` stayed within 3%. A profile of the slower
``port_reset_local`` run shows the standard map templates behind the
testbench's associative arrays, compiled out of line, among its hottest
functions.

The top is compiled by gcc as before. A whole testbench built by clang at
``-O1`` was stopped after 949 s of CPU, with the tile library and 32 of the
95 top objects done, while the clean-clone CI builds all of it with gcc in
2,246 s. The comparison was not finished.

Under gcc 12, ``-O2`` in place of ``-O1`` was first measured on a unit
testbench, because a 64-port build took over an hour on the loaded machine.
``tb_tile_switch``, which holds the row buffers and the subswitch of one
tile, was built both ways and run with seeds 1 to 8 in turn: 3.15 s of CPU
at ``-O1`` and 3.08 s at ``-O2``, which is within the spread between runs,
while the build took 231 s of CPU at ``-O1`` and 456 s at ``-O2``.

These were not tried:

- GCC profile-guided optimization of the tile library, and gcc 14. clang
  with a profile was measured first and is far ahead.
- ``--x-assign fast``. The RTL has no X assignments and the tile's clocked
  code calls no random function, so it would change nothing.
  ``--x-initial unique`` stays, because the tests start from random state.
- Leaving out the assertions. They run in every test (``--assert``).
- ``--threads``. Threads shorten one run but add CPU time, and CI already
  runs one simulation per core.

On the tree with the fairness rework the tile library was rebuilt at
other optimisation levels, and each testbench ran beside the ``-O1`` one on
the same line at the same time, with the plusargs of ``make regress``.
Every run passed with the same cycle and packet counts, and gcc stayed at
``-O1``.

.. list-table::
   :header-rows: 1

   * - tile library
     - line
     - CPU s, against ``-O1``
     - size of the tile's clocked code
   * - ``-O2``
     - ``uniform_random uniform_a``
     - 117.7 against 102.6 (+15%)
     - 3.35 MB against 3.45 MB
   * - ``-O2``
     - ``all_pairs pairs_a``
     - 55.6 against 50.0 (+11%)
     -
   * - ``-Os``
     - ``uniform_random uniform_a``
     - 128.5 against 110.5 (+16%)
     - 2.67 MB

``tb_tile_switch`` shows the same order: seeds 1 to 8 took 4.3 to 4.6 s at
``-O1``, 5.1 s at ``-O2`` and 5.2 s at ``-Os``, and its build 203, 397 and
276 s of CPU. Fewer and larger C++ files for the unit builds
(``--output-split 400000``) gave 112.8 s against 114.7 s for
``tb_tile_output``, within the noise. A profile of 60 s of
``uniform_random`` with call graphs puts 85% of the time in the tiles'
rising-edge evaluation, 5.7% in the call that hands each tile its inputs
before that edge and 3.2% in the falling-edge call for ``rx_credit``;
assertion sampling runs in all three and takes 5.3%. Merging the two calls
at the rising edge and skipping the sampling at the falling edge could save
at most about 9%. It has not been tried, because the sampled values of
logic driven by tile inputs must stay those before the edge.

The regression step was once timed in the main shell of ``.ci/run``, which
also collected the finished background steps while it waited, so their CPU
time was counted twice (14,046 s printed against 11,987 s in the lines'
own runs). ``.ci/run`` now times it in a subshell of its own.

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
  context. A full-size tile of this tree has 31,908 points (line, branch
  and cover-property points, no toggle points) and registers each twice
  (its own counter and the symbol table's), about 63,800 registrations of
  288 bytes each (a record of 33 key and 33 value indices and a counter
  pointer), so 64 tiles would hold about 1.18 GB of point records whose
  counts are added per source line in the end anyway.

``scripts/share_tile_coverage.sh`` therefore edits the generated tile
library after verilation: the counter arrays become static members, so every
tile model counts into one array, and only the first model registers the
points. It fails when the generated code does not have the expected form, or
when the model set-up it skips does anything but register coverage. On the
reduced build the data file of one run was the same point for point and
count for count with and without the change, and the run went from 52 MB to
46 MB. The per-tile hierarchy names are lost, which the report does not use.
On this tree the script found the generated tile in the expected form and
made its edits, so only the first of the 64 tiles registers its 31,908
points. A full-size run's memory with the edits
has still not been measured.

``make coverage-small`` builds the same coverage testbench in the reduced
build (``build/coverage_small``) and runs
``dv/tests/cases/regression_small.list`` on it through
``scripts/run_coverage.sh``. It shows what the counters cost without a
64-port build. On this tree the reduced tile has 3,338 points (line, branch
and cover-property points) and registers each twice, and the testbench top
registers 710 more.

.. list-table:: Memory of reduced-build runs
   :header-rows: 1

   * - run
     - peak memory
   * - ``all_pairs`` (seed ``pairs_a``) on ``make tb-small``
     - 41.8 MB
   * - the same run on ``make coverage-small-tb``
     - 45.2 MB
   * - largest of the 28 runs of ``make coverage-small``
     - 45 MB

The first two runs were started by hand under ``/usr/bin/time`` on the
binaries of those targets, and the third figure is the one ``make
coverage-small`` prints. The counters and their records therefore cost
about 3.4 MB at this size.
The build has no toggle points, so nothing can be left out that keeps the
line, branch and cover-property figures. The 28 runs took 6 s of CPU
together, and the 8 that failed are exactly the lines of
``dv/tests/cases/known_failures_small.list``. The target itself fails on the
reduced build (``klv_regs`` under 90%, 15 of 47 cover points not hit),
because the reduced list leaves out the tests that need 64 ports. Its
figures are not the coverage of the design.

The tile library's final call deletes its model, but the generated ``main()``
writes the coverage data after the final blocks, so the coverage rule also
removes that delete and fails if it is not found exactly once.

Coverage results
~~~~~~~~~~~~~~~~

This tree has no full-size coverage figures yet. Its coverage testbench
was verilated once (the tile with the shared counters, 31,908 points), but
its compile was stopped to leave the machine to the unit mutant run, so
neither the build's cost nor a run's memory and CPU time at full size was
measured, and no line of the regression list ran on it. The last figures,
on an older tree and on 44 lines of the list, were 99.7% of lines and
99.0% of branches in total, with ``queue_escalated``,
``column_head_escalated``, ``blocked_vc_in_row_buffer`` and
``buffer_full`` never hit.

The column queues have two cover points of their own in the row-bus
arbiter's checker (``stalled_column_passed_by_other_column`` and
``pair_lock_passes_tail_to_queued_head``). This tree adds four for the
lift and the pipelined allocators, none of them measured yet:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover point
     - what it needs
   * - ``shared_pool_exhausted``
     - every shared slot of a row buffer taken, as the input counts it from
       its credits (``klv_rowbus_arbiter_checker``)
   * - ``row_bus_lift_reaches_subswitch``
     - a row-bus lift registered at the switch slice
       (``klv_tile_switch_checker``); it cannot be hit while the tile holds
       the input's lift request at zero
   * - ``column_lift_sent_to_output``
     - a lifted column VC reported down the column channel
       (``klv_tile_switch_checker``)
   * - ``next_owner_chosen_while_streaming``
     - the output allocator holds a next owner for a link VC whose packet
       still streams (``klv_output_alloc_checker``)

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
column-queue input and the pipelined allocators (M36 to M43). The fourth
drew four control and four data rows from the files of the column-queue
input, the escalation check, the share deficits, the lift and the
pipelined allocators alone (M44 to M51), with the script's pattern of the
only files to draw from. Later draws only add rows. A row names the unit
testbench of its file where there is one, and a top-level test otherwise.
Rows of ``klv_rowbus_arbiter`` name ``tb_ibuf_rowbus``, the testbench
written for that arbiter, and rows of ``klv_share_deficits`` name
``tb_tile_output``. A row of ``klv_subswitch_alloc`` or ``klv_output_alloc``
names the allocator's own testbench (``tb_subswitch_age``,
``tb_output_alloc_*``) where that testbench kills it, because a row of
``tb_tile_switch`` or ``tb_tile_output`` that changes the model's variables
rebuilds the whole slice (70 to 119 s of CPU) against 10 to 17 s on the
allocator's testbench. M10, M13 and M42 name ``tb_subswitch_age``
and M47 names ``tb_output_alloc_pending`` for that reason. M27 survives
``tb_subswitch_age`` and stays on ``tb_tile_switch``, and a survivor keeps
the slice testbench, which is the stronger test.

A row keeps the text of its line as drawn, and ``scripts/run_mutants.sh``
applies the change to the line with exactly that text nearest to the drawn
number, within 200 lines, so rows follow their lines while files are edited.
A row whose text is still in its file, but further than 200 lines from its
number, fails as ``line-moved`` until its number is brought up to date, so
a row never leaves the table while its line is still in the design. A row
leaves the table only when its line is gone or the mutant does not build.
The numbers were last brought up to date on this tree. M10 and M13 had
moved 206 and 209 lines, and M27 had followed its text, a loop header that
the subswitch allocator has six times, to another loop. It is back on the
column-VC ownership loop it was drawn on. The splits of the input front
and the register block moved rows with their lines, whose text did not
change: M21, M24, M25 and M29 now name ``rtl/klv_input_front_credit.sv``,
M09 and M16 ``rtl/klv_regs_allotment.sv``, M34 ``rtl/klv_regs_global.sv``
and M37 a new line of ``rtl/klv_regs.sv``. A row is killed only by a failing check of its testbench or by the
testbench's cycle watchdog, whose limit is three times the longest clean
run of the catching testbenches. A build error or a wall-clock time-out is
no kill.

A survivor in a file that has an eqy check (``dv/mutants/UNIT.eqy``) is
checked against the clean tree at once. The runner first runs the check's
gold script on the clean tree and on the mutant copy and compares the two
netlists, with source positions dropped, internal names taken from the
named wires they drive and the module-level connections sorted. Equal
netlists make the row equivalent. Where they differ, eqy runs, and the row
counts as equivalent only when eqy proves it within ``MUTANT_EQY_CPU``
seconds of CPU (60 by default, summed over eqy and every process it
starts, about five times the longest proof eqy gives on this tree) and
``MUTANT_EQY_LIMIT`` seconds of wall time (1,800). The CPU budget is what bounds a proof. With the wall limit alone, eqy took whatever
the machine had spare, about a tenth of a core beside the CI regression but
up to 1,800 s of CPU a row on an idle machine. Both checks hold only for
slang's elaboration, as described below. Otherwise a survivor needs a new
test, or a line in ``dv/mutants/waivers.tsv`` with its reason, and at most
two may be waived. ``make mutants`` runs the rows with a unit testbench and is part of
``make test``. ``make mutants-top`` runs the others, each on a 64-port
testbench built with the mutant in it.

Mutant results
~~~~~~~~~~~~~~

Every unit row ran on this tree from a clean clone with an empty ccache,
as CI runs them: ``scripts/run_unit.sh`` first (24 units, 557 s of CPU),
then ``scripts/run_mutants.sh unit`` with ``JOBS=2`` and those unit results
as its clean runs, at ``nice -n 5`` on the development machine at a load of
15 to 18. The CPU time of a row is that of its copy, build, run and
equivalence check. An earlier run of the same rows, before the runner
counted the stopped eqy runs, gave the same verdict on every row.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - result
     - rows
   * - killed by a check
     - 27 rows: M01, M04, M05, M07, M08, M10, M11, M13, M22, M23, M25, M26,
       M27, M29, M33, M35 to M42, M44, M47, M48, M49
   * - equivalent, same netlist
     - M21, M24 (``klv_input_front``), M50 (``klv_output_alloc``)
   * - equivalent, proved by eqy
     - M31 (``klv_wrr_arbiter``), M32 (``klv_fault_ctrl``)
   * - known failures
     - M43 (not proved within the eqy budget) and the survivors M46 and M51
   * - waived
     - M19 and M34, each an extra loop pass that only writes an element
       past the end of an array (``dv/mutants/waivers.tsv``)
   * - left, does not build
     - M18 (the macro build of ``klv_ram_1r1w``), M30 (the width check of
       ``klv_lfsr`` rejects the 32-bit LFSR of ``tb_klv_misc``)
   * - left, line gone
     - M02, M03, M12, M14, M15, M17 (the input buffer was rewritten for
       the column queues), M28 (the macro choice moved into ``klv_pkg``),
       and M20 (top-level) and M45 before this run

After the splits of the input front and the register block, the unit rows
on the split files ran again (``MUTANT_ROWS`` set to M04, M05, M07, M21,
M24, M25, M29, M34 and M37, ``JOBS=2``). M04, M05, M07, M25, M29 and M37
were killed, and M21 and M24 gave the clean netlist by the gold script of
``dv/mutants/klv_input_front_credit.eqy``. M34 gave the clean netlist by
the gold script of ``dv/mutants/klv_regs_global.eqy``, which reads the
global registers alone, so its waiver was dropped and one of the two
allowed waivers is free.

The run closed with ``32 killed or proved equivalent, 11 left the table or
waived, 3 known failures, 0 failed``. The table has 50 rows, of which 40 are
live: 37 unit rows and the top-level rows M06, M09 and M16 of ``make
mutants-top``, which did not run here. M46 (``link_vc_next.next_valid``
left set when a parked owner with nothing queued is replaced) passed
``tb_tile_output``, ``tb_output_alloc_pending``, ``tb_output_alloc_age``
and ``tb_output_alloc_shares`` in earlier runs and needs a sharper test of
an owner parked on its link VC. M51 adds a pass to a loop of
``klv_subswitch_alloc`` that reads ``vc_grant[row][NUM_VCS][col]``, one
element past the end of a packed array. The language makes that read X, so
the mutant is not equivalent, but in Verilator's two-state simulation
``tb_tile_switch`` and ``tb_subswitch_age`` saw nothing.

.. list-table:: CPU time of the unit mutant step
   :header-rows: 1

   * - run
     - CPU s
   * - last clean-clone CI run of this tree, before these changes
     - 1,755
   * - this run, sum of the rows as the runner prints them
     - 742
   * - this run, ``time`` of ``scripts/run_mutants.sh unit``
     - 645

The two figures differ by the eqy runs of M43 and M46, which were stopped at
their budget (60 s each). Stopped processes are never reaped by the runner,
so their time is missing from ``time``, and the runner adds it to the row
from what the budget saw. The CI figure of 1,755 s lacks the same part of
the three eqy runs cut at 1,800 s of wall time. The
savings came from three places:

.. list-table::
   :header-rows: 1

   * - rows
     - CI run, CPU s
     - this run, CPU s
   * - M43, M46, M50 (eqy on ``klv_output_alloc``)
     - 307, 203, 196
     - 149, 87, 23
   * - M21, M24 (eqy on ``klv_input_front``)
     - 84, 86
     - 19, 18
   * - M10, M13, M42, M47 (now on the allocators' own testbenches)
     - 97, 27, 85, 116
     - 17, 17, 10, 17

CPU time also moves with the load. The ``tb_tile_switch`` rows M26 and M27,
unchanged, took 74 and 70 s here against 105 and 99 s in CI.

M44 first named ``tb_tile_output``, as drawn, and survived it (131 s of
CPU), because that testbench ties the column lifts off. It now names
``tb_output_alloc_lift``, which kills it. With every held link VC counted
as lifted, the lifted class-3 owner of that test no longer stands above
the other VC. The test found 31 of its flits left at cycle 203 and no
tail, which it expects by cycle 242. M48 and M49, in the order of
escalated heads, also survived ``tb_tile_output`` (39 and 38 s), which runs
at the reset age threshold so that no head escalates, and name
``tb_output_alloc_age`` now, whose last case sent the heads in row order
instead of the order they escalated.

M21 and M24 (``klv_input_front``) and M43 (``klv_output_alloc``) move a
loop or generate bound by one, and the extra pass writes only
``pair_total_q[NUM_PAIRS]``, ``committed_q[NUM_VCS]`` and the like, or
``before_q[TILE_ROWS]``, past the end of their arrays. The language drops
such a write (IEEE 1800-2017, 7.4.6 and 11.5.1), and nothing in the pass
is read elsewhere, so each is equivalent. The netlist comparison and the
eqy checks show this only for slang's elaboration, which drops the write as
the standard says, so they show that nothing else changed. M50 changes ``>`` to ``>=`` in
``ALONE_FILL = (CBUF_DEPTH / 2 > 1) ? CBUF_DEPTH / 2 : 1``, whose arms
agree whenever ``CBUF_DEPTH / 2`` is 1, so it is equivalent for every
depth.

eqy on ``klv_output_alloc`` does not finish in a CI limit. Its check now
also reads ``klv_share_deficits``, which the allocator instantiates on
this tree and without which it did not elaborate. With the default partitions it cut M43's miter into 12,110
partitions, which took 21 minutes at a load of 27, and then proved about
two partitions a second. Collecting the escalation checks and the link-VC
logic into 18 groups cut the partitioning to one minute and 1,588
partitions, of which 1,049 were proved and none failed before the first
large group held the solver for six minutes and the run was stopped. One
partition for the whole allocator gave a SAT problem of 2.8 million
variables, and ABC's PDR on it timed out on every output in its first
frame.

The netlist comparison settles M50, whose netlist is the clean one, and
M21 and M24, whose extra pass slang drops entirely. M43's netlist is not
equal to the clean one. After the comparison's renaming it differs in 45
or-gates and the names of the ``before_q`` enables of one VC slice, which
the comparison cannot tell from a real change, so M43 goes to eqy. Within
its 60 s budget eqy does not get past partitioning the allocator (about
150 s of wall time at a load of 15), so M43 and M46 stay unproved and on
the known-failures list. The Yosys flow ``equiv_make``, ``equiv_simple``,
``equiv_induct`` was also tried. It proved M21 in 7 s and M31 in under a
second, but left 5 cells of M32 unproved, which eqy proves, and took 281 s
to prove M50 on the allocator, so it is not used.

The catching testbenches are built at ``-O0`` through ccache, and ccache
does hit across the copies. Every compile runs in the object folder with
relative paths, and the generated files of a mutant that leaves the model's
variables alone are the clean build's byte for byte (a row of
``tb_klv_input_front`` builds in 7 to 10 s of CPU against 36 s for the
clean build in CI). What defeats the cache on ``tb_tile_switch`` and
``tb_tile_output`` is the root header. Verilator inlines the whole slice
into one model class, every generated file includes its header, and the
header lists every variable of the model. A mutant that lets Verilator drop
a variable, or that adds a generate pass, changes the header and so all
37 generated files of ``tb_tile_switch`` or all 49 of ``tb_tile_output``.
M47 changes only the numbering of Verilator's DFG temporaries
(``__VdfgRegularize_*``) in the header. With ``-fno-dfg`` on the clean and
the mutant build, M42 and M47 left every header alone and changed 2 and 3
generated files, but M10, M26 and M27 still changed the header, and
``tb_tile_switch`` grew from 33.4 to 49.3 MB of generated code, which every
build that misses would pay. ``-fno-inline`` shrank the generated code only
from 33.4 to 28.5 MB on ``tb_tile_switch`` and from 33.7 to 30.0 MB on
``tb_tile_output``, and every file still includes every class header
through the precompiled header and the symbol table. Neither
flag is used, because the clean unit builds would have to take it too, and
their cost with it was not measured.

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
     - passed; 1,998 packets, 83 error tails, 28 marked tails, 187 early
       picks
   * - ``crowded``
     - full load on three columns, half the packets 33 flits, column 0
       draining at 3% and column 1 at 20%, VC 0 allowed the whole buffer
     - passed; the buffer reached all 256 slots and the row buffers all
       eight shared slots, no early pick
   * - ``escalating``
     - 95% load, uneven drain rates, an age threshold of 64 cycles
     - passed; 2,596 packets, 73 error tails, 39 marked tails, 41 early
       picks
   * - ``lone``
     - 30% load on one column, 60% of packets 33 flits, row buffers draining
       at a quarter rate, truncations five times as often as ``steady``
     - passed; 936 packets, 593 error tails, 17 marked tails, 695 early
       picks

The testbench also counts the RAM picks that were read early (see
"Row-bus arbiter" in the microarchitecture document). In ``crowded`` some
other list always holds flits, so that seed makes none. The ``lone`` seed
keeps one list queued at a time, so most of the early picks come from it.
The four seeds take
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
requires the owner to take 33 cycles for its 33 flits and the follower at
most 34, and the follower to start right after the owner's tail. The four
cases
write the two packets interleaved flit by flit or one after the other, each
with one class for both packets or with two different classes. The
``+trace`` plusarg prints the pick, the row bus, the credits and blocked
bits of the two VCs, the column channel and the link for every cycle with
link credit.

In its last run all four cases passed with 33 cycles for the owner and no
cycle between the packets. The follower took 33 cycles in the interleaved
cases and 34 with one packet after the other. Without the early reads the
follower took 35 cycles with one packet after the other, which fails.

Head waits
----------

The interface specification bounds a head's wait from the cycle it reaches
the front of its input queue until it leaves on ``tx``. That front is
inside the router, so the age tests (``hotspot_age_default``,
``hotspot_age_min``, ``age_two_points``, ``age_slow_owner``,
``escalation_row_front`` and ``escalation_row_slots``) take the wait from
the age probe (``dv/tb/klv_tb_age_probe.sv``). The probe is bound into the
router and watches the row buses, the column channels and the pins. A test
starts it with ``age_wait_start``, and every head that leaves on ``tx``
from then on is measured, on any output. A hotspot phase is measured
whole, from its first packet to the end of its drain. The test prints the longest wait
as the figure ``<name>_longest_wait_from_front`` and fails when it is above
``AGE_THRESHOLD + 64``. The directed tests also print the wait of the head
they set up as ``<name>_head_wait_from_front``, and the hotspot tests print
how many heads waited the threshold or longer.

The probe starts a head's wait at the later of two cycles:

* the head's arrival on ``rx``,
* two cycles before the tail of the previous packet of the same input,
  arrival VC, service class, output and output VC appeared on the row bus.

Packets of one input queue to one output and VC keep their order, so that
packet is ahead of the head in its queue. The input picks a flit at most
three cycles before the flit reaches the row bus, and the next head can be
at the front from the cycle after the pick of the tail ahead of it. The
start is therefore never later than the front, and a measured wait is never
below the true one. It can be a few cycles above it, from ``rx`` to the
buffer where the queue was empty and up to two cycles where the tail ahead
took the early read or the bypass. It can be further above where a packet
to another output of the same queue was still ahead of the head, which
cannot happen in the hotspot tests because every packet there goes to the
one output.

With ``+AGE_TRACE=N`` the probe also prints every head that waited more
than ``N`` cycles, with the cycles it spent at each point, and the maxima of
each point every 10,000 cycles (``make age-probe``). Each of those lines
also gives a lower bound of the wait taken at the pins, from the later of
the head's arrival on ``rx`` and the departure on ``tx`` of the previous
tail of its input queue. No test checks that bound.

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

Both take their waits from the age probe (see "Head waits").

Output shares with few senders
------------------------------

In the 63-to-1 hotspots every row holds inputs of every class, so each
choice finds heads of every class to rank. Three shorter tests put only a
few inputs on one output, so that the row bus, the subswitch and the output
each see one or two competitors. All ports are terminal, downstream credits
return at once and ``CLASS_WEIGHT`` keeps its reset value (8, 4, 2, 1).
Every sender is topped up to two queued packets each cycle, because an input
that takes most of the output sends up to one 1-flit packet a cycle. The
flits are counted at the output pins for 5,000 cycles after 1,000 cycles of
warm-up. With 8-flit packets class 3 starts one packet every eight rounds,
so a window edge can move its count by 8 flits, 1.4% of the 556 it should
get.

.. list-table::
   :header-rows: 1

   * - test
     - senders
     - pass rule
   * - ``share_class_pair``
     - input a sends class 0 and input b class 3 on VC 0, in one row or in
       two rows, with 1- or 8-flit packets (a phase each, picked by
       ``+SHARE_ROWS`` and ``+SHARE_FLITS``)
     - each class within 5% of ``W[c]`` over the weights that wait, 8/9
       and 1/9
   * - ``share_class_per_input``
     - 63 inputs, input ``p`` sends class ``p % 4``, 1-flit packets
     - each class within 5% of ``W[c] / 15``
   * - ``share_lone_row``
     - one input alone in its row and six in another, one VC and one
       class, 1-flit packets (DR-4)
     - each input within 0.95 to 1.05 of an equal share

Their lines, run by ``bash .ci/run`` in a clean clone of this tree as
``make regress`` runs them, gave these figures:

.. list-table::
   :header-rows: 1

   * - line
     - target
     - measured
   * - ``share_class_pair``, one row, 1- and 8-flit packets
     - 0.95 to 1.05 of each class's weight share
     - 0.997 to 1.001
   * - ``share_class_pair``, two rows, 1- and 8-flit packets
     - 0.95 to 1.05 of each class's weight share
     - 0.997 to 1.000
   * - ``share_class_per_input``
     - 0.95 to 1.05 of each class's weight share
     - 0.994 to 1.007
   * - ``share_lone_row``
     - 0.95 to 1.05 of an equal share
     - 1.000 to 1.001

Two classes in one column-buffer queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three more tests put two classes into one column-buffer queue. Input a
sends classes 0 and 3 on VC 0, and its partner picks between the two class
queues by the deficit rule, so it offers them 8:1. Input b sends class 0
only and input c class 3 only. The test takes the expected shares from the
weights and from the classes each sender offers. Here class 0 should get
8/9 of the output and class 3 1/9, a and b 4/9 each and a and c 1/18 each.
Each class must be within 5% of its share, and so must each input in every
class it sends.

The setup is that of the tests above, except that the output's partner
grants 256 credits per VC and the flits are counted for 18,000 cycles after
2,000 cycles of warm-up. The smallest count, a's class 3, is then about
1,000 flits, so a 4-flit packet cut at either edge of the window moves it by
0.4%. Each test has a line with 1-flit and a line with 4-flit packets
(``+SHARE_FLITS``).

.. list-table::
   :header-rows: 1

   * - test
     - output (row)
     - a, b and c (row)
   * - ``share_mixed_column_c_row_first``
     - 62 (7)
     - 2 (0), 36 (4), 21 (2)
   * - ``share_mixed_column_b_row_first``
     - 62 (7)
     - 2 (0), 21 (2), 36 (4)
   * - ``share_mixed_column_shared_row``
     - 14 (1)
     - 48 (6), 56 (7), 52 (6)

Counting rows upward from the row of a, the row of c comes before the row
of b in the first test and after it in the second. In the third, a and c
share a row. Each line was run once by ``scripts/run_tests.sh`` on the
64-port testbench of this tree, which gave these figures:

.. list-table::
   :header-rows: 1

   * - line
     - classes, of their weight share
     - inputs, of their share
     - result
   * - ``share_mixed_column_c_row_first``, 1- and 4-flit packets
     - 1.000
     - 1.000
     - passes
   * - ``share_mixed_column_b_row_first``, 1- and 4-flit packets
     - 1.000
     - 1.000
     - passes
   * - ``share_mixed_column_shared_row``, 1-flit packets
     - class 0 1.016, class 3 0.871
     - a 0.581 in both classes, b 1.451, c 1.161
     - fails (known failure)
   * - ``share_mixed_column_shared_row``, 4-flit packets
     - class 0 1.029, class 3 0.772
     - a 0.514 and 0.516, b 1.543, c 1.028
     - fails (known failure)

Equal shares within a class
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four more tests check that every input of one class gets an equal part of
that class's flits at the output, whatever its row, the population of its
row, its VCs and its packet lengths. Each test writes ``VTIME_SCALE`` with
the number of senders over APB and reads it back before the traffic starts.
The setup is that of ``share_class_pair``. The output is a random port, and the
rows of the senders are drawn from the seed and differ from each other. The
flits are counted for 10,000 cycles after 1,000 cycles of warm-up, and for
20,000 cycles after 2,000 where one sender has 33-flit packets, so that a
33-flit packet cut at either edge of the window moves a count by 0.3%.
Each share must be within 0.95 to 1.05 of the value below.

.. list-table::
   :header-rows: 1

   * - test
     - senders, class 0 on VC 0 unless given
     - expected share
   * - ``share_vtime_lengths``
     - input a sends 1-flit and input b 33-flit packets, in one row or in
       two rows (a line each, picked by ``+SHARE_ROWS``)
     - a and b 1/2 each
   * - ``share_vtime_rows``
     - one input alone in its row and three in another, 8-flit packets
     - each 1/4
   * - ``share_vtime_two_vcs``
     - a and b are local ports in two rows. Input a sends on arrival levels 0
       and 3 at once, which stay its output VCs at the terminal output, and
       b on level 0. 8-flit packets.
     - a and b 1/2 each
   * - ``share_vtime_classes``
     - class 0 from inputs a and b, class 3 from inputs c and d, with a and
       c in one row and b and d in two others, 1-flit packets
     - class 0 8/9 (a and b 4/9 each), class 3 1/9 (c and d 1/18 each)

Each line was run once by ``scripts/run_tests.sh`` on the 64-port testbench
of this tree, whose arbiters do not rank by virtual time yet. The figures
are the lowest and highest share of an input against its expected share
(and, for ``share_vtime_classes``, of a class against its weight share):

.. list-table::
   :header-rows: 1

   * - line
     - measured
     - result
   * - ``share_vtime_lengths``, one row
     - 1-flit input 0.087, 33-flit input 1.913
     - fails (known failure)
   * - ``share_vtime_lengths``, two rows
     - 1-flit input 0.059, 33-flit input 1.941
     - fails (known failure)
   * - ``share_vtime_rows``
     - 0.998 to 1.002
     - passes
   * - ``share_vtime_two_vcs``
     - input on two VCs 1.334, input on one VC 0.666
     - fails (known failure)
   * - ``share_vtime_classes``
     - classes 1.000 to 1.001, inputs 0.999 to 1.001
     - passes

One class per input, two classes in one row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more tests send one class from every input, so no link partner chooses
between classes, and still put two classes into one column-buffer queue.
Input x0 sends class 0 and x3 class 3 from one row, and y3 sends class 3
from another. In ``share_split_classes_two_rows`` class 0 should then get
8/9 of the output and x3 and y3 1/18 each. ``share_split_classes_three_rows``
adds z0, which sends class 0 from a third row, so x0 and z0 should get 4/9
each and x3 and y3 1/18 each. The setup, window and pass rule are those of
the mixed-column tests. ``+SHARE_OUTPUT`` picks the placement at that output
and ``+SHARE_FLITS`` the packet length, and every placement has a line with
1-flit and a line with 4-flit packets.

.. list-table::
   :header-rows: 1

   * - test
     - output (row)
     - x0, x3, y3 and z0 (row)
   * - ``share_split_classes_two_rows``
     - 37 (4)
     - 23 (2), 20 (2), 6 (0)
   * - ``share_split_classes_two_rows``
     - 14 (1)
     - 10 (1), 11 (1), 43 (5)
   * - ``share_split_classes_two_rows``
     - 27 (3)
     - 37 (4), 39 (4), 4 (0)
   * - ``share_split_classes_two_rows``
     - 53 (6)
     - 21 (2), 19 (2), 38 (4)
   * - ``share_split_classes_two_rows``
     - 17 (2)
     - 13 (1), 9 (1), 4 (0)
   * - ``share_split_classes_two_rows``
     - 54 (6)
     - 52 (6), 51 (6), 16 (2)
   * - ``share_split_classes_three_rows``
     - 30 (3)
     - 36 (4), 35 (4), 42 (5), 0 (0)

``hotspot_class_per_input`` is the 63-to-1 hotspot with input ``p`` in class
``p % 4`` and 1-flit packets. It counts 100,000 cycles after 3,000 cycles of
warm-up, and the output's partner grants 256 credits per VC. Each class must
be within 5% of its weight share, and each input within 0.95 to 1.05 of an
equal share among the inputs of its class. Class ``out % 4`` of output
``out`` has 15 inputs and the others 16. ``+HOTSPOT_OUTPUT`` picks the output
and ``+CLASS_WEIGHTS`` the weights. Its lines use outputs 41, 12, 48 and 40
with the reset weights, and output 7 with weights 2, 10, 5 and 11.
``hotspot_classes_split`` deals the classes out differently and checks the
class shares only.

Each line was run once by ``scripts/run_tests.sh`` on the 64-port testbench
of this tree, which gave these figures:

.. list-table::
   :header-rows: 1

   * - line
     - classes, of their weight share
     - inputs, of their share
     - result
   * - ``share_split_classes_two_rows``, 1-flit packets, each placement
     - class 0 0.900, class 3 1.800
     - x0 0.900, x3 and y3 1.800
     - fails (known failure)
   * - ``share_split_classes_two_rows``, 4-flit packets, each placement
     - class 0 0.818, class 3 2.455 to 2.456
     - x0 0.818, x3 1.636 to 1.638, y3 3.274
     - fails (known failure)
   * - ``share_split_classes_three_rows``, 1-flit packets
     - 1.000
     - x0 0.666, x3 0.667, y3 and z0 1.334
     - fails (known failure)
   * - ``share_split_classes_three_rows``, 4-flit packets
     - 1.000
     - 1.000
     - passes
   * - ``hotspot_class_per_input``, each output
     - 1.000
     - 0.789 to 1.680 of an equal share in the class. The input of class
       ``out % 4`` in the output's row gets 1.618 to 1.680, and its
       row-mates 0.789 to 0.937
     - fails (known failure)

Register writes and heads in chosen cycles
------------------------------------------

Eight directed tests place an APB write in a known cycle and put a head on
``rx``, or let the watchdog fire, a chosen number of cycles from it. A
transfer whose setup phase is in cycle ``S`` has ``apb_pready`` high in
cycle ``P = S + 8``, so these tests drive the bus themselves from a chosen
setup cycle (``apb_write_planned`` in ``dv/tests/planned_write_helpers.svh``).
A link partner that holds a credit and one queued one-flit packet is
released for a single edge, which puts the head on ``rx`` in the cycle we
want (``partner_send_at``). A write whose ``apb_pready`` comes in another
cycle than ``S + 8`` is an error, and a head that reaches ``rx`` in another
cycle than planned fails the run as a stimulus error.

The routing register tests build a fabric of their own. The router is
router 2 of group 3 with ``tw``, ``rw``, ``gw`` = 6, 4, 10. Input 0 and
output 1 are terminal ports, group 5 reaches through global ports 40 and 41
and every other router of the group through local port 20. The reduced
build uses ports 2 and 3 for the group and has no local port to spare, so
its in-group routes end on a global port and are unroutable. Each register
is written eight times, from the old value to the new one and back, with one
head per write on ``rx`` in cycle ``P - 2``, ``P - 1``, ``P`` or ``P + 1``.
The reference model gives the outcome of both values, which must differ,
and the head must take the old value's outcome before ``P`` and the new
one from ``P`` on. The test checks the output port and VC at the pins, and
a dropped head is counted under its reason in the end checks.

.. list-table:: Routing register tests
   :header-rows: 1

   * - test
     - write
     - old value gives
     - new value gives
   * - ``route_reg_router_id``
     - ``ROUTER_ID`` router 2 to 5
     - port 1 (terminal)
     - port 20 (in-group route)
   * - ``route_reg_field_widths``
     - ``tw``, ``rw`` 6, 4 to 5, 5
     - port 1
     - port 20 (router field 4)
   * - ``route_reg_port_valid``
     - ``PORT_VALID`` bit 40 cleared
     - port 40 (hashed link)
     - port 41
   * - ``route_reg_port_role``
     - port 40 global to terminal, then input 0 terminal to global
     - port 40, then port 1
     - unroutable, then bad VC
   * - ``route_reg_adaptive``
     - ``CTRL[0]`` 0 to 1
     - port 41 (hashed link)
     - port 40
   * - ``route_reg_group_count``
     - ``GROUP_COUNT`` 6 to 7
     - port 40, minimal
     - port 40, or port 41 through group 6

With adaptive routing on, the model accepts either link of group 5. Both
links are idle, so their estimates tie at 0 and the specification picks
the lower port, which the adaptive test expects. In the reduced build the
arrival role change is from terminal to disabled, because a global port
there takes level 0.

``GROUP_COUNT`` acts only on the intermediate groups that an input draws
before its heads arrive. In the group count test port 40 reads as loaded
(its ``DS_ALLOTMENT`` on VC 0 is 256 while the partner grants the reset
allotment), group 6 leads to the idle port 41, and every other group below
7 except group 5 is invalid. At a count of 6 the only draw that survives is
group 5, the head's own destination, so a head in ``P - 2`` or ``P - 1``
must leave minimally. From ``P`` on the input may or may not hold group 6
yet, so either exit is accepted, and one head 200 cycles after a raise to
7 must leave non-minimally on port 41. A bank swap before each write throws
away the held draws. A decrease is not tested, because a group drawn at the
old count may stay held, and the reference model's rule (any intermediate
group below ``GROUP_COUNT``) would then reject an exit that the draw rules
allow.

The two ``LINK_DEAD`` tests starve one output of a terminal fabric. Its
partner grants 4 credits on VC 0 and then returns none, and the input sends
two 6-flit packets to it. The first stops on the wire after 4 flits, in
cycle ``A``, and the watchdog counts from there. Every flit on ``tx`` of the
output is checked by its partner against the credits it granted, with
error tails exempt as the specification allows. Each round starts from a
fresh starved state: credits flow again, the port is re-enabled if it is
dead, and the output holds exactly 4 credits before the partner stops.

* ``link_dead_write_sweep``: ``WATCHDOG`` = 64, and the write of 1 to the
  output's ``LINK_DEAD`` bit has ``apb_pready`` in cycle ``A + 64 - 8`` in
  the first round and one cycle later in each round after it, up to
  ``A + 64 + 8`` in the 17th. The death
  irq, if any, must come 64 to 72 cycles after ``A``. When ``LINK_DEAD``
  still reads 1 after the write, the write acted before the firing and the
  death must not have been visible before the write's setup phase. When it
  reads 0 and no death irq rose, the write won. The first packet still
  waits, so the count restarts and the next death irq must come between
  ``S + 64`` and ``P + 6 + 64 + 8``. When it reads 0 after a death irq, the
  write re-enabled the port, and a 2-flit packet on the other message
  class's VC, whose credits the output still holds, must leave on it.
* ``link_dead_write_live``: ``WATCHDOG`` is drawn from 40 to 70 in each of
  three rounds, and the write has ``apb_pready`` about halfway through the
  count. ``LINK_DEAD`` must read 0 after the write, and the death irq must
  come ``WATCHDOG`` to ``WATCHDOG + 8`` cycles after ``A``, as if the write
  had not been made.

The results below are from ``bash .ci/run`` in a clean clone of this tree,
each line of ``dv/tests/cases/regression.list`` run once by
``scripts/run_tests.sh`` beside the rest of the regression on 8 cores.

.. list-table:: Results of the register timing tests
   :header-rows: 1

   * - test
     - CPU (s)
     - result
   * - ``route_reg_router_id``
     - 16
     - passed
   * - ``route_reg_field_widths``
     - 19
     - passed
   * - ``route_reg_group_count``
     - 26
     - passed, no head of ``P - 2`` or ``P - 1`` left non-minimally
   * - ``route_reg_adaptive``
     - 17
     - passed
   * - ``route_reg_port_valid``
     - 16
     - passed
   * - ``route_reg_port_role``
     - 22
     - passed, for the output role and the arrival role
   * - ``link_dead_write_live``
     - 15
     - passed in all three rounds
   * - ``link_dead_write_sweep``
     - 33
     - passed: of 17 write positions the write won once, re-enabled the
       port five times and acted before the firing eleven times, and no
       flit left without a credit

Formal runs outside CI
----------------------

``make formal-deep`` runs the files in ``formal/deep/`` with
``scripts/run_formal.sh``, two at a time with an hour each, outside CI. A
bounded task passes only at its full depth. When one is stopped by its
limit we give the last step that ``abc bmc3`` finished without a
counterexample, which is a bounded result and never a proof. The figures
below come from this tree, each task run with ``sby`` on its own file, at
most two at a time, at a machine load of 15 to 25 on 6 cores, so the times
are on the high side. CPU time is the process time that ``sby`` reports,
which ``scripts/run_formal.sh`` also records. The table includes the two CI
tasks (``make formal-prove``) whose harnesses gained the exact credit
balances.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - CPU s
     - wall s
   * - ``klv_formal_router`` ``bmc``, from reset (CI)
     - no failure to depth 20
     - 172
     - 267
   * - ``klv_formal_switch`` ``bmc`` (CI)
     - no failure to depth 12
     - 43
     - 154
   * - ``klv_formal_router_configured`` ``bmc``, four senders
     - not run with this file. A run by hand of the same check, before the
       exact balances were added, finished step 12 without failure (depth
       13) and was stopped by hand in step 13, where the tracked packet
       first reaches the pins
     -
     - about 520
   * - ``klv_formal_router_configured`` ``bmc_two``, ports 0 and 3
     - no failure to depth 17
     - 399
     - 569
   * - ``bmc_two`` run by hand with ports 0 and 1 (``SENDERS`` = 4'b0011),
       which share a subswitch, depth 16
     - no failure to depth 13, stopped by a limit of 590 s wall time in the
       next step
     -
     - 590
   * - ``klv_formal_router_configured`` ``cover``, ports 0 and 3
     - every cover reached: an input drop at step 4, a head on a row bus at
       step 5, a flit on a column channel at step 8, the tracked packet's
       tail and an ordered second packet at the pins at step 14
     - 175
     - 232
   * - ``klv_formal_switch`` ``prove`` (``abc pdr``)
     - undecided, stopped by a limit of 590 s wall time
     -
     - 590
   * - ``klv_formal_input_buffer`` ``prove`` (``abc pdr``)
     - undecided, stopped by a limit of 590 s wall time
     -
     - 590
   * - ``klv_formal_input_buffer`` with early picks, ``prove`` (``abc pdr``),
       run by hand
     - undecided at frame 7, stopped by hand after 19 minutes of wall time
     -
     - 1,140
   * - ``klv_formal_input_buffer`` with early picks, k-induction to depth 12
       (``smtbmc yices``), run by hand
     - the induction step fails without lemmas, so it is no proof
     -
     - 10

With all four partners sending, the cover task reached the tracked packet's
tail at the pins at step 14 as well, and we stopped it by hand in step 14
after 4.5 minutes of wall time, before it reached the ordered second
packet. The file's cover task therefore runs on ports 0 and 3.
