Kelvin-RTR implementation
=========================

Layout and gate-level checks
----------------------------

``make pnr`` takes one unit of the reduced build through the stock OpenROAD
flow on ASAP7, from ``syn/pnr/config.mk`` and the constraints in
``syn/pnr/klv_layout.sdc``. The flow's synthesis of the whole reduced router
gave 231,607 cells, 42,047 of them flops, with the input port before its
column queues, which is far past the 30,000 or so cells that route in an hour
on our 24 GB machines. The router with the column-queue input port has not
been counted again. Most of that
is the 137-bit flit path. The row and column buffers stay in flops at four
flits, and every pipeline register and crossbar leg carries a whole flit.
``FLIT_W`` cannot go below the 128-bit header, and one tile is still a quarter
of the router. We therefore lay the router out unit by unit. The unit laid out
today is the input port (``klv_input_port``), because it holds the input
buffer macros. The switch slice, the output slice and the register block have
no layout run yet.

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
   * - ``klv_router``, layout build, input port before its column queues
     - gate-level checks
     - 231,607
     - 42,047
     - 12
   * - ``klv_input_port``, layout build
     - ``make pnr``
     - 17,172
     - 2,510
     - 3

Cell counts are those of the flow's synthesis step (``synth_stat.txt``).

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

Configuration, table writes and counters get 1,333 ps at the tile's ports in
``syn/klv.sdc``, but every unit takes them from the tile's own register
(``klv_tile_config``), so at a unit's ports they get the unit budget. The
flow buffers the reset tree, so reset recovery and removal are timed here.
Only ``rst_n`` itself, which asserts asynchronously, and the static inputs
``port_id``, ``tile_row`` and ``tile_col`` are false paths.

Flow settings
~~~~~~~~~~~~~

The flow runs with the slow corner (``WC``) for optimization and both corners
(``WC`` and ``BC``) for timing, the macros from the platform's LEF and
Liberty files, 40 % core utilization and a placement density of 0.6. Setup
repair is limited to the worst tenth of the failing endpoints
(``TNS_END_PERCENT = 10``). While the row-bus arbiter misses by hundreds of
picoseconds, a full repair kept the clock-tree step busy for a quarter of an
hour and moved the worst slack by about 25 ps. The limit changes nothing once
the design meets timing.

``make pnr`` starts from a clean flow folder and takes more than an hour on
a shared machine, so it runs outside CI.

What make pnr checks
~~~~~~~~~~~~~~~~~~~~

At the end of the flow's final report, ``syn/pnr/signoff.tcl`` writes the
worst setup and hold slack at each corner (``WC`` and ``BC``) and every
signal net with two or more pins and no wire to ``6_klv_signoff.rpt``.
``scripts/pnr_report.py`` then reads that report, the detailed router's
``5_route_drc.rpt`` and the flow's ``6_finish.rpt``. It fails on an unrouted
net, a router DRC violation, negative setup or hold slack at either corner,
a missing report, a line it cannot parse, or a worst slack in
``6_finish.rpt`` that disagrees with the per-corner figures.

Results
~~~~~~~

No ``make pnr`` run has completed on the column-queue input port, so
``make pnr`` has no pass on this tree. The latest run was started by
``make pnr``, stopped in the clock-tree step, and resumed from the placed
design with the flow's own make, first with the setup repair limited as
above and then with setup repair turned off (``SETUP_SLACK_MARGIN=-700`` on
the command line), because the setup misses below are in the RTL and the
repair only used up time. It reached global routing before it was stopped, so
there are no routed, DRC or signoff figures for it. The figures below come
from the flow's reports of that run. Setup is at the slow corner and hold at
both corners.

.. list-table::
   :header-rows: 1

   * - point in the flow
     - worst setup slack (ps)
     - setup violations
     - worst hold slack (ps)
   * - after synthesis, ideal clock, no wires (OpenSTA on ``1_synth.odb``)
     - -787
     - 596
     - not timed
   * - after detailed placement (``3_detailed_place.rpt``)
     - -837
     - not reported
     - not timed
   * - clock tree built, 2,714 hold buffers (+6.9 % area), no setup repair
       (``4_cts_final.rpt``)
     - -681
     - 581
     - 0.00, no violation

The clock-tree step's setup repair, full in the first attempt and limited
in the second, reached -548 ps at best in both before they were stopped; that design was not kept. After the clock
tree the worst flop-to-flop path meets setup by 32 ps, so every setup
violation starts at an input port.

The worst setup paths start at the row-buffer blocked bits
(``rowbuf_input_blocked``, which get the 1,333 ps array budget) and at the
class weights in ``cfg_global``, and run through the row-bus arbiter's flit
pick into the input buffer's pop slot and list-tail update, about 40 gates.
The blocked bits reach that logic without a landing flop, against the
architecture's rule for signals that cross the tile array, so the flow cannot
close these paths. A version of the arbiter that lands the blocked bits and
the class weights in flops first, and keeps each slot's successor tail beside
its link, has no setup violation after synthesis in the same check (worst
flop-to-flop slack +329 ps). It has not been laid out.

Before the hold repair, 1,028 endpoints missed hold by up to 216 ps. The
misses are on inputs that go straight into flops, such as the
configuration registers of the input front and the route unit. They come
from the 50 ps minimum input delay against a clock tree of four buffer levels
at the capturing flop. The launching flop in the neighbouring unit sits
behind a similar tree, so these buffers are partly pessimism of the
constraints, which have been left as they are.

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
that at the end every input has granted back exactly its ``ALLOTMENT``. The X check of
``gate_reset_x`` stays on throughout.

``make gate-rtl`` passes on this tree: 26 of 26 packets in 324 cycles, with
a 32-flit input buffer. ``make gate`` and ``make gate-x`` have not been run
on this tree, because the flow's synthesis of the reduced router was
stopped unfinished, still in technology mapping after 40 minutes on a
heavily loaded machine.
