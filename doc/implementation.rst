Kelvin-RTR implementation
=========================

Synthesis and timing
--------------------

``make synth`` synthesizes the RTL with Yosys (``read_slang``) to the ASAP7
cells of OpenROAD-flow-scripts at the slow corner (SS, RVT) and times the
netlists with OpenSTA before placement. The library setup is in
``syn/config.tcl``, the Yosys steps in ``syn/synth.tcl``, the timing in
``syn/sta.tcl`` and the constraints in ``syn/klv.sdc``, which gives the
reason for every delay and exception. The clock is 2,222 ps (450 MHz) with
50 ps of setup uncertainty, and the port budgets are these:

.. list-table::
   :header-rows: 1

   * - ports
     - input and output delay (ps)
     - why
   * - between units inside a tile
     - 555
     - a quarter of the cycle on each side, and the tile run times the
       whole path across both units
   * - link and APB pins
     - 740
     - the partner registers both ends, and a third is left for the pad and
       the package
   * - across the tile array (row buses, column channels, their credits and
       blocked bits, configuration, counters)
     - 1,333
     - registered at both ends, so the wire gets 60 % of the cycle

The worst slack, the flop-to-flop slack and the ten worst paths that
``make synth`` prints are those of the data paths. The reset pins get two
figures of their own, described next.

A tile is about 557,000 cells, and the flattened router would be over 35
million, which does not fit the machine. We therefore synthesize three
blocks. The tile is synthesized whole, with each unit kept as its own module
so that every unit gets its own figures. The register block is synthesized
alone. The top is synthesized with the 64 tiles and the register block as
blackboxes and timed against timing models written from their netlists. A
unit placed several times (the VC buffer as row and as column buffer) is
timed once per place.

Split ABC runs
~~~~~~~~~~~~~~

ABC maps the gates of each module of a block on its own, and in the tile
slang gives every instance its own module, so the eight row buffers, the
eight column buffers and every other unit are mapped one after another in a
single process. ``scripts/synth.sh`` splits each block into three stages of
``syn/synth.tcl``, chosen by ``KLV_SYN_STAGE``:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - ``prepare``
     - reads the RTL, runs generic synthesis and maps the flops, then
       writes every module to a part of its own under
       ``<block>.parts/``, with an interface-only copy of all modules
   * - ``map``
     - maps the gates of one part (``KLV_SYN_PART``) with ABC
   * - ``finish``
     - joins the mapped parts and writes the netlist and the cell
       statistics
   * - ``whole`` (default)
     - every step in one process, as for a unit alone

The script prepares the three blocks side by side, then runs the map jobs of
all of them, largest part first, ``SYNTH_JOBS`` at a time (3 unless set),
and finishes the blocks. Each map job takes a few hundred MB, less than the
whole tile's process. Every ABC run sees the same module, script, libraries
and delay target as in one process, so the netlist is the same. On the top
(``klv_router`` with the tiles and the register block as blackboxes, nine
modules) the split run wrote a netlist byte for byte equal to the one of the
single process. The same held for the register block, run through
``scripts/synth.sh`` restricted to that block and compared with the
register block netlist of a single-process ``make synth`` of the same RTL.

Every mapped part is also kept in a cache (``$(BUILD)/synth.cache``, or
``SYNTH_CACHE``) under a SHA-256 digest of what its map job reads: the
part, the interfaces of its block, ``syn/synth.tcl``, ``syn/config.tcl``,
the ABC script, the Liberty files and the Yosys version. A later run with an
unchanged module copies the part from there instead of running ABC, which
helps most after a change to the timing scripts or to one unit. Yosys
numbers its internal names across the whole block, so a change in one
module can still give the modules prepared after it new digests. The file
``map.log`` in the output folder says for each part whether it was mapped or
copied. Run twice on the register block, the second run copied its one
part and wrote the same netlist in 78 s instead of 213 s.

The split cannot shorten the longest single module. The subswitch allocator
is one module and took about 35 of the 46 minutes of ABC in the last
complete run, so a tile run still takes at least its prepare stage plus the
allocator's ABC run.

Where the time goes
~~~~~~~~~~~~~~~~~~~

A complete ``make synth`` of commit db459a6 (the RTL of commit 6ba30e8
without the ``VTIME_SCALE`` register) took 81 minutes on a machine with a
load of about 15 on eight cores. The times below come from the files that
each stage wrote.

.. list-table::
   :header-rows: 1

   * - stage
     - wall time
   * - ``prepare`` of the three blocks, side by side
     - 6 min
   * - ``map`` of the subswitch allocator (one ABC run)
     - 62 min
   * - ``map`` of the input buffer, beside it
     - 32 min
   * - ``map`` of every other part, beside them
     - within the allocator's run
   * - ``finish`` of the three blocks
     - 1 min
   * - timing of the tile's places and the register block
     - 7 min
   * - timing of the top against the block models
     - 5 min

