Verification
============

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
but ``make mutants-top`` was not run on this tree.
