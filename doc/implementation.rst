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

Only data pins are timed. The reset is unbuffered before placement, so its
recovery, from ``rst_n`` and in the top from the reset synchronizer, is left
to the layout run.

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

Results
~~~~~~~

No ``make synth`` has completed on the present RTL yet. The run started on
it (the tree of this document before the split ABC runs, with the tile's
configuration register and whole-path escalation) had its register block
and top netlists written and was mapping the tile's subswitch allocator
when this was written. In that run ABC took about a minute on each column
buffer and two minutes on the crossbar, and was still on the subswitch
allocator after 42 minutes (21 minutes of CPU). Its register block
netlist, timed with ``syn/sta.tcl``, gives exactly the figures of the table
below.

The table is the one ``make synth`` printed in its last complete run, on the
RTL before whole-path escalation and the tile's configuration register
(``klv_tile_config``). It took 76 minutes on a machine loaded by
simulations, 46 of them in ABC and about 35 of those on the subswitch
allocator.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - macros
     - worst slack (ps)
     - flop-to-flop slack (ps)
   * - ``klv_tile`` (whole tile)
     - 556,599
     - 93,239
     - 218
     - -2001.8
     - -862.0
   * - ``klv_input_port``
     - 147,924
     - 27,164
     - 26
     - -1451.8
     - -841.9
   * - ``klv_input_front``
     - 14,392
     - 2,163
     - 0
     - 237.6
     - 563.3
   * - ``klv_route_unit``
     - 16,909
     - 4,757
     - 8
     - -154.1
     - 32.3
   * - ``klv_input_buffer``
     - 83,977
     - 16,176
     - 18
     - 402.9
     - 1075.7
   * - ``klv_rowbus_arbiter``
     - 13,731
     - 1,828
     - 0
     - -1080.1
     - 440.7
   * - ``klv_tile_switch``
     - 288,520
     - 42,176
     - 96
     - -1972.6
     - -862.0
   * - ``klv_subswitch_alloc``
     - 117,971
     - 13,007
     - 0
     - -1857.1
     - -247.9
   * - ``klv_crossbar``
     - 65,791
     - 7,860
     - 0
     - 702.5
     - 1753.9
   * - ``klv_vc_buffer`` (row buffer)
     - 10,972
     - 2,305
     - 12
     - 778.3
     - 1317.4
   * - ``klv_tile_output``
     - 102,602
     - 21,386
     - 96
     - -1503.3
     - -527.8
   * - ``klv_output_alloc``
     - 21,364
     - 2,693
     - 0
     - -1230.1
     - 464.3
   * - ``klv_output_port``
     - 11,452
     - 1,357
     - 0
     - 706.9
     - 1663.6
   * - ``klv_vc_buffer`` (column buffer)
     - 6,531
     - 1,810
     - 12
     - 789.1
     - 1322.6
   * - ``klv_regs``
     - 92,602
     - 12,213
     - 0
     - 582.9
     - 1273.0

The worst slack covers every path, including those that start or end at a
port with the budgets above, and the flop-to-flop slack leaves the ports
out. Most worst paths of that run started at ``cfg_global``, which then came
straight from the array with its wire budget. The tile now takes it on a
register of its own first, which has not been through a complete run.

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