The allocator's ABC run is three quarters of the whole. We tried timing
each tile place in an OpenSTA process of its own, three at a time, on the
netlists of that run and at the same time as its own timing stage. It took
7 min 50 s against 7 min 2 s for the single process. The tile's own place,
with the timing model written from it, takes most of that stage by itself,
and the change was not kept. A
shorter run needs a faster map of the allocator, which changes the netlist
unless it comes from a smaller allocator.

A unit alone
~~~~~~~~~~~~

A unit can be synthesized and timed alone with the same scripts, in one
process, shown here for the route unit:

.. code-block:: sh

   mkdir -p build/synth_unit
   KLV_SYN_TOP=klv_route_unit KLV_SYN_OUT=build/synth_unit \
     yosys -q -l build/synth_unit/klv_route_unit.log -c syn/synth.tcl
   KLV_STA_NETLIST=build/synth_unit/klv_route_unit.v KLV_STA_BLOCKS=klv_route_unit \
     KLV_STA_REPORTS=build/synth_unit sta -no_splash -exit syn/sta.tcl

Most units take a few minutes, and the subswitch allocator much longer. A
unit with units inside it (the input port, the switch and output slices) is
flattened whole when it is the top, so its figures differ from those of its
place in the tile.

We ran the three adaptive-routing units this way on this tree. The adaptive
unit and the congestion estimator are not tile units, so ``make synth``
times them only inside the input port and the output slice.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - worst slack (ps)
     - flop-to-flop slack (ps)
   * - ``klv_route_unit``, dead mask and estimates used from the pins
     - 16,764
     - -150.1
     - 36.1
   * - ``klv_route_unit``, dead mask and estimates registered with the head
     - 18,332
     - 141.2
     - 141.2
   * - ``klv_route_unit``, routing registers delayed to the cycle of each
       head's stage 3
     - 18,745
     - 60.1
     - 60.1
   * - ``klv_adaptive_unit``
     - 2,915
     - 84.8
     - 1,892.2
   * - ``klv_congestion_est``
     - 3,309
     - 783.9
     - 1,259.1

The route unit missed on its ``cong_estimate`` and ``port_dead`` pins,
which get the unit budget of 555 ps and then run through the least-loaded
tree over 64 ports and the role, level and drop checks behind it. The unit
now registers both with the head, which costs no cycle on the head path.
With it the full-size testbench (``make tb``, single lines through
``scripts/run_tests.sh``) passed ``latency`` and ``adaptive_latency`` at 13
cycles, ``adaptive_staleness`` at 8 cycles and ``routing``, and the lines
that depend on the dead mask or the estimates passed as well
(``dr6_flows_stay``, ``link_cut_ordered``, ``link_death_counts``,
``adaptive_target`` at a ratio of 36.0, ``adaptive_progressive``,
``dr5_estimate_rises``, ``dr6_adaptive``, ``adaptive_random``,
``drain_adaptive`` and ``dr14_dead_in_column``). The whole full-size list
(``dv/tests/cases/regression.list`` through ``scripts/run_tests.sh``, as
``make regress`` runs it) then gave 63 passes and no failure, with the two
lines of ``known_failures.list`` failing as listed.
Its worst path then starts at the group table macro and ends in the result
register. That flop-to-flop margin is not robust. Two rewrites of stage 3
that a random comparison against this version (one million cycles, no
difference) showed to be equivalent gave +16.7 ps (the role, level and drop
checks worked out per role of the pick) and -8.0 ps (the leaf window as a
rotated mask), and in the ``make synth`` run of commit db459a6 the route
unit's place in the tile gave -53.3 ps flop to flop. Neither rewrite was
kept. A safe margin needs the least-loaded pick split over two stages, as
the architecture asks for selections over 64 sources, and that costs the
route result a cycle, which the input front must then wait for.

The copy of ``PORT_VALID`` and ``PORT_ROLE`` that stage 3 now reads one
cycle later adds 192 flops per input and is off the worst path, which still
runs from the group table macro through the candidate pick. The unit run
gave +60.1 ps with it. The same run with only the LFSR seed constant
changed gave +96.8 ps, and the tree before the change gave +141.2 ps and,
with that seed change, -23.7 ps, so ABC moves this unit's slack by about
170 ps from run to run. In the ``make synth`` run of commit b7bf02b, before
the change, the route unit's place in the tile gave -64.7 ps, and in the
run of commit def9d41, after it, +39.0 ps.

The adaptive unit's worst path runs from ``cfg_global`` through
the UGAL compare into ``write_take_q``, and the estimator's from
``filter_shift`` into the filter register, so neither needs a change.

ABC script trial
~~~~~~~~~~~~~~~~

