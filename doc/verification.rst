Verification
============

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
     - passed; 1,921 packets, 86 error tails, 21 marked tails
   * - ``crowded``
     - full load on three columns, half the packets 33 flits, column 0
       draining at 3% and column 1 at 20%, VC 0 allowed the whole buffer
     - passed; the buffer reached all 256 slots and the row buffers all
       eight shared slots
   * - ``escalating``
     - 95% load, uneven drain rates, an age threshold of 64 cycles
     - passed; 2,622 packets, 99 error tails, 35 marked tails

The three seeds take about 30 s of CPU to build and 17 s to run. The flush
input (``fault_input_flush``) is held low, so a flush is covered only by the
top-level port reset tests. The row-bus stamp is not checked here.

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