A cheaper ABC script is taken only where it gives the same or better timing.
We tried it on the subswitch allocator alone, from one ``prepare`` of the
unit, with each ``map`` run by itself on a machine shared with simulations:

.. list-table::
   :header-rows: 1

   * - ABC script
     - map wall time
     - cells
     - worst slack (ps)
     - flop-to-flop slack (ps)
   * - platform ``abc_speed.script`` (five rounds of ``&syn2``, ``&if -g``,
       ``&synch2``, ``&nf`` after the first mapping)
     - stopped unfinished
     - not measured
     - not measured
     - not measured
   * - first mapping only (``&dch``, ``&nf``, then buffering and sizing)
     - 16 min 39 s
     - 110,214
     - -919.2
     - -51.8

The prepare stage of the unit took 153 s. The platform script's run started
after the first one, on a machine with a load of about 30 on six cores, and
was stopped after 7.5 minutes (4.5 minutes of CPU) because it could not
finish in the time left. Without its figures on the same input we
cannot show that the first mapping alone keeps the timing, so ``make
synth`` keeps the platform script. In the last complete run the platform
script spent about 35 minutes on this unit, on older RTL, so the first
mapping alone is at best about half of its time.

Reset release
~~~~~~~~~~~~~

The raw ``rst_n`` pin of the router feeds one two-flop synchronizer
(``u_reset_sync`` in ``klv_router``), and its output is the asynchronous
reset of every flop in the 64 tiles, the register block and the top. The
release happens on a clock edge, so every reset pin has a recovery and a
removal check against the clock. A miss in either can let one flop leave
reset a cycle earlier or later than its neighbours. That matters here,
because several flops see D differ from their reset value in the first
cycle (``ready_q`` of every port, and the stamp counters of the tiles, which
must count the same cycles).

``make synth`` times both checks in every block. Before placement the reset
net has no buffers, and a single pin driving the 40,668 reset pins of a
tile would give a delay that means nothing. We therefore time the reset net
as an ideal network, with zero delay and zero slew like the ideal clock,
and give its latency as a budget:

.. list-table::
   :header-rows: 1

   * - part of the reset path
     - budget (ps)
     - reason
   * - synchronizer to a block's ``rst_n`` port
     - 1,333
     - the same as the other wires across the array
   * - buffer tree inside the block
     - 700
     - after global route in the layout of the input port, the flow's reset
       tree reached the farthest of its 1,329 reset pins 574 ps after the
       port at the slow corner, and a tile has about 31 times as many, two
       or three more levels of buffers
   * - earliest release at a reset pin
     - 50
     - the synchronizer's fastest clock-to-output, with no tree at all

In a block (a tile unit, the tile or the register block) ``rst_n`` has no
driving cell and an input delay of 2,033 ps at most and 50 ps at least, so
every reset pin sees the release at those times. In the top, the
synchronizer's output net is loaded with one buffer input (the root of the
tree) and every pin on it gets 2,033 ps of wire delay at most. The pins on
it are the reset pins of the top's own flops and the ``rst_n`` pins of the
tile and register-block models, which carry their flops' recovery and
removal margins as setup and hold checks. The top's figures thus include the
synchronizer's own clock-to-output on top of the budget, so they are the
stricter ones. The path from the synchronizer's first flop to its second is
an ordinary data path.

Of the reset, only the raw ``rst_n`` of the top is a false path. It asserts
asynchronously, its release reaches the synchronizer's two flops at any
time by design, and its only other load is the gate that clears the
synchronizer's output, whose other input is still low when ``rst_n`` rises.

``syn/sta.tcl`` writes the worst recovery slack (the maximum-delay checks
of the reset pins) and the worst removal slack (the minimum-delay checks) of
every block to ``summary.txt`` and the paths to ``<block>.reset.rpt``. In
the top the ``rst_n`` pins of the models form a path group of their own
(``model_reset``), so that they count as reset pins and not as data paths.
``scripts/synth.sh`` prints both figures beside the others and fails when a
block has none. These figures check the budget, not a reset tree. The real
tree is timed only in the layout run, and only for the input port.

We timed the netlists of a complete ``make synth`` of this tree's RTL with
the present ``syn/sta.tcl`` and ``syn/klv.sdc``, running the timing step of
``scripts/synth.sh`` (its ``time_netlist`` calls) by hand. ``make synth``
has not been run end to end with these scripts. The data-path figures of
every block came out the same as with the old constraints.

.. list-table::
   :header-rows: 1

   * - block
     - worst recovery slack (ps)
     - worst removal slack (ps)
   * - ``klv_tile``, and every unit in its place
     - 151.5
     - 7.2
   * - ``klv_regs``
     - 151.5
     - 7.2
   * - ``klv_router`` (top), its own flops
     - 27.3
     - 78.1
   * - ``klv_router`` (top), ``rst_n`` pins of the tile and register-block
       models
     - 30.4
     - 74.3

Inside a block every reset pin sees the same ideal release, so the figures
depend only on the budget and the flop's own margins. The worst pins are
the ``SETN`` pins of flops that reset to one. Units without such flops give
154.8 and 21.8. The top has about 120 ps less recovery slack, which is the
synchronizer's clock-to-output and the gate behind it.

Results
~~~~~~~

The last ``make synth`` that ran to its end, top included, was on the tree
just before this one (commit 7d350f9, 22 December 2026). This tree differs
from it in the input port (the input-side pipelining described below) and in the switch slice (the lift of a row-buffer front by
an escalated head behind it), and neither has been through ``make synth``
in this form. The run took just under two hours beside six engineers' work
on the machine.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - macros
     - worst slack (ps)
     - flop-to-flop slack (ps)
   * - ``klv_tile`` (whole tile)
     - 715,327
     - 110,075
     - 218
     - -2,533.6
     - -2,533.6
   * - ``klv_input_port``
     - 165,684
     - 28,942
     - 26
     - -2,923.4
     - -2,533.6
   * - ``klv_input_front``
     - 14,412
     - 2,169
     - 0
     - 127.1
     - 601.8
   * - ``klv_route_unit``
     - 16,912
     - 4,768
     - 8
     - -208.6
     - -14.8
   * - ``klv_input_buffer``
     - 62,101
     - 12,906
     - 18
     - -248.3
     - 614.3
   * - ``klv_rowbus_arbiter``
     - 57,419
     - 7,263
     - 0
     - -1,873.6
     - -218.8
   * - ``klv_tile_switch``
     - 385,414
     - 52,651
     - 96
     - -563.0
     - -563.0
   * - ``klv_subswitch_alloc``
     - 139,481
     - 15,282
     - 0
     - -756.2
     - 79.2
   * - ``klv_crossbar``
     - 67,959
     - 8,133
     - 0
     - 702.5
     - 1,752.9
   * - ``klv_vc_buffer`` (row buffer)
     - 19,476
     - 3,234
     - 12
     - 727.8
     - 1,227.7
   * - ``klv_tile_output``
     - 145,076
     - 25,728
     - 96
     - -123.7
     - -46.6
   * - ``klv_output_alloc``
     - 35,898
     - 4,451
     - 0
     - 13.6
     - 323.8
   * - ``klv_output_port``
     - 10,295
     - 1,101
     - 0
     - 748.6
     - 1,673.9
   * - ``klv_vc_buffer`` (column buffer)
     - 10,235
     - 2,157
     - 12
     - 707.9
     - 1,368.4
   * - ``klv_regs``
     - 92,602
     - 12,213
     - 0
     - 582.9
     - 1,273.0
   * - ``klv_router`` (top, 64 tile and register-block models)
     - 19,792
     - 7,041,883
     - 0
     - -1,280.0
     - -1,280.0

The worst slack covers every path, including those that start or end at a
port with the budgets of ``syn/klv.sdc``, and the flop-to-flop slack leaves
the ports out. The whole tile misses by 2,533.6 ps, all of it in the input
port: from the input front's write control through the bypass decision and
the row-bus arbiter's pick over the 64 (column, VC) pairs into the input
buffer's list tails, heads, links and read mark. The worst port path of the
row-bus arbiter starts at the class weights. The top misses by 1,280.0 ps on
the row-buffer blocked bits from a tile's ``rowbuf_blocked`` output to the
input port that reads them unregistered. The input-side pipelining of this
tree lands those bits in a flop.

Paths that still miss
~~~~~~~~~~~~~~~~~~~~~

The tile misses 450 MHz. These are the misses we know of, each with the run
it comes from:

.. list-table::
   :header-rows: 1

   * - slack (ps)
     - path
     - from
   * - -862.0
     - switch slice entry register (``entry_meta_s6_q``) through the row
       buffer's same-cycle front, the subswitch allocator's grant and the
       read into the row buffer's free list (``free_q``); the same cone
       reaches the row buffer RAM write enable at -823.6
     - last complete run
   * - -841.9
     - input front write (``write_control_q``) through the bypass and the
       row-bus pick into the input buffer's free list, and its read address
       at -650.5, one gate driving 18 RAM macros
     - last complete run
   * - -51.8
     - inside the subswitch allocator, from a head's escalation flop
       through the lift of the column VC owner (an OR over all 64 fronts),
       both arbiters and the grant into the column-buffer occupancy count
     - unit alone, present RTL, first ABC mapping only
   * - -919.2
     - subswitch allocator front inputs (``front_out_vc``, ``front_row``)
       to ``read_valid`` with the unit budget of 555 ps on the input
     - unit alone, present RTL, first ABC mapping only

The fixes follow the pipelining rules of the architecture and belong to
the switch and input slices. They are a free list that takes a slot back a
cycle after the read, a RAM address and write enable from a register per
group of macros, and a registered copy of the column VC lift. None of them
is in this tree.


Input-side pipelining
~~~~~~~~~~~~~~~~~~~~~

The input port of this tree lands the row-buffer credits and blocked bits
in flops, reads the input buffer through an address register per group of
six macros, takes the row-bus class weights from a register and the
row-bus escalation from ``klv_escalation_check``. The address register and
the landed blocked bit each cost a restarting DR-2 follower a cycle, and the
early read of a waiting open packet's front takes one of them back, so the
follower takes at most the 34 cycles that the interface specification
allows. An earlier version also held that front ready in the read data or
the row-bus register to take the second cycle back. It is gone, because it
did not make the input port time and added about 19,000 cells.

We synthesized ``klv_input_port`` alone to compare the two, each with
``yosys -c syn/synth.tcl`` (``KLV_SYN_TOP=klv_input_port``, stage
``whole``, the platform ABC script) and then ``sta syn/sta.tcl``. The
input port is flattened in this run, so the figures are for the whole
port:

.. list-table::
   :header-rows: 1

   * - input port
     - cells
     - area (um2)
     - worst slack (ps)
     - failing endpoints
   * - with the ready picks (commit 6ba30e8)
     - 204,627
     - 32,719.2
     - -865.4
     - 5,618
   * - without them, early reads kept (this tree)
     - 185,745
     - 31,095.4
     - -915.1
     - 5,619

In both the worst path is the row-bus pick. It starts at the list valid
bits or the pair locks, runs through the credit rule and the priority
arbiter over the 64 pairs into the pick's list, and ends in the input
buffer's list heads, front tail bits, links and read mark, about 3,000 ps
against the 2,222 ps clock. The difference between the two runs is within
what ABC varies from run to run. The early reads do not time either. The
early list search from the lock and list flops misses by 199.8 ps into
``early_list_q``, and the early valid bit, which waits for the pair
arbiter's grant, by 769.4 ps. Fixing the pick path needs the pick and grant
split over two cycles by the architecture's rule, with the list state of
the cycle's grant masked in the next pick and a second front tail bit per
list so that one pair still streams at one flit per cycle. That is not in
this tree.

A ``make synth`` of the whole tile on 21 December 2026, on the pipelining
without the ready picks (the switch and output slices as in commit
7d350f9), gave:

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst slack (ps)
     - flop to flop (ps)
   * - ``klv_tile`` (whole tile)
     - 734,538
     - -1,071.2
     - -1,071.2
   * - ``klv_input_port``
     - 185,456
     - -1,071.2
     - -1,071.2
   * - ``klv_input_buffer``
     - 72,491
     - 9.4
     - 1,044.0
   * - ``klv_rowbus_arbiter``
     - 67,163
     - -905.4
     - -24.7
   * - ``klv_input_front``
     - 14,412
     - 127.1
     - 601.8
   * - ``klv_route_unit``
     - 16,893
     - -144.7
     - 19.9

Its worst path runs from the input front's write control through the
bypass decision and the row-bus arbiter into the input buffer's list heads
and the arbiter's error-tail state. Its layout is described under the
layout results below.


Layout and gate-level checks
----------------------------

``make pnr`` takes one unit of the reduced build through the stock OpenROAD
flow on ASAP7, from ``syn/pnr/config.mk`` and the constraints in
``syn/pnr/klv_layout.sdc``. The flow's synthesis of the whole reduced router
gives 213,106 cells, 37,495 of them flops, which is far past the 30,000 or so
cells that route in an hour on our 24 GB machines. Most of that is the
137-bit flit path. The row and column buffers stay in flops at four flits,
and every pipeline register and crossbar leg carries a whole flit.
``FLIT_W`` cannot go below the 128-bit header, and one tile is still a
quarter of the router. We therefore lay the router out unit by unit. The unit
laid out today is the input port (``klv_input_port``), because it holds the
input buffer macros and the row-bus arbiter, the deepest logic of the tile.
The switch slice, the output slice and the register block have no layout run
yet.

The layout build is the reduced build with ``KLV_LAYOUT`` defined as well.
``KLV_LAYOUT`` only deepens the input buffer from 4 to 32 flits, so that its
32 x 137-bit array passes the RAM wrapper's 4,096-bit threshold and is built
from three ``fakeregfile_32x46`` macros. Register values that follow
``IBUF_DEPTH`` (``PARAMS``, and the reset values of ``ALLOTMENT`` and
``DS_ALLOTMENT``) follow it, so an input grants 16 credits per VC instead of
2. In the reduced build the input port keeps 16 column queues (two columns,
two VCs and four classes), against 256 at full size. ``make lint`` checks
this build too (``lint-layout``).

.. list-table::
   :header-rows: 1

   * - design
     - used for
     - cells
     - flops
     - macros
   * - ``klv_router``, layout build
     - ``make gate``, ``make gate-x``
     - 213,106
     - 37,495
     - 12
   * - ``klv_input_port``, layout build
     - ``make pnr``
     - 17,172
     - 2,510
     - 3

Cell counts are those of the flow's synthesis step (``synth_stat.txt``) on
this tree. With the input-side pipelining the input port had 18,295 cells
and 2,614 flops.

Constraints
~~~~~~~~~~~

The layout constraints follow ``syn/klv.sdc``: a 2,222 ps clock with 50 ps of
setup uncertainty, plus 10 ps of hold uncertainty, and the same maximum delay
for each group of ports. Every input also gets a minimum delay of 50 ps, the
fastest clock-to-output of the flop that launches it, and every output a
minimum delay of -20 ps, the hold time of the capturing flop plus the skew to
it.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay (ps)
     - minimum delay (ps)
   * - between units inside a tile, including configuration, table writes and
       counters
     - 555
     - 50 in, -20 out
   * - link and APB pins (``rx_*``, ``tx_*``, ``ready``, ``partner_ready``,
       ``apb_*``, ``irq``)
     - 740
     - 50 in, -20 out
   * - row buses and column channels (``*rowbus_*``, ``*rowbuf_*``,
       ``*colch_*``, ``*colbuf_*``)
     - 1,333
     - 50 in, -20 out
   * - ``rst_n``, the reset synchronizer's output
     - 1,333
     - 50

Configuration, table writes and counters get 1,333 ps at the tile's ports in
``syn/klv.sdc``, but every unit takes them from the tile's own register
(``klv_tile_config``), so at a unit's ports they get the unit budget.

The unit's ``rst_n`` is the output of the reset synchronizer in the top,
so it gets the array budget like the other wires across the array. The
flow buffers the net from the port like any other high-fanout net, and the
recovery and removal checks of the unit's flops are timed on that tree.
The 700 ps tree budget of ``make synth`` is not added here. The static
inputs ``port_id``, ``tile_row`` and ``tile_col`` are the only false paths
of the unit. When the same constraints are read for the whole router
(``make gate``), ``rst_n`` is the raw reset and is a false path there, for
the reason given under "Reset release".

Flow settings
~~~~~~~~~~~~~

The flow runs with the slow corner (``WC``) for optimization and both corners
(``WC`` and ``BC``) for timing, the macros from the platform's LEF and
Liberty files, 40 % core utilization and a placement density of 0.6. Setup
repair is limited to the worst tenth of the failing endpoints
(``TNS_END_PERCENT = 10``), because on the tree with the input-side
pipelining a repair of every failing
endpoint, tried by hand after global route, ended only about 0.5 ps better
(see "Results"). The limit changes nothing once the
design meets timing.

A trial setting goes to the flow on the command line and is never kept in
``config.mk``. ``PNR_FLOW_ARGS`` is passed to the flow's make as it is, and a
separate ``BUILD`` keeps the trial's flow folder apart, for example::

    make pnr BUILD=build-lvt PNR_FLOW_ARGS="ASAP7_USE_VT='RVT LVT'"

``make pnr`` starts from a clean flow folder and takes more than an hour on
a shared machine, so it runs outside CI.

What make pnr checks
~~~~~~~~~~~~~~~~~~~~

At the end of the flow's final report, ``syn/pnr/signoff.tcl`` writes the
worst setup and hold slack at each corner (``WC`` and ``BC``), the worst
recovery and removal slack of the reset pins at each corner, and every
signal net with two or more pins and no wire to ``6_klv_signoff.rpt``. The
setup and hold figures cover every check, recovery and removal included.
``scripts/pnr_report.py`` then reads that report and the detailed router's
``5_route_drc.rpt``, and checks both against the flow's own figures: the
worst setup slack in ``6_finish.rpt``, the worst setup and hold slack in the
final metrics (``6_report.json``) and the router's violation count in its
metrics (``5_2_route.json``). It fails on an unrouted net, a router DRC
violation, negative setup, hold, recovery or removal slack at either
corner, a missing report or metric, a line it cannot parse, a corner with
no timed setup, hold, recovery or removal check, or a figure that disagrees
with the flow's.

No run of this tree has reached the final report yet. We ran
``signoff.tcl`` by hand on the globally routed database of the run below.
It gave the flow's own worst slacks for that stage (-602.9 ps setup at
``WC``, +2.2 ps hold at ``BC``) and counted all 22,228 signal nets as
unrouted, as it should before detailed routing.

The recovery and removal lines came later. The present ``signoff.tcl`` was
run by hand on the clock-tree database of the run under "Reset release in
the layout", and ``scripts/pnr_report.py`` was run on reports written by
hand. It passed a complete set and failed, as it should, on a corner with
no recovery line, on a removal figure of ``none``, on a figure it could not
parse and on a negative removal slack.

Results
~~~~~~~

``make pnr`` has no pass on this tree, because setup misses at the slow
corner by far more than the flow can repair. The run below was started by
``make pnr`` with the settings above and was stopped in detailed routing,
at the start of the router's second optimization pass, to free the
machine. So there are no DRC or signoff figures for this tree. The router
left 5,468 violations after its first pass and 695 after the next one.
Setup is at the slow corner and hold at the fast corner. Every figure
comes from the flow's report or metrics of the stage named, except the flop-to-flop column, which we timed with OpenSTA on the
stage's database with the same parasitics (by hand, outside ``make pnr``).

.. list-table::
   :header-rows: 1

   * - point in the flow
     - worst setup slack (ps)
     - failing setup endpoints
     - worst hold slack (ps)
     - flop-to-flop setup slack (ps)
   * - floorplan, ideal clock, no wires, after the flow's repair
       (``2_floorplan_final.rpt``)
     - -709.1
     - 585
     - -11.7
     - +228.7
   * - detailed placement, ideal clock (``3_detailed_place.rpt``)
     - -835.2
     - 603
     - -9.1
     - +16.8
   * - clock tree built and repaired, 1,778 hold buffers
       (``4_cts_final.rpt``)
     - -544.9
     - 573
     - +0.1
     - +56.1
   * - global route, after the flow's repair (``5_global_route.rpt``)
     - -602.9
     - 582
     - +2.2
     - -18.9

Global routing used 14.6 % of the routing resources with no overflow
(115,377 um of wire).

Every worst path of the run starts at the input ``rowbuf_input_blocked``
and ends in the input buffer's list tails (``buffer_arbiter_list_tail``),
through the row-bus arbiter's flit pick. The port is a row-buffer blocked
bit from across the array, so it is given 1,333 ps of the cycle, and about
1,590 ps of logic follows it on the flow's synthesis netlist. The
architecture registers every port that crosses the array at both ends, and in this tree the input port uses the
blocked bits before any flop. ``cfg_global`` misses by 323.7 ps on the
flow's synthesis netlist, through the same cone. Flop to flop the input
port nearly meets timing. The worst such path after global route runs from
the input front's buffered flit (``front_buffer_flit``) through 42 cells to
the same list tails.

The slack after the clock tree is better than after placement only because
the capturing flops get the clock's insertion delay (224 to 266 ps at the
slow corner) and the input delay has none. Timed with an ideal clock, the
clock-tree stage gives -789.0 ps and the global-route stage -827.5 ps. A
unit that drives these ports would see its own insertion delay as well, so
the ideal-clock figure is the fair one for the input ports.

Attempts
~~~~~~~~

The stock flow cannot recover a miss of this size. At the floorplan, the
flow's repair took the miss from -787.3 ps to -709.1 ps in 1,031 iterations
and stopped. We then tried the one setting that changes the speed of every
cell, a second threshold voltage. With ``ASAP7_USE_VT = RVT LVT`` the flow
mapped 2,776 of 17,165 cells to LVT in synthesis, and its repairs swapped 384
more at the floorplan and 270 at the clock tree. That trial was stopped after the clock tree to free the machine. As a bound
on what cells alone can do, we also timed the flow's synthesis netlist
with every cell swapped to LVT and then to SLVT, ideal clock and no wires,
in OpenSTA by hand.

.. list-table::
   :header-rows: 1

   * - attempt
     - make target or command
     - best worst setup slack (ps)
     - flop to flop (ps)
   * - RVT cells, settings above
     - ``make pnr``
     - -544.9 after the clock tree (-789.0 with an ideal clock)
     - +56.1
   * - RVT and LVT cells
     - ``make pnr PNR_FLOW_ARGS="ASAP7_USE_VT='RVT LVT'"``
     - -179.6 after the clock tree (-408.1 with an ideal clock)
     - +324.7
   * - every cell LVT, synthesis netlist, no wires
     - OpenSTA by hand
     - -374.9
     - not taken
   * - every cell SLVT, synthesis netlist, no wires
     - OpenSTA by hand
     - -155.6
     - not taken

Even all-SLVT cells leave the blocked-bit path short by 155.6 ps before
any wire, so placement density and repair settings cannot close it either,
and we did not spend a layout run on them. The fix is in the RTL, a
landing flop for the blocked bits (and the class weights), as in
the input-side pipelining.

On the tree with the input-side pipelining, which lands those bits in
flops, the same flow reached -6.2 ps after global route with hold met
(-0.3 ps after the clock tree), and a repair of every failing endpoint by
hand took it to -5.7 ps. Its worst paths there were flop to flop, from the
row-bus arbiter's deficit counters and class weights into the same list
state. That run was stopped in detailed routing.

Reset release in the layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the flow on this tree with the present constraints as far as global
route, started by hand with the settings of ``make pnr`` (flow targets
``cts`` and then ``grt``, ``NUM_CORES=2``), and ran ``signoff.tcl`` by hand
on the database of each stage, with placement parasitics after the clock
tree and global-route parasitics after global route. ``make pnr`` itself
was not run. The flow buffered the reset net from the port like any other
high-fanout net and put four hold buffers at its root for removal at the
fast corner.

.. list-table::
   :header-rows: 1

   * - point in the flow
     - recovery WC (ps)
     - recovery BC (ps)
     - removal WC (ps)
     - removal BC (ps)
     - setup WC (ps)
     - hold BC (ps)
   * - clock tree built and repaired (``4_cts.odb``)
     - 576.9
     - 743.8
     - 76.8
     - 4.9
     - -0.3
     - 0.6
   * - global route (``5_1_grt.odb``)
     - 513.2
     - 683.5
     - 110.5
     - 29.7
     - 1.6
     - 0.0

After global route the release reaches the farthest reset pin 574 ps after
the port at the slow corner, through the hold buffers and three levels of
the flow's buffers. Recovery has about 510 ps to spare, 217 ps of which is
the clock's insertion delay at the capturing flop, which the input delay
does not have (the same effect as on the data ports, see "Results").
Removal at the fast corner is the close one, because the reset tree must be
no faster than the clock tree, and the flow's hold repair gives it 29.7 ps.
These runs stop before detailed routing, so there are no recovery or
removal figures with routed parasitics.

Gate level
~~~~~~~~~~

A gate-level test needs the whole router, so it runs on the reduced router
in the layout build, which the flow can synthesize although it cannot route
it. ``make gate`` and ``make gate-x`` run the flow's synthesis step with the
same configuration (``DESIGN_NAME=klv_router``) and simulate its netlist
(``1_2_yosys.v``) in Icarus with the platform's RVT cell models and
``empty.v``, and with our macro models in ``rtl/asap7``. ``make gate-rtl``
runs the same testbench on the RTL in Verilator.

The test is not one of the top-level tests under ``dv/tests``. Those run in
the Verilator testbench, whose packages import ``klv_pkg``, and Icarus does
not support the unpacked array parameters in ``klv_pkg``. In their place
a directed testbench of its own, ``dv/gate/klv_gate_tb.sv``, drives the
router's ports and checks them against the routing rules.

``gate_reset_x`` (``make gate-x``) starts from unknown state and holds reset
for ten cycles with every data input unknown. From the second cycle of reset
to 400 cycles after ``ready`` rises it checks that ``rx_credit``, ``ready``,
``tx_valid``, ``tx_head``, ``tx_tail``, ``tx_poison``, ``tx_vc``,
``apb_pready``, ``apb_pslverr`` and ``irq`` are known on every port.

``gate_routes`` (``make gate``) checks ``ID`` and ``PARAMS``, makes ports 0
and 1 terminal ports and ports 2 and 3 local ports, writes in-group entries 1
and 2 (to ports 2 and 3) and swaps the bank. It then sends 26 packets of 1 to
33 flits from every input: terminal inputs to both terminal ports and to
routers 1 and 2 of the group, and local inputs to the terminal ports. The
expected output of each packet comes from the routing rules of the interface
specification. The testbench checks that every packet leaves once, on its
output and on VC ``mclass``, with its data, head, tail and poison intact, that
flows keep their order, that no flit leaves without a downstream credit, and
that at the end every input has granted back exactly its ``ALLOTMENT``. The X
check of ``gate_reset_x`` stays on throughout. The results below are from
this tree. The netlist is the flow's synthesis of the reduced router before
placement, so it has no hold buffers or clock tree, and the cell models
carry no delays.

.. list-table::
   :header-rows: 1

   * - make target
     - design
     - result
   * - ``make gate-rtl``
     - RTL, layout build
     - pass, 26 of 26 packets in 324 cycles
   * - ``make gate``
     - flow netlist of the reduced router, 226,898 cells (38,039 flops,
       12 macros)
     - pass, 26 of 26 packets in 324 cycles
   * - ``make gate-x``
     - the same netlist, from X
     - pass, every control output known from the second cycle of reset to 400
       cycles after ``ready``

The netlist used to take one cycle more than the RTL (325 cycles). With
``+trace`` the testbench prints the cycle of every APB access and of every
packet's first flit in and tail out, and the two runs agreed up to the last
APB access and then differed by exactly one cycle on every packet. The
cause was the testbench. The link partners are processes on the falling
edge, and the test also set ``traffic_on`` on a falling edge, so whether the
first flits went out on that edge or one cycle later depended on the order
in which the simulator ran the processes. Verilator ran the test first and
Icarus ran the partners first. The test now starts the traffic and polls
for its end on the rising edge, and both runs give the same trace. The RTL
gives 324 cycles with every initial value zero, every value one and random
initial values.
