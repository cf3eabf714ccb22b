Kelvin-RTR microarchitecture
============================

Kelvin-RTR is an 8 x 8 array of tiles on one 450 MHz clock. Tile ``(r, c)``
holds port ``p = 8r + c``, both its input half and its output half. A packet
from input ``i`` (row ``ri``, column ``ci``) to output ``o`` (row ``ro``,
column ``co``) takes this path:

#. the input buffer of ``i``,
#. the row bus of ``i``, one of eight in row ``ri``, which reaches every tile of the row,
#. row buffer ``ci`` in tile ``(ri, co)``,
#. the subswitch of tile ``(ri, co)``, to its column output ``ro``,
#. the column channel down column ``co``,
#. column buffer ``ri`` in tile ``(ro, co)``,
#. the output allocator and output port ``o``.

The row buffers give every input its own landing space in every tile of its
row, and the column buffers give every row its own landing space at every
output, so the crossbar behaves like a buffered crossbar. A packet waiting
for a busy output never blocks an input's traffic to other columns beyond
the 16 flits of one row buffer.

Every size is a parameter of ``klv_pkg``. Defining ``KLV_SMALL`` builds the
same RTL with 2 x 2 tiles, two VCs, four-flit buffers and 128-bit flits, for
formal proofs and layout.

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``klv_router``
     - top: 64 tiles, row buses, column channels, reset synchronizer,
       register block, ``ready``
   * - ``klv_tile``
     - one tile: input port, switch slice, output slice
   * - ``klv_input_port``
     - wrapper of the input front, route unit, input buffer and row-bus
       arbiter
   * - ``klv_input_front``
     - link register, framing and length checks, input timeout, counter
       events, route result joined to the head
   * - ``klv_input_front_credit``
     - credit grants from the committed count per VC, allotment and
       reservation
   * - ``klv_route_unit``
     - double-banked group and in-group tables, routing function, level rule,
       least loaded parallel link, pre-drawn intermediate group
   * - ``klv_adaptive_unit``
     - UGAL decision as a head is enqueued, route and header rewrite of the
       flits that go non-minimal, non-minimal packet event
   * - ``klv_ugal_decide``
     - the UGAL compare of one head
   * - ``klv_input_buffer``
     - 256-flit 1R1W buffer with 256 linked lists (VC x service class x
       destination column) and a free list
   * - ``klv_rowbus_arbiter``
     - packet pick per (column, VC) and flit pick for the row bus,
       row-buffer credits and blocked bits, error tails
   * - ``klv_tile_switch``
     - row buffers, subswitch allocator and crossbar of one tile
   * - ``klv_tile_output``
     - column buffers, output allocator and output port of one tile
   * - ``klv_congestion_est``
     - raw load, low-pass filter and 6-bit estimate of one output
   * - ``klv_congestion_relay``
     - the tile's two registers of the estimate broadcast
   * - ``klv_regs``
     - APB4 completer, address decode, table writes, counter accesses
   * - ``klv_regs_global``
     - global configuration registers, port valid mask and roles, and their
       read values
   * - ``klv_regs_allotment``
     - allotment, reservation and downstream allotment of every port and VC,
       and the allotment sum check
   * - ``klv_regs_status``
     - interrupt status and enable, port reset and re-enable, port status
   * - ``klv_regs_fanout``
     - eight ``klv_regs_row``, the row registers that carry the
       configuration, table writes and counter accesses to the tiles, and the
       counter replies back
   * - ``klv_tile_config``
     - the tile's receiving register of the configuration and table writes
   * - ``klv_config_stage``
     - one register stage of the configuration and table writes, used by
       the row registers and by ``klv_tile_config``
   * - ``klv_counter_bank``
     - the counters of one tile in a RAM, with pending counts and a retire
       scan
   * - ``klv_fault_ctrl``
     - watchdog, dead bit, drain completion, port reset sequence, ``ready``
   * - ``klv_input_busy``
     - queued packets per output, the outputs that one input still holds
       packets for, and the flits and complete packets in its buffer for the
       flush count
   * - ``klv_age_clock``
     - the tile's stamp clock and age cutoff for whole-path escalation
   * - ``klv_escalation_check``
     - escalation of the head at one queue front, by its stamp or its wait
       there, registered one cycle ahead
   * - primitives
     - ``klv_rr_arbiter``, ``klv_prio_arbiter``, ``klv_wrr_arbiter``,
       ``klv_deficit_counters``, ``klv_queued_deficits``,
       ``klv_share_deficits``, ``klv_dwrr_arbiter``,
       ``klv_wait_counter``, ``klv_fifo``, ``klv_ram_1r1w``,
       ``klv_ram_1rw``, ``klv_reset_sync``, ``klv_lfsr``, ``klv_popcount``

Four of the primitives behave in ways a user must know:

* ``klv_fifo`` is first-word fall-through (``pop_data`` shows the oldest
  entry while the FIFO is not empty) and ignores a push when full and a pop
  when empty.
* ``klv_wait_counter`` counts while ``waiting`` is high. A clear wins, the
  count saturates at its top, and ``escalated`` is high while waiting with
  the count at or above the threshold.
* ``klv_wrr_arbiter`` loads tokens from the weights (a weight of 0 loads
  one), serves token holders first in round robin, and holds its grant
  while ``advance`` is low.
* ``klv_dwrr_arbiter`` serves urgent requests first, then those of a class
  with a positive deficit, then the rest, with one round-robin pointer. Among
  urgent requests a class with a positive deficit therefore goes first.

Tiles take their position as input signals, not parameters, so that all 64
instances share one elaborated module.

Unit interfaces
---------------

The types come from ``klv_pkg``. ``R`` and ``C`` are ``TILE_ROWS`` and
``TILE_COLS``, ``V`` is ``NUM_VCS``. Every output listed as registered comes
straight from a flop.

Internal flit
~~~~~~~~~~~~~

From the input buffer to the output port a flit travels as ``int_flit_t``:
``head``, ``tail``, ``poison``, ``vc`` (arrival VC), ``out_vc``,
``out_port``, ``sclass`` and ``data``. Every flit of a packet carries the
``out_port``, ``out_vc`` and ``sclass`` of its head. The tile column of a
port is ``port % C`` and its row ``port / C``.

Input front to route unit
~~~~~~~~~~~~~~~~~~~~~~~~~

``klv_route_unit`` ports: ``clk``, ``rst_n``, ``cfg_global``
(``cfg_global_t``), ``port_id`` (``port_t``), ``table_write``
(``table_write_t``), ``port_dead[NUM_PORTS-1:0]`` (links declared dead),
``cong_estimate[NUM_PORTS-1:0][CONG_W-1:0]`` (the broadcast estimates), and
the lookup:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``front_route_valid_s2``
     - in
     - a head asks for a route in stage 2
   * - ``front_route_header_s2``
     - in
     - its header (``header_t``)
   * - ``front_route_vc_s2``
     - in
     - its arrival VC
   * - ``route_front_valid_s4``
     - out, registered
     - result, two cycles after the request
   * - ``route_front_port_s4``
     - out, registered
     - output port
   * - ``route_front_vc_s4``
     - out, registered
     - output VC
   * - ``route_front_drop_s4``
     - out, registered
     - drop the packet whole
   * - ``route_front_reason_s4``
     - out, registered
     - ``REASON_UNROUTABLE``, ``REASON_ROUTE_ERROR`` or
       ``REASON_ORDERED_DEAD``
   * - ``route_front_side_s4``
     - out, registered
     - ``adapt_side_t``: decision kind (none, source, progressive), minimal
       port, non-minimal port, whether each of the two is a global port, and
       intermediate group

One lookup per cycle, fixed latency two. The group table bank is
``cfg_global.active_bank`` in the request cycle. Table writes go to the other
bank in the cycle that ``table_write.valid`` is high.

The routing registers (``ROUTER_ID``, ``FIELD_WIDTHS``, ``GROUP_COUNT``,
``PORT_VALID``, ``PORT_ROLE`` and the adaptive enable) are not read from
``cfg_global`` directly. Stage 2 reads a copy one cycle behind the pins for
the field split, the position, the arrival role, the adaptive enable and the
group count and group of the held draws. Stage 3 reads the valid mask and
the roles from a second copy one cycle behind the first, for the live mask,
the role checks and the non-minimal candidate. The roles of the minimal port
and of the candidate go to the adaptive unit in ``adapt_side_t``, so its
compare does not read the registers either. A head therefore sees, in every
stage, the values that were on the pins in the cycle before its request,
which is the cycle it was on ``rx``. For example, when a new ``PORT_VALID``
reaches the pins in cycle ``P``, a head requesting in cycle ``P`` is routed
and checked with the old mask in both stages, and one requesting in cycle
``P + 1`` with the new mask.

Input front to input buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir (from front)
     - meaning
   * - ``front_buffer_valid``
     - out, registered
     - write one flit, at most one per cycle
   * - ``front_buffer_flit``
     - out, registered
     - ``int_flit_t``, routed; a head's body flits repeat its route and
       class
   * - ``front_buffer_trunc_valid``
     - out, registered
     - end the packet open on ``front_buffer_trunc_vc`` with an error tail
   * - ``front_buffer_trunc_vc``
     - out, registered
     - VC to truncate
   * - ``buffer_front_release``
     - in, ``[V-1:0]``
     - one slot of that VC left the buffer this cycle

A truncation applies before a write in the same cycle, so a new head on the
same VC follows the error tail. The front sends a truncation only for a
packet whose head it wrote. The buffer ends the packet by marking the last
flit written for that VC with ``tail`` and ``poison`` if it has not been
read yet, and otherwise by sending a synthesized error tail with zero data
that takes no buffer slot. The front counts ``held(v)`` up on each write and
down on each release. ``buffer_front_release`` is registered, one cycle after
the pick, and also pulses for a flit that went straight to the row bus
without taking a slot. A truncation in the same cycle as the read of the last
flit counts as read.

The flit that the front writes has not been through the adaptive decision
yet. The adaptive unit sits on the write path and hands the buffer the flit
with its final ``out_port``, ``out_vc`` and header, so the buffer knows the
destination column of every flit it stores (see "Input port").

Input port to the row
~~~~~~~~~~~~~~~~~~~~~

``klv_input_port`` ports: ``clk``, ``rst_n``, ``port_id``, ``link_up``,
``rx_valid``, ``rx_head``, ``rx_tail``, ``rx_poison``, ``rx_vc``,
``rx_data``, ``rx_credit[V-1:0]``, ``cfg_global``, ``cfg_port``
(``cfg_port_t``), ``table_write``, ``input_event`` (``in_event_t``,
registered, one pulse per counted event), ``port_dead[NUM_PORTS-1:0]``,
``cong_estimate[NUM_PORTS-1:0][CONG_W-1:0]``, ``nonminimal_event``
(registered, one pulse per packet that this input's decision sent
non-minimally, counted by the tile), ``age_clock`` (``stamp_t``, the tile's
stamp clock), and:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``input_rowbus_valid``
     - out, registered
     - a flit on this input's row bus
   * - ``input_rowbus_flit``
     - out, registered
     - ``int_flit_t``; tile ``(r, c)`` takes it when ``out_port % C == c``
   * - ``input_rowbus_stamp``
     - out, registered
     - ``stamp_t``, for a head the stamp clock of the cycle it reached its
       input-queue front
   * - ``rowbuf_input_credit``
     - in, ``[C-1:0][V-1:0]``
     - from tile column ``t`` of the row: one flit of VC ``v`` left this
       input's row buffer there
   * - ``rowbuf_input_blocked``
     - in, ``[C-1:0][V-1:0]``
     - from tile column ``t``: the front packet of VC ``v`` in this input's
       row buffer waits for a column VC

The row-bus arbiter keeps, per tile column and VC, the row buffer occupancy
``occ``. It may send a flit of VC ``v`` to tile ``t`` when ``occ[t][v]`` is 0
(the reserved slot) or when the shared slots in use,
``sum over u of max(occ[t][u] - 1, 0)``, are below ``RBUF_DEPTH - V`` and
``rowbuf_input_blocked[t][v]`` is low. It sends the flits of one packet to
tile ``t`` on VC ``v`` without interleaving another packet of that tile and
VC. Packets of one VC to different tiles may interleave on the row bus,
because each tile keeps its own row-buffer queue per input and VC.

Switch slice
~~~~~~~~~~~~

``klv_tile_switch`` ports: ``clk``, ``rst_n``, ``tile_row``, ``tile_col``,
and:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``rowbus_valid``
     - in, ``[C-1:0]``
     - row bus of input ``(tile_row, j)``, unregistered wire from the input
   * - ``rowbus_flit``
     - in, ``[C-1:0]``
     - ``int_flit_t``
   * - ``rowbus_stamp``
     - in, ``[C-1:0]``
     - ``stamp_t`` beside each row-bus flit
   * - ``rowbus_lift``
     - in, ``[C-1:0][V-1:0]``
     - from input ``j``: an escalated head of arrival VC ``v`` waits there
       for a slot of this row buffer
   * - ``age_cutoff``
     - in
     - ``stamp_t``, a head stamped at or before it is escalated
   * - ``rowbuf_credit``
     - out, registered, ``[C-1:0][V-1:0]``
     - credit to input ``j`` per arrival VC
   * - ``rowbuf_blocked``
     - out, registered, ``[C-1:0][V-1:0]``
     - blocked bit to input ``j`` per arrival VC
   * - ``colch_valid``
     - out, registered, ``[R-1:0]``
     - column channel to column buffer ``tile_row`` of output
       ``(ro, tile_col)``
   * - ``colch_flit``
     - out, registered, ``[R-1:0]``
     - ``int_flit_t``; from here on ``out_vc`` is the VC
   * - ``colch_stamp``
     - out, registered, ``[R-1:0]``
     - ``stamp_t`` beside each column-channel flit
   * - ``colch_reqcount``
     - out, registered, ``[R-1:0][V-1:0][REQCOUNT_W-1:0]``
     - row inputs waiting for or owning column VC ``(ro, w)``
   * - ``colch_lifted``
     - out, registered, ``[R-1:0][V-1:0]``
     - an escalated head waits for column VC ``(ro, w)``, or waits behind
       the packet that holds it
   * - ``colbuf_credit``
     - in, ``[R-1:0][V-1:0]``
     - from column buffer ``tile_row`` of output ``(ro, tile_col)``: one
       flit of VC ``w`` left it
   * - ``colbuf_blocked``
     - in, ``[R-1:0][V-1:0]``
     - from the same buffer: its front packet of VC ``w`` waits for the link
       VC

The switch registers the row buses on entry, flop to flop, and writes only
the flits for its own column into the row buffers. The subswitch allocator
registers ``colbuf_credit`` and ``colbuf_blocked`` on entry in the same way
before it uses them. A column VC ``(ro, w)`` has one owner (row input, arrival VC)
from head to tail, and the sharing rule toward the column buffer is the row
buffer rule with ``CBUF_DEPTH``.

Output slice
~~~~~~~~~~~~

``klv_tile_output`` ports: ``clk``, ``rst_n``, ``link_up``, ``cfg_global``,
``cfg_port``, ``output_event`` (``out_event_t``, registered),
``colch_valid``, ``colch_flit``, ``colch_stamp``, ``colch_reqcount``,
``colch_lifted`` (inputs, ``[R-1:0]``,
from subswitch output ``tile_row`` of tile ``(k, tile_col)`` for ``k`` = 0
to ``R - 1``, unregistered), ``colbuf_credit`` and ``colbuf_blocked``
(outputs, registered, ``[R-1:0][V-1:0]``, to those subswitches), ``tx_valid``,
``tx_head``, ``tx_tail``, ``tx_poison``, ``tx_vc``, ``tx_data`` (registered),
``tx_credit[V-1:0]``, ``age_cutoff`` (input) and
``cong_estimate[CONG_W-1:0]`` (registered, this output's estimate).

The tile adds ``port_dead[NUM_PORTS-1:0]`` (input, driven to zero by the top
for now), ``cong_estimate`` (output), ``cong_row_in[C-1:0]`` (input, the
estimates of the tiles of its row), ``cong_row_out[C-1:0]`` (output,
registered), ``cong_column_in[R-1:0][C-1:0]`` (input, ``cong_row_out`` of
the tiles of its column) and ``nonminimal_event`` (output).

The slice registers the column channels on entry. A link VC has one owner
(column buffer) from head to tail.

Register block
~~~~~~~~~~~~~~

``klv_regs`` ports: ``clk``, ``rst_n`` (synchronized), the APB4 signals as
at the top, ``irq``, ``cfg_global`` (``cfg_global_t``), ``cfg_update``
(registered, high in the cycle a global register changes), ``cfg_port``
(``cfg_port_t [NUM_PORTS-1:0]``), ``table_write`` (``table_write_t``),
``port_ctrl`` (``port_ctrl_t [NUM_PORTS-1:0]``, registered) and
``port_status`` (``port_status_t [NUM_PORTS-1:0]``, input),
``counter_request`` (``counter_request_t``, registered),
``counter_row_value`` (``[R-1:0][COUNTER_W-1:0]``, input) and
``reason_event`` (``[NUM_PORTS-1:0][NUM_REASONS-1:0]``, input).

Every transfer takes the same eight cycles: capture, decode, fetch, select,
sum, gather, commit and respond, with ``apb_pready`` high in respond. Nothing
in the sequence waits on a tile, so every latency is fixed. ``klv_regs``
holds the sequence, the address decode and the response. The global
registers and their read values are in ``klv_regs_global``, and the
allotment, reservation and downstream allotment of every port and VC, with
the allotment sum, are in ``klv_regs_allotment``. Both take the decoded kind
of the transfer (``reg_kind_e`` in the package).

The global configuration and the table writes would otherwise be single
nets from the block to all 64 tiles. ``klv_regs_fanout`` in the top
registers them once per row, and ``klv_tile_config`` once more on entry to
each tile, so every tile sees a change in the same cycle, two cycles after
the block, and no unit of a tile reads a net that crossed the array. Each
row register is a module of its own (``klv_regs_row``). Yosys merges
registers with the same inputs inside one module, which would otherwise
leave one register driving the whole array, and the top's synthesis keeps
``klv_regs_row`` as a separate module for that reason. The block applies these
writes in sum instead of commit to make up for the two registers, so the
tiles see them in respond as before, which keeps the bank swap and routing
register cycles of the specification. Their checks (strobe, read-only,
field limits) are all known after decode. Only an allotment needs the sum
of select and sum, and the per-port registers (``cfg_port``) still change at
commit and go to their tile without distribution registers, since each is
a point-to-point net. ``cfg_update`` is the enable of the distribution
registers, which reset to the register reset values (``CFG_GLOBAL_RESET`` in
the package).

.. list-table:: A counter access, by cycle of the access phase
   :header-rows: 1

   * - cycle
     - step
     - counter path
   * - 1
     - capture
     - address decoded from ``apb_paddr``, ``counter_request`` registered
   * - 2
     - decode
     - row register of ``klv_regs_fanout``
   * - 3
     - fetch
     - the bank of the addressed port registers the request
   * - 4
     - select
     - sample cycle, the bank reads its word and pending count
   * - 5
     - sum
     - the bank adds and registers the value
   * - 6
     - gather
     - the row register takes the value of the requested column
   * - 7
     - commit
     - the block picks the row and registers ``apb_prdata``

Counter bank
~~~~~~~~~~~~

Each tile keeps its port's 64 counters (34 in the reduced build) in one
``klv_ram_1r1w`` of 32-bit words instead of 64 incrementers. The tile maps
``input_event`` and ``output_event`` onto one event bit per counter, and a
cycle can carry many of them at once, for example a flit, a packet, a
discard and stalls on all eight VCs. Every counter therefore owns a 7-bit
pending count in flops that takes its event every cycle. A scan visits one
counter per cycle, reads its word, adds the pending count and writes the sum
back two cycles later, and the pending count restarts from the event of the
visit cycle, so no event is lost or taken twice.

Some counters also take a bulk amount in one cycle. A port-reset flush
discards up to 256 flits and packets at once, which ``klv_input_busy``
reports as one ``flush_event_t`` with the complete packets and the flits per
VC held in the buffer. The tile passes it to the bank as ``count_bulk``,
which adds the packets to reason 15 and the flits to kind 0 of each VC. These
nine counters have 11-bit pending counts with an adder for the amount, and
the others keep their incrementers. The amount goes into the pending count
like an event, so a flush in the sample cycle of an access is counted once,
by the next access.

``klv_input_busy`` keeps ``held(v)``, the flits of VC ``v`` from their buffer
write to their RAM read, and the complete packets, whose tail is held without poison. A flit popped in the flush cycle is still read and sent, so the count
is taken four cycles after the flush, when every pop before it has been read,
and the two counts restart from zero. A packet that has lost its head to a
row buffer is in the count too, since the flush cuts it there.

A register access takes the scan's slot for one cycle and goes down the same
read, add and write-back pipeline, with the sum also sent to the register
block and a zero written back for a clear. Two write-back registers forward
sums that are not in the RAM yet to a later access of the same word. Words
are not cleared after reset: a stale bit per word, set by the reset and
cleared by the first write-back, makes the old contents read as zero.

At 2,048 bits the RAM is below the 4,096 bits from which the wrapper uses an
ASAP7 macro, so today it is a flop array with one write port. What it saves
over plain counters is 63 of the 64 incrementers and their enables.

The scan comes back to a counter within 64 slots plus the ones taken by
register accesses, at most one in eight cycles, so a pending count never
exceeds 84 of its 127. A port takes at least 35 cycles from one flush to the
next, because a port reset cannot end before 32 cycles of drain settle and
the flush comes 17 cycles after it starts, so a bulk pending count sees at
most three flushes between visits. It is sized for four. The bound checker asserts both bounds and the access spacing. The bank runs on the global reset only, so a port reset keeps the
counts.

Flow control inside the router
------------------------------

Every buffer inside the router is credit-based, and every sender keeps the
occupancy of the buffers it feeds. A 16-flit row or column buffer gives each
VC one reserved slot and shares the other eight. A sender may use a shared
slot for a VC only while that VC is not blocked. The subswitch marks an
arrival VC blocked while its front head cannot take its column VC (busy, or
reserved for another head), and the output marks a column-buffer VC blocked
in the same way for the link VC. A blocked head does not block itself at
zero load, because the head that can take its VC at once is never marked.

A packet that owns its VC is never marked, so it keeps taking shared slots
while it has stalled downstream, and this is the DR-15 failure. A VC-0
packet of input ``i`` whose output has no downstream credit fills the
shared slots of its row buffer, and VC-1 packets of the same input to
another output of that column then pass on their one reserved slot
(``dr15_vc_past_stalled`` gives 0.392 flits per cycle of VC 1 against
0.99). We tried marking a VC blocked while its front could go but its
column VC had no credit, or had had none back for six cycles. That gave
1.000 in ``dr15_vc_past_stalled``, but ``uniform_random`` fell from 0.906 to
0.880, the follower of ``dr2_owner_streams`` needed 1.091 cycles per flit,
and ``escalation_row_front`` saw the next owner take the link VC first. We
think the cause is that the rule also marked a head that could take a free
column VC but found the column buffer full, so its body waited at the
input.

Marking only fronts that are bodies still covers DR-15, and
``tb_switch_stalled_owner`` (``make unit``) shows it on one switch slice.
Row input 0 sends a 33-flit VC-0 packet into a column VC whose column buffer
returns no credit, and back-to-back 8-flit VC-1 packets to another column
output. With the rule of this tree VC 1 gets 0.333 flits per cycle, because
the stalled owner holds 9 row-buffer slots. With a body front marked while
its column VC has no column-buffer credit, VC 1 gets 1.000 and the owner
holds 2 slots, and ``tb_tile_switch``, ``tb_subswitch_age`` and
``tb_switch_buried_age`` still pass (``tb_switch_waiting_first`` still
takes 41 cycles). That variant is not in this tree, because no full-size run
of ``dr15_vc_past_stalled``, ``dr2_owner_streams``, ``escalation_row_front``
or ``uniform_random`` has been made on it, so ``tb_switch_stalled_owner`` is
a known failure.

Two exceptions let a waiting packet move part of the way while it waits.
In a row buffer a waiting packet is not marked blocked while it holds fewer
than eight flits there and is the reserved next owner of its column VC
behind another row input. In a column buffer a waiting packet is not
marked blocked while it holds fewer than eight flits, its row owns no link
VC of the output and no other VC of its row has a flit at the front, or
while it is the chosen next owner of its link VC and holds fewer than three
flits. The case of a row sending alone lets a whole 8-flit packet leave the
row-buffer queue behind it, so that queue can move on to another
destination. The next-owner cases bring the body close before the current
owner's tail, so the handover leaves no gap. The limits keep a packet that
streams from the same sender clear of the DR-2 failure: where one streams,
the waiting packet takes no shared slot beyond the next-owner allowance.

The row and column buffers are one module, ``klv_vc_buffer``: slots in a
``klv_ram_1r1w``, per-VC linked lists and a free list in flops, and the front
metadata of every queue in a register so that the allocators see all fronts
without a RAM read. The switch reads a granted flit out of the RAM in its
allocation cycle. A flit can also be granted in the cycle it is written,
through the buffer's read bypass, which takes one cycle off the row-buffer
credit loop and off the zero-load latency. The buffer also shows which
stored slots sit behind a front, per queue, with their metadata, so that the
switch can judge the stamps of heads behind the row-buffer fronts (see
"Escalation").

Input port
----------

The input front registers the link, checks framing per VC, and asks the
route unit for a route for every head that passed its own checks. Each flit
then waits two cycles in a delay line to meet its head's route, and is
written to the buffer, or discarded when the packet is dropped whole. The
credit grant sits in a module of its own inside the front
(``klv_input_front_credit``). It keeps ``committed`` per VC and running
totals of ``committed`` and of the shared slots in use, updated
incrementally, so no stage adds more than one small term. The front hands
it the flits taken per VC and the slots freed by drops and buffer releases,
and gets back which VCs still have credit outstanding, for the framing
checks and the input timeout. Reservation, allotment and credit grants stay
per arrival VC.

Column queues
~~~~~~~~~~~~~

The input buffer keeps one linked list per arrival VC, service class and
destination column: 256 lists in the full build and 16 in the reduced one.
A row-buffer queue in tile ``(r, c)`` takes the packets of one input, one VC
and one column, so whatever stops that queue (no credit, a blocked bit, a
packet in progress) stops one (column, VC) pair and the input serves the
other columns meanwhile.

Every list has its head slot, tail slot, non-empty bit and the tail bit of
its front flit in flops. Every slot has its next-slot link and three bits
(head, tail, error mark) in flops, and the flit itself in the RAM. Slots
come from a fill counter after reset and later from a free stack threaded
through the link flops, so the buffer is usable in its first cycle.

Flits are written to the RAM in arrival order and linked at their write.
The adaptive decision is registered beside the buffer write (see "Decision
at enqueue"), so a head's output, and with it its column, is known when the
head is written, and the body flits of its VC follow it into the same list.
No body flit can reach the buffer ahead of its head's decision, and we have
no pending list. A pipeline that takes the decision later than the write
needs a short per-VC pending list for the body flits that arrive in
between.

Packets of one list are contiguous, because the packets of one VC arrive
one after the other and all flits of a packet share its list. The front of
a list is therefore a head unless the list holds the open packet of its
pair.

.. list-table:: Input buffer to row-bus arbiter
   :header-rows: 1

   * - signal
     - dir (from buffer)
     - meaning
   * - ``buffer_arbiter_list_valid``
     - out, ``[NUM_LISTS-1:0]``, registered
     - the list is not empty
   * - ``buffer_arbiter_list_tail``
     - out, ``[NUM_LISTS-1:0]``, registered
     - the front flit of the list is a tail, error marks included
   * - ``buffer_arbiter_bypass_valid``
     - out
     - the flit written this cycle goes to a list that is empty
   * - ``buffer_arbiter_bypass_flit``
     - out
     - that flit, routed
   * - ``buffer_arbiter_error_tail``
     - out, ``[C-1:0][V-1:0]``
     - a truncation found every flit of its packet read, send an error tail
       on that (column, VC)
   * - ``buffer_arbiter_read_valid``
     - out, registered
     - the flit popped two cycles before, or one cycle before for an early
       pick, is on ``buffer_arbiter_read_flit``
   * - ``buffer_arbiter_early_valid``
     - out, registered
     - the read address registers hold the front slot of list
       ``buffer_arbiter_early_list``, so a pop of it this cycle is an early
       pick
   * - ``arbiter_buffer_pop``
     - in
     - read the front flit of list ``arbiter_buffer_pop_list``
   * - ``arbiter_buffer_bypass``
     - in
     - the written flit went to the row bus and takes no slot
   * - ``arbiter_buffer_early_valid``
     - in
     - no pick this cycle; load the front slot of list
       ``arbiter_buffer_early_list`` into the read address registers

List ``l`` is ``{column, VC, class}``, so the four class lists of a pair
are neighbours. A truncation marks the tail slot of the list that took the
VC's last flit when that slot is still in the list, and otherwise raises
``buffer_arbiter_error_tail`` for the list's pair. A flush clears every
list, the free stack and the fill counter at once.

Row-bus arbiter
~~~~~~~~~~~~~~~

The arbiter serves 64 (column, VC) pairs, and each pair has at most one open
packet, held by a lock from the pick of its head to the pick of its tail, so
the packet stays contiguous in its row-buffer queue. It works in two levels.

Packet pick
   A pair without an open packet picks among the fronts of its four class
   lists, all of them heads: an escalated head first, then a class with
   deficit left, then the lowest class. It uses the list flops only, which
   the pop of the tail has already advanced, so the pair can send the next
   head in the cycle after the tail and back-to-back packets of one pair
   leave at one flit per cycle whatever their length.

Flit pick
   Each pair requests with the front flit of its open packet, the head of
   its packet pick, or an error tail it owes, when the row-buffer credit
   rule allows its (column, VC). One ``klv_prio_arbiter`` over the 64 pairs
   ranks escalated heads and the open packets they wait behind first, then
   pairs whose class has deficit left, with round robin among equals. The
   class deficits of the input are charged per flit sent.

The pick drives no RAM pin. Its slot goes into a read address register,
one per group of six macros, and the RAM is read on the next edge, so a
pick from the RAM lands in the row bus register three edges after the pick.
The popped slot goes back to the free list only after its read, so a new
write never meets the read of its slot on one edge. Note that the link
credit for the slot goes out one cycle after the pop, a cycle before the
slot is free. This is safe because a flit sent on that credit needs the
link round trip and the input front's stages before its write, so it
reaches the buffer well after the slot has returned. A harness that drives
the buffer directly must count a slot as held until it is freed.

The read address registers are not left idle while an open packet waits.
In a cycle without a pick, an open packet with a flit queued is waiting for
row-buffer credit. When its list is the only non-empty list of the input,
the arbiter names it as the early list. The input buffer loads that list's
front slot into the read address registers and reads it on the next edge.
If the arbiter then picks that list, the read already under way is the
pick's read, so the flit lands in the row bus register two edges after the
pick. The list's next front follows into the registers while the list stays
non-empty, so the rest of that stream also takes two edges. Any other pick
takes the registers for its own slot, and no list is early in the cycle
after it, so an early read never lands on the edge of an earlier pick's
read and a flit never lands later than through the three-edge path. An
unused early read is discarded, and error tails always take the three-edge
path.

A three-edge pick right behind early ones leaves the row bus idle for a
cycle, which is why no list is named while other lists hold flits. New
flits of another list can still arrive during an early stream and cause
that idle cycle, but no flit lands later than it would have without the
early read. The early naming is formed from the list and lock flops and
from the pair arbiter's grant, and it only steers the read address
registers, so the row bus register has one source per edge and no flit is
held back for a later pick.

A flit written to an empty list can instead go straight to the row bus
register, one edge after its write, when its pair takes it at once: a head
whose pair has no open packet and four empty lists, or a body flit of the
open packet whose list is empty. The bypass is taken only in a cycle where
no queue front or error tail requests and no pick is in flight. It is
therefore decided beside the pair arbiter and not through it, and it can
neither collide with nor overtake a RAM pick of its own pair. At zero load
every flit of a packet takes it, so the zero-load latency does not see the
read address register.

The row-buffer credits and blocked bits come from the other tiles of the
row and land in flops before any logic. The credit rule counts a landed
credit as returned in the same cycle, so the landing costs the credit loop
nothing. A blocked bit acts one cycle later than it would without the flop,
which lets a VC that has just been blocked take one more shared slot. The
read address register lengthens the loop by one cycle for flits picked from
the RAM, but not for flits that take the bypass or an early read.

Early reads matter where a packet restarts after its blocked bit falls, as
a DR-2 follower does behind an owner of the same input. The follower holds
little more than its reserved slot in the row buffer, and the owner's flits
left in the column buffer must cover the time from the blocked bit falling
to the follower's next flit reaching the column channel. The landed blocked
bit and the read address register each add a cycle to that time. The
follower waits as the input's only queued list, so its front is already in
the read address registers when the bit lands, and the early read takes one
of the two cycles back. The follower loses the other, which the interface
specification allows. Without early reads ``tb_ibuf_tile_stream`` measured
35 cycles for the 33 flits of a follower written after its owner, one
cycle over that limit, so the early reads stay.

The arbiter keeps no flit data of its own. A flit is read only after its
pick has taken its row-buffer credit, so a stalled pair holds nothing that
another pair needs. This is what keeps the levels apart at an input: a
level-1 packet never waits behind a level-0 packet of the same input that
has no credit, because their pairs are served independently.

The row-bus arbiter keeps the wait count of every list in a
``klv_escalation_check`` (without a stamp compare), which counts while a head
is at the list's front and not yet picked. A head reaches the age threshold there, makes its
pair urgent, and with it the open packet the head waits behind. The row bus
stamp of a head read from the RAM is the stamp clock less that count.

A flush ends the open packet of every pair with an error tail and keeps the
row-buffer occupancy counters running, because those flits are still in row
buffers and their credits come back.

Queued packets per output
~~~~~~~~~~~~~~~~~~~~~~~~~

``klv_input_busy`` keeps a 9-bit count per output of the packets queued at
the input. A head counts up at its buffer write, under the port that the
decision gave it, and down when it leaves for the row bus, from the RAM read
stage or through the bypass. The input reports an output busy while its
count is not zero, while a (column, VC) pair has an open packet for it, or
while the row bus register holds a flit for it.

Lists are per column, so a packet for a dead output can sit between
packets for live outputs of the same column, and no list is searched or
unlinked in the middle. A packet queued for a dead or reset output
therefore travels on and is discarded at that output, in drain mode,
counted as a drain discard. Example: output 19 dies while input 5's list
(VC 0, class 0, column 3) holds A for 19, B for 27 and C for 19. The count
of output 19 at input 5 is 2. A and C leave on the row bus in turn and are
discarded at output 19, B is delivered, and the drain of 19 completes only
after C has passed, so nothing queued before the death leaves on 19 after
its re-enable.
Switch slice
------------

Column VC allocation and switch allocation are both input-first and
separable. A head at the front of a row buffer takes a free column VC in the
cycle it wins switch allocation, so at zero load the head leaves at edge 7.
While a column VC is busy, allocation reserves it for the next waiting head,
which then goes in the cycle after the tail.

The owner's own next head sits behind the owner's body in the same row
buffer queue, so it cannot wait at a front like the others. It joins the
choice once the owner's tail reaches the front, where the row buffer shows
the flit behind it (``second_valid`` and ``second_meta`` of
``klv_vc_buffer``). When that flit is a head for the same column VC, it asks
for the VC like any waiting head, with the lift of its queue as its
escalation and its own class. It takes a reservation already made for
another head only when it ranks higher, that is escalated against not
escalated, or a class with deficit left against one without. Between equals
the reservation stands, so heads of one class still take turns. Either way
the next head goes in the cycle after the tail.

Switch allocation ranks the row inputs of a column output by lift, then by
class deficit, then by the requester-count tokens. A head that finds its
column VC free, as every 1-flit packet does, is therefore ranked by class as
well. For example, with one row input sending only class 0 and another only
class 3 to one column VC, ``tb_switch_shares`` (``make unit``) gives the
class-0 input 0.889 of the column output with 1-flit and with 8-flit
packets, which is 8/9.
Requester counts per column output and VC travel with the column channel for
the output's weighting.

Output slice
------------

The output allocator keeps one owner per link VC. A per-VC arbiter chooses
the next owner among the other rows at edge 10, and when the owner's tail
is picked the head queued behind it may keep the VC on the owner's row (see
"Fair shares across inputs"). An arbiter over the link VCs with credit
picks the flit at edge 11. The credit counter is taken
at edge 12, and the pick subtracts the flit between pick and decrement. After
a tail with nobody waiting, the owner stays parked on its VC, and a parked
owner with nothing queued hands the VC to any row that asks. Without parking
a row sending alone reached only 0.76 of the link in the unit testbench.

The pick is registered at edge 11, and the column buffer reads the flit
from that register at edge 12, so the buffer's free list, list heads and RAM
address never wait for the arbiters. The buffer keeps the flit in its own
read register, and the output port takes it from there into the link
register at edge 13. In the cycle between the pick and the read, the picked
flit is still at its front, so the allocator looks past it at the flit
behind (``second_valid`` and ``second_meta`` of ``klv_vc_buffer``). For
example, when row 2 streams on link VC 1 and its flit 5 is picked at edge 11,
the allocator sees flit 6 as the front of that queue in the next cycle,
while the buffer reads flit 5. The credit back to the subswitch leaves with
the pick, one cycle before the slot frees. That is safe because a flit sent
on that credit is written at least five cycles after the read.

Throughput under uniform traffic
--------------------------------

``make probe`` runs ``uniform_random`` (seed ``uniform_a``) with the
lost-cycle probes of ``dv/tb/klv_tb_probe.sv`` bound into the row-bus
arbiters, the subswitch allocators and the output allocators. Over the
test's 4,000-cycle window each probe counts, per cycle and per point, either
a flit moved, nothing to move, or the first cause that held a waiting flit
back. The row-buffer and column-channel figures are summed over the 512 row
buffers and 512 column outputs, so most of their cycles are empty by
construction.

.. list-table:: Lost cycles before the change (0.813 flits per port per cycle)
   :header-rows: 1

   * - point
     - moved
     - empty
     - causes of the other cycles
   * - input row bus
     - 81.3%
     - 0.0%
     - blocked bit 12.6%, no row-buffer credit 6.1%, VC lock 0%, bypass
       handover bubble 0%
   * - row buffer
     - 10.2%
     - 67.2%
     - column-buffer credit 15.9%, waiting for a column VC 3.5%, written
       but not yet readable 2.8%, lost arbitration 0.4%
   * - column channel
     - 10.2%
     - 71.2%
     - column-buffer credit 15.3%, written but not yet readable 2.8%,
       lost arbitration 0.3%, waiting for a column VC 0.2%
   * - output
     - 81.2%
     - 14.6%
     - link VC owner has nothing here 4.1%, link credit 0%

The inputs are never empty, so the loss is head-of-line blocking. The test
keeps every input on two VCs and one class, so an input has two queues, and
each holds its packets in order. When the head of either queue waits for a
column VC its row-buffer VC is blocked and the queue stops. The column VC
is held by a packet of another row input whose own head waits for the link
VC at the output, and there its column-buffer VC is blocked, so that packet
trickles through its one reserved slot. One waiting head at an output thus
stalls a column VC, and through it up to seven input queues of the row,
while the outputs those queues would feed sit empty 14.6% of the time. The
bypass handover bubble and lost arbitration are negligible.

We changed three things, all aimed at that chain.

#. A waiting packet may hold up to eight flits of a row buffer while no
   other packet of its input owns a column VC in that tile, and up to eight
   flits of a column buffer while its row owns no link VC of the output and
   has nothing else at a front there (see "Flow control inside the
   router"). A whole 8-flit packet then leaves the queue it blocked.
#. The next owner of a column VC or link VC streams in while the current
   owner finishes, up to eight flits in a row buffer and three in a column
   buffer.
#. A row-buffer flit can be granted in its write cycle through the read
   bypass, which shortens the row-buffer credit loop by one cycle.

The limits come from the DR-2 case. An owner needs about five slots of
credit loop in a row buffer and four in a column buffer, so wherever a
packet of the same sender streams, the waiting packet gets no more than its
reserved slot (or the next-owner allowance). With eight flits allowed to a
next owner in a column buffer as well, the uniform figure was 0.872, but an
owner that started beside it in the output testbench took 70 cycles for 33
flits. Three flits keep that case at 37 cycles.

.. list-table:: Lost cycles after the change (0.872 flits per port per cycle)
   :header-rows: 1

   * - point
     - moved
     - empty
     - causes of the other cycles
   * - input row bus
     - 87.3%
     - 0.0%
     - no row-buffer credit 9.3%, blocked bit 3.4%
   * - row buffer
     - 10.9%
     - 74.4%
     - column-buffer credit 11.7%, waiting for a column VC 2.0% (plus 0.6%
       of waiting heads that fill their buffer), lost arbitration 0.5%
   * - column channel
     - 10.9%
     - 79.7%
     - column-buffer credit 8.9%, lost arbitration 0.3%, other 0.2%
   * - output
     - 87.3%
     - 10.2%
     - link VC owner has nothing here 2.5%

What is left is the same chain, shorter. The known cost is an owner that
starts after a waiting packet of the same input has filled its row buffer:
it streams at about 0.7 flits per cycle until the waiting head gets its
column VC (``tb_switch_waiting_first``, a known failure).

The column queues at the input then broke the chain at its start. An input
whose head waits at one tile now sends to the other seven tiles, and
``make probe`` measured 0.915 flits per port per cycle (0.916 with adaptive
routing on, from ``uniform_random`` alone).

.. list-table:: Lost cycles with column queues (0.915 flits per port per cycle)
   :header-rows: 1

   * - point
     - moved
     - empty
     - causes of the other cycles
   * - input row bus
     - 91.5%
     - 0.0%
     - blocked bit 5.6%, no row-buffer credit 2.9%
   * - row buffer
     - 11.5%
     - 41.8%
     - column-buffer credit 37.0%, waiting for a column VC 9.1%, lost
       arbitration 0.6%
   * - column channel
     - 11.5%
     - 60.4%
     - column-buffer credit 25.9%, waiting for a column VC 2.0%, lost
       arbitration 0.3%
   * - output
     - 91.8%
     - 1.3%
     - link VC owner has nothing here 7.0%

The input row bus never lacks a flit to send. What it loses is a cycle in
which every pair with a flit is blocked or out of row-buffer credit, which
happens when all the tiles it has packets for are backed up at once. The
outputs lose most of the rest to an owner whose next flit is still on its
way through the switch.

Arbitration
-----------

Every arbitration point ranks its requests in the same order: escalated
heads and the packets that hold the VCs they wait for, then requests of a
service class with deficit left, then a point-specific share rule, and round
robin among equals. The ranking is the priority input of one
``klv_prio_arbiter``, so a point is still one masked round robin with a few
bits of standing in front of it.

Class deficits
~~~~~~~~~~~~~~

``klv_deficit_counters`` keeps one signed count per class, in flits. A flit
charged to a class lowers it by one. A class is active while it has a head
waiting or a flit charged in the cycle. When no active class is positive,
every active class adds its weight and an idle positive class drops to zero.
In that refill cycle the standing handed to the arbiter is the count after
the refill. Without that, the choice made in the refill cycle falls back to
plain round robin and an 8:4:2:1 mix of 8-flit packets comes out 8:8:2:1 in
the unit testbench. Counting a streaming class as active matters too. A
class that sends a long packet has no head at the front, and if it missed
the refills it would fall behind its weight. At the row bus, the subswitch
and the output, where the bodies of packets on several VCs compete flit by
flit, a class is also active while a body of its class requests (at the
subswitch, while any flit of it is at a row-buffer front). Without that, a body that
lost one cycle to another class left the refills, stayed at zero and was
passed over for as long as the other class had flits (found by the output
harness, see "Formal proofs"). A class alone can overdraw without limit, so
the count stops at its floor rather than wrap.

.. list-table:: Where the class deficits are kept and charged
   :header-rows: 1

   * - point
     - counters
     - charged by
     - used for
   * - row bus
     - one set per input
     - every flit on the row bus
     - the packet pick of each (column, VC) and the flit pick among them
   * - subswitch
     - one set per column output
     - every flit sent to that column output
     - the next owner of each column VC and switch allocation
   * - output
     - one set per output (``klv_queued_deficits``)
     - every flit sent on the link
     - the next owner of each link VC and the pick among link VCs

A column-buffer queue is one FIFO per row and link VC, so at the output a
head can sit behind a flit of another class, where nothing can serve it.
The output slice registers, per row, link VC and class, whether a head of
that class is stored behind the queue's front (``buffer_alloc_queued``,
formed from the column buffer's ``slot_behind`` and ``slot_meta``), and the
output's counters (``klv_queued_deficits``) keep such a class in the rounds.
The refill still comes when no active class is positive, so nothing waits
for a class that cannot be served. At the refill a class with a head
anywhere at the output takes ``min(D + W, W)``, and a class with none drops
a positive count to zero and pays back a negative one at its weight, to
zero at most. In ``tb_tile_output_hidden_class`` (``make unit``), with row
6 sending classes 0, 0, 0 and 3 in turn and row 7 class 0, class 3 gets
1.000 of its weight with 1- and with 4-flit packets.

Fair shares across inputs
~~~~~~~~~~~~~~~~~~~~~~~~~

Each subswitch counts, per column output and VC, the row inputs that have a
head waiting for the column VC or own it (``colch_reqcount``). Switch
allocation at the subswitch gives every row input tokens loaded from the
count of the column VC it sends on, so a column VC that carries seven inputs
gets seven flits for every one of a column VC that carries one. The counts
travel with the column channel.

The output sums the counts of each link VC over its rows, registers the sum,
and loads the tokens of the pick among link VCs from it. A link VC that
carries one input therefore gets one share of the link, however many rows
send on the other VCs. Take a hotspot whose mixed row holds six inputs on
level 0, one alone on level 1 and one alone on level 2, with every other row
on level 0. Link VC 0 carries 61 inputs and gets 61 flits of every 63, and
VCs 1 and 2 get one each. With tokens from the owner row's count alone, as
before, each of the two lone inputs got about a tenth of the link
(``tb_output_alloc_shares`` measured 6.61 of an equal share).

Within a link VC, the output keeps one deficit per row and class, refilled
with the row's count and charged per flit of that class the row sends on
that VC, and ranks a head of class ``c`` by its row's class-``c`` count. A
row of eight senders therefore gets 8/63 of a 63-to-1 hotspot and a row of
seven 7/63, which is 1/63 per input, and what a row sends in one class
costs it no turn in another. These deficits sit in ``klv_share_deficits``
rather than ``klv_deficit_counters`` for two reasons. The next owner is
chosen one packet ahead, while the last owner of a round still holds a
positive count, so the round's refill comes after the choice. When no
waiting row is positive, the rows are therefore ranked by the count the
next refill will give them. Without that the choice fell back to round
robin, and a row of six got as many packets as a row of eight (1.06 against
0.79 of an equal share in ``tb_output_alloc_shares``). The chosen next
owner also stays in the rounds while it waits, or a refill in that time
would zero its count.

A row whose class-``c`` heads sit behind a flit of another class stays in
class ``c``'s rounds too, and the row refill waits for its count as well.
The output slice tells the allocator which classes have a head stored
behind each queue's front (``buffer_alloc_queued``), and a row counts as
hidden in class ``c`` when it has such a head while its front belongs to
another class. The rows of one class are served whatever their counts, so
a late refill only ranks them. For example, while the class-3 head of
input ``a`` stands at its front, ``a``'s class-0 heads wait behind it and
``b`` sends class 0 alone. ``b``'s count falls and ``a``'s does not, so
``a`` goes first once its class-0 heads come forward, until the two are
level. The count stops at its floor of -128, which bounds what a row can
take back. With one class at the output no row is ever hidden, and the
row deficits behave as a single set per link VC.

The owner's row takes part in the choice too. The next owner is chosen among
the other rows while the owner streams, and when the owner's tail is picked
we rank the head queued right behind that tail against it by the same rule:
class deficit, then row deficit, the latter with the tail already charged
(``positive_charged`` of ``klv_share_deficits``). If that head ranks higher, the owner's row keeps the VC and the head
follows the tail on the next cycle, and otherwise the chosen next owner
takes over as before. On equal standing the VC goes to the other row, as
round robin would. If no next owner has been chosen yet, as with 1-flit
packets, the head behind the tail has to rank above every head that the
pick of that cycle chooses from. An escalated head of another row, or one
on its way, always goes first. Without the owner's row in the choice, two
backlogged rows would share the link one to one whatever their classes and
counts.

The allocator sees only a queue's front and the flit behind it. While the
owner streams at one flit per cycle, the flit picked in the cycle before is
still at the front, so the allocator already looks at the flit behind it
(the tail), and the head behind the tail is not visible. We then rank that
head as the lowest of the class of the packet that ends and every class
queued behind the owner's front, so a row whose queue mixes classes does
not keep the VC for a class with no deficit left. Its escalation is left to
its own front.

``tb_output_alloc_mixed_row`` (``make unit``) measures three inputs on one
link VC. Input ``a`` sends classes 0 and 3 in row 0 (one class-3 packet in
nine, as its partner's deficit rule gives), ``b`` sends class 0 and ``c``
class 3, in rows 2 and 4 in both orders, with 8 flits queued behind each
front. With 1- and 4-flit packets every sender gets 1.000 of its share in
both orders.

.. list-table:: ``tb_output_alloc_two_rows`` (``make unit``), two backlogged rows on one link VC
   :header-rows: 1

   * - rows
     - packets
     - share of the first row
     - expected
   * - class 0 against class 3
     - 1 and 8 flits
     - 0.889
     - 0.889
   * - class 1 against class 2
     - 1 flit
     - 0.667
     - 0.667
   * - one class, 1 input against 3, 5 or 6
     - 1 flit
     - 0.250, 0.167, 0.143
     - 0.250, 0.167, 0.143
   * - one class, 6 inputs against 1
     - 8 flits
     - 0.857
     - 0.857

Row lead and the minimum age threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The derivation of ``AGE_THRESHOLD_MIN`` in the interface specification
allows the other rows one packet of lead over a head's own row, and with the
row deficits above the router stays within it. With every row backlogged
and requester counts of 8 (7 in the row of the output), every row's count
follows the same course, so the rows take their turns in a nearly fixed
order and each other row sends about one packet between two packets of a
given row. ``tb_output_alloc_shares``
sees at most seven packets of other rows between two packets of one row
with eight rows of eight inputs. At full size ``hotspot_age_min`` with
33-flit packets at the threshold 2,176 gives a longest wait of 2,080 cycles
(mean 2,047), below the 2,128 of the derivation, and no head that surely
escalated. The tree before this output rework gave 2,179 with 407 heads
escalated for sure, so those waits came from the output's row shares and
not from the derivation. ``AGE_THRESHOLD_MIN`` therefore stays at 2,176.

The deficits alone bound the lead less tightly. Just before a refill every
row's count lies between -32 and 0, so in ``R`` rounds a row whose
requester count is ``Q`` sends at most ``R x Q + 32`` flits. A head's row
that starts a wait at -32 needs 37 rounds for its 264 flits (the rest of the
input's previous packet and one packet of each row-mate), and if every other
row started that wait at 0 and ended it at -32 they would send 62 packets
instead of 55. That is a lead of seven packets, a longest wait of 2,326 and
a minimum threshold of 2,368. The steady hotspot cannot line the rows up
like that, because their counts move in step. No run has shown a lead of
more than one packet, but we have no proof that a change of requester
counts in the middle of a hotspot cannot bring the rows closer to it.

Escalation
~~~~~~~~~~

A head's wait is counted from the cycle it reaches the front of its input
queue, and the count travels with it. Every tile runs the same 17-bit stamp
clock from the router reset (``klv_age_clock``) and forms the cutoff, the
clock less ``AGE_THRESHOLD``, one cycle ahead in a flop. When the row-bus
arbiter sends a head it stamps it with the clock less the head's wait at
the queue front. The stamp rides beside the flit (``input_rowbus_stamp``,
then ``colch_stamp``), is kept with the flit's metadata in the row and
column buffers, and never enters the flit's own bits. At the row-buffer and
column-buffer fronts a head is escalated when its stamp is at or before the
cutoff, which is one 17-bit subtract per front. Each front also counts the
head's wait there, so a head that waits ``AGE_THRESHOLD`` cycles at one
point is escalated there whatever its stamp says. Both checks of a front sit
in one ``klv_escalation_check`` (see "Escalation check" below). That covers a stamp that
has wrapped, which needs a wait of more than ``AGE_THRESHOLD + 65,536``
cycles. At the input lists, where the wait starts, the 256 counters of an
input decide alone.

An escalated head gets the top standing and lifts the packet that holds
the VC it waits for: at the row bus the open packet of the (column, VC) pair it waits on,
at the subswitch every row input that sends on the column VC, and at the
output the owner of the link VC. The subswitch also sends, with each column
channel, a lifted bit per column VC (``colch_lifted``), and the output
escalates the head of that column-buffer queue and lifts a link-VC owner
whose column VC is lifted. The packet that holds the column VC thus gets
the link VC next and frees the column VC for the escalated head behind it.

The subswitch drops ``colch_lifted`` as soon as the escalated head wins the
column VC, which happens when the holder's tail passes the subswitch. At
that point up to a column buffer of the holder's flits still sits ahead of
the head at the output, and at a class share of 1/137 of the link its 16
flits would take about 2,200 cycles to leave. Each link VC of the output therefore keeps one flop
(``owner_lifted_q``) that holds a lift of its owner until the owner's tail
is picked, the link drops or the owner is replaced before its head left.

A next owner chosen before a head escalated would otherwise keep its place,
and with 33-flit packets that alone costs one packet beyond the bound. An
escalated head therefore takes the reservation of a column VC, or the next
ownership of a link VC, from a head that is not escalated. The subswitch
keeps one flop per column VC saying whether its reserved head was escalated
when chosen, and the output compares the chosen row's escalation live. An
escalated next owner is never displaced, so two escalated heads cannot take
the place from each other in turn.

The same gap opens when the escalated head still waits at a row-buffer
front. When the holder's tail leaves the output, the link VC goes to the
next owner chosen among the other rows, and the escalated head, which is
still on its way through the column channel, finds that owner streaming
when it reaches its column-buffer front. The output therefore keeps a mark
per row and link VC (``coming_q``). The end of a lift sets it, because the
subswitch drops a lift only when the escalated head goes onto the column
channel behind the holder's tail, and that head is in the column buffer
before the end of the lift reaches the output. While the mark is set, that
row takes the link VC at the next tail, or at once if the VC is parked with
nothing queued, ahead of any next owner that is not escalated. The mark ends
with the first head of that queue to leave on the link, and whenever the
queue is empty, so a parked VC is never held for a head that has already
gone. If the holder had not started on the link when the lift ended, the
first head to leave is the holder's, and the escalated head then takes its
turn by its stamp at the column-buffer front like any other.
``tb_output_alloc_pending`` shows both the mark and its end. The end of a
lift reaches the mark four cycles after the escalated head is granted at the
subswitch, so a holder whose tail is picked within those cycles still hands
the VC to a next owner that is not escalated. The escalated head then lifts
that owner, which costs at most one packet at the full link rate.

The rule at each arbitration point is then:

.. list-table:: What an escalated head does at each point
   :header-rows: 1

   * - point
     - an escalated head waits for
     - it lifts
     - it goes before
   * - input list (row-bus packet pick)
     - the lock of its (column, VC) pair
     - the open packet of that pair, in the flit pick
     - the heads of the other class lists of its pair that are not
       escalated, and in the flit pick every pair that is not urgent
   * - row-buffer front (subswitch VC allocation)
     - the column VC
     - every row input that sends on that column VC, and through
       ``colch_lifted`` that packet at the output until its tail
     - a reserved next owner that is not escalated, and at the output the
       next owner of the link VC once the lift ends
   * - column-buffer front (output)
     - the link VC
     - the owner of the link VC, until its tail
     - a chosen next owner that is not escalated, and escalated heads that
       escalated after it
   * - input list, pair free (row-buffer credit)
     - a row-buffer slot of its (tile, VC) queue
     - through ``rowbus_lift`` the front of that queue, as the row below
     - every pair that is not urgent, once a slot frees
   * - inside a row-buffer queue, behind its front
     - the packets ahead of it in the queue
     - a head at the front as if it were escalated itself, or the column VC
       of a body at the front
     - nothing more until it reaches the front, where its own stamp decides

An escalated head can also wait for a row-buffer queue that a waiting
packet of its own input holds, a packet W whose head sits at the row-buffer
front waiting for a column VC. Two cases occur, and in both the front of that
queue is lifted. A head H still in its input list finds its pair free but
the row buffer refusing the VC a slot. The row-bus arbiter then raises the
lift bit of that (column, VC) pair (``rowbus_lift``), which travels beside
the row bus and lands in a flop in the tile. A head H that has already gone
into the row buffer behind W is found there by the tile. Each row buffer
shows the metadata of every stored flit behind a front, and the switch
compares the stamp of each such head with the cutoff, registered like the
check at a front, and ORs the results per queue. Either way the subswitch
treats a head at that front as escalated, so W takes its column VC ahead of
heads that are not escalated and lifts the holder of that VC. A body at that
front lifts the column VC that its own packet holds, so the output drains
that packet first.

The second case is the common one. H gets a shared slot behind W whenever W
holds fewer than the eight flits a reserved next owner may hold, and also
right after W's tail, before W's blocked bit reaches the input. We think
this is why ``escalation_row_slots`` stayed at 2,505 cycles against 2,240
with only the input's lift wired: H sat behind W in the row buffer, where
nothing judged its stamp, and W left only when its own stamp escalated 300
cycles later. With the compare behind the fronts the test gives 2,208 cycles
in ``make test`` (H arrived at cycle 833, W's head left at 3,035 and H's at
3,041). ``tb_switch_buried_age`` (``make unit``) shows the cases on one
switch slice with the threshold at 300, where the column output drains one
flit in 64 cycles unless its column VC is lifted. W is stamped 200 cycles
younger than H, so that W's own escalation comes too late. With only the
input's lift, H left 323, 136, 403 and 187 cycles after the reference in the
four cases with an old H.

.. list-table:: ``tb_switch_buried_age``
   :header-rows: 1

   * - case
     - H leaves after
     - bound
   * - H past the threshold, behind a 4-flit W in the row buffer
     - 40 cycles
     - 120
   * - H young, behind the same W
     - 323 cycles
     - 298 to 420
   * - H past the threshold, held at its input behind an 8-flit W
     - 43 cycles
     - 120
   * - H past the threshold, queued at its input right behind an 8-flit W
       (H reaches the row buffer 11 cycles later)
     - 52 cycles
     - 120
   * - H past the threshold, behind a stalled body of the column-VC owner
     - 26 cycles
     - 120

The compares cost one stamp subtract per row-buffer slot, 16 per row buffer
and 128 per tile, which ``make synth`` has not yet measured.

At the output several rows can hold escalated heads for one link VC at
once, and round robin among them would let a head that escalated late go
before one that escalated early. Each link VC therefore keeps an age matrix
of its rows (``before_q``, 64 flops), set when a row's head escalates, and
offers only the earliest escalated row to the next-owner choice while any
row is escalated.

The row-bus arbiter's counters compare against the threshold register
directly, so a write takes effect there on the next cycle. At the row-buffer
and column-buffer fronts it takes effect two cycles later, because each
allocator takes the threshold on a register of its own and the compare
there is registered (see below).

Escalation check
~~~~~~~~~~~~~~~~

The escalation of one queue front is ``klv_escalation_check``. We keep its
compares off the arbiter's path: in every cycle it compares the count the
head will have in the next cycle with the threshold, and the head's stamp
with the next cycle's cutoff (the cutoff plus one), and registers the
result. The arbiter then sees ``escalated`` as that flop ANDed with
``waiting``. The user raises ``clear`` when the next front is another head,
that is when the front is not a waiting head or when the head leaves in this
cycle. The count restarts, and the stamp result is dropped, so a new head
never inherits the escalation of the one before it. A head that arrives at a
front with a stamp already past the cutoff is therefore escalated one cycle
after it gets there. Only the last mux depends on ``clear``, because a
grant is often the latest signal of the cycle.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``STAMPED``
     - parameter
     - 1 where heads carry a stamp; 0 leaves the wait count alone
   * - ``waiting``
     - in
     - a head is at the front
   * - ``clear``
     - in
     - the next front is another head, or none
   * - ``threshold``
     - in, ``[AGE_W-1:0]``
     - ``AGE_THRESHOLD``
   * - ``age_cutoff``, ``stamp``
     - in, ``stamp_t``
     - the tile's cutoff (``klv_age_clock``) and the head's stamp
   * - ``escalated``
     - out
     - ``waiting`` and the registered result
   * - ``count``
     - out, ``[AGE_W-1:0]``, registered
     - cycles the head has waited at this front, saturating

With ``STAMPED`` at 1 the subswitch allocator and the output allocator use
one per front. The row-bus arbiter needs ``count`` for the stamp it sends
and no stamp compare, so it can use one with ``STAMPED`` at 0. Its
``escalated`` is then exactly ``waiting`` and count at or past the threshold
of the cycle before. ``tb_klv_escalation`` checks both forms cycle by cycle
against a model of the rule on random waits, clears, stamps and threshold
writes.

``make age-probe`` runs the 33-flit line of ``hotspot_age_min`` (seed
``hotspot_age_min_33flit_a``) with ``klv_tb_age_probe`` bound into the
router. The probe follows every head from its input-queue front through its
row-buffer and column-buffer queues to ``tx`` and prints each head that
waited more than 2,100 cycles with the cycles it spent at each point and
the heads served ahead of it there. Run on the RTL before whole-path
escalation, no head reached the threshold at any single point (at most 5
cycles in an input queue, 2,146 at a row-buffer front and 430 at a
column-buffer front), so the run shows fair service alone. Its longest whole
wait was 2,359 cycles (2,344 at the pins), well past the 2,128 of the
derivation in the interface specification. The 824 heads that waited more
than 2,100 cycles spent on average 1 cycle in the input queue, 13 cycles in
transit, 1,978 cycles at the row-buffer front, where they waited for exactly
the seven other inputs of their row, and 243 cycles at the column-buffer
front, behind 4 to 11 packets of other rows. The excess is therefore not
one slow point. A head waits for eight gaps between its row's packets at the
output, and the deficit rule lets such a gap run from 4 to 13 packets of
other rows around its mean of 6.9, where the derivation allows one packet of
lead in all.

With whole-path escalation and the escalation order at the output, the same
``make age-probe`` run gave a longest whole wait of 2,224 cycles (in the
warm-up; 2,179 at the pins in the test's window), and no head of the run
waited more than the threshold plus 64. 446 heads passed the threshold and
were escalated, all of them at a column-buffer front. The row-buffer part of
a wait ended by 2,087 cycles of the whole wait at the latest, so no head
escalated while it waited for a column VC.

Adaptive routing
----------------

Adaptive routing adds three pieces to the path above: the route unit finds
the candidates at lookup, the adaptive unit compares them when the head
reaches the front of its queue, and each output's estimator feeds a
broadcast that every input sees.

Candidates at lookup
~~~~~~~~~~~~~~~~~~~~

The route unit picks the minimal port as before, except that an unordered
packet with adaptive routing on takes the least loaded live link of its
group table entry. We find it with a six-level compare tree over all 64
ports, each leaf valid when the port is live and inside the entry's window.
The tree works on port numbers rather than offsets from ``base``, so ties go
to the lowest port number and no rotation sits in front of the tree.

The tree and the checks behind it fill most of stage 3, so the unit takes
the dead mask and the 64 estimates into registers with the head at the end
of stage 2 (448 flops per input). Stage 3 then runs from flops and the table
read data, and the unit's input pins carry no logic. The pick uses the
estimates of cycle ``T - 4``, one cycle older than those of the UGAL compare,
and a link death reaches it one cycle after the down bit reaches the unit.

Each input also holds two pre-drawn intermediate groups, each with its table
entry and one link of it. A 24-bit LFSR runs every cycle. The group is
``(r1 * GROUP_COUNT) >> 16``, registered, and in any cycle in which the
group table is not read for a head the unit reads the drawn entry. In the
next cycle the entry is checked, the link offset ``(r2 * count) >> 8`` is
added to ``base``, and the result replaces one held draw, the two in turn.
A draw equal to the other held group is thrown away, so the two held groups
are always distinct. The group table keeps its single read port, because
head lookups always win. All 64 inputs share one LFSR sequence, so each
input XORs its port number into ``r1`` to keep the inputs from drawing the
same group in the same cycle.

A head takes both draws in its lookup cycle, and stage 3 uses the first
valid one whose group is not the head's destination group, then checks it
against the live mask and the port roles. With four groups programmed a
single draw would be the destination one time in three, and a third of the
adversarial traffic would lose its non-minimal path.

The result carries ``adapt_side_t`` (kind, minimal port, non-minimal port,
the global role bit of each, intermediate group, 26 bits) next to the
minimal route.

Decision at enqueue
~~~~~~~~~~~~~~~~~~~

``klv_adaptive_unit`` compares the route unit's stage 4 result with the
estimates of that cycle and registers the decision at edge 4, beside the
buffer write. The flit written in the next cycle passes through the unit on
its way into the buffer: a head that goes non-minimal takes the port and VC
of its candidate and has ``nonminimal`` and ``inter_group`` rewritten, and
the unit keeps that route per arrival VC for the body flits behind it. The
buffer and the row-bus arbiter see only final routes, so the column list a
packet joins is that of the output it will leave on, and a packet's output
is fixed once it is queued.

The compare needs ``q * 2`` or ``q * 3`` and ``q * 4`` or ``q * 5`` plus the
bias. We form them after the two estimates are selected (a shift and one
small add each, 8 and 10 bits), so the broadcast carries only the 6-bit
estimates. The compare of cycle ``T`` uses the filter values of cycle
``T - 3``, against the limit of 8.

The unit pulses ``nonminimal_event`` once per head written with a
non-minimal decision.

Congestion estimate and broadcast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``klv_congestion_est`` sits in the output slice. It reads the output port's
credit counters and the occupancy of the eight column buffers, and forms the
raw load over three stages: credits in use per VC (one subtract) and flits
per column buffer, then the two sums, then their sum. A fourth register
holds the load in fraction units, and the filter stage shifts both its own
value and that input by the programmed shift and adds the three terms. The
estimate register behind it scales and saturates to 6 bits.

The broadcast runs over the row and column wiring in two registered hops.
Every tile registers the eight estimates of its row as they arrive, passes
that row vector down its column, and registers the eight row vectors of its
column, which hold all 64 estimates. A compare in cycle ``T`` therefore uses
the filter value of cycle ``T - 3``, against the limit of 8.

.. list-table:: Flops added per tile
   :header-rows: 1

   * - item
     - flops
   * - estimate register (broadcast source)
     - 6
   * - row vector register
     - 48
   * - all-port estimate register
     - 384
   * - estimator pipeline and filter (full build)
     - 226
   * - write stage decision and route per arrival VC, event
     - 190
   * - two held draws, draw pipeline and LFSR
     - 115
   * - candidates in route stages 3 and 4
     - 54
   * - estimates and dead mask in route stage 3
     - 448

The broadcast itself is 438 flops per tile, 28,032 in the router.

Fault and drain controller
--------------------------

Each tile has one ``klv_fault_ctrl`` for its port. It holds the dead bit, the
watchdog count and the port reset sequence, and it drives ``ready``. Three
signals leave it: drain mode for the output, the down bit that takes the port
out of routing, and two pulses to the input (end open packets after a death,
flush the buffer in a port reset).

.. list-table:: Fault signals of a tile
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``port_ctrl``
     - in, ``port_ctrl_t``
     - ``reset_hold`` level and ``dead_clear`` pulse from the register block
   * - ``port_status``
     - out, ``port_status_t``
     - ``link_dead``, ``drain_done``, ``reset_done``
   * - ``port_down``
     - out, registered
     - this port is dead or in a port reset
   * - ``port_dead``
     - in, ``[NUM_PORTS-1:0]``
     - the down bits of every port, from the broadcast register in the top
   * - ``drain_busy``
     - out, registered, ``[NUM_PORTS-1:0]``
     - outputs that this tile still holds a flit or an open packet for
   * - ``drain_busy_all``
     - in, ``[NUM_PORTS-1:0]``
     - OR of every tile's ``drain_busy``

Inputs from the array are registered on entry, so ``port_down`` reaches the
route units three edges after the dead bit sets, and the busy reduction
(tile register, row OR, column OR, tile register) is four edges deep. The
route unit takes the down bits as its ``port_dead`` input and registers them
with each head, so its picks follow a death four edges after the dead bit
sets. The drain's settle time of 32 cycles covers both lags.

Watchdog
~~~~~~~~

The output port registers two facts each cycle for the watchdog: starved
(some link VC has a flit at a column buffer front and a credit counter of
zero) and activity (a credit pulse, a sent flit or an error tail). The
controller adds one per starved cycle, clears on activity, and fires when
the count would reach ``WATCHDOG``. That is one 20-bit add and one compare
in a stage. The count is held at zero while the port is dead, in reset, or
the watchdog is off.

A ``LINK_DEAD`` write that reaches the controller in the cycle the count
reaches ``WATCHDOG`` wins, so the port stays live and the count restarts. A
write to a live port in any other cycle changes nothing, and the count goes
on. A write that reaches the controller one cycle after the firing finds the
port dead and re-enables it, so the port is dead for one cycle and the output
drains for that cycle.

Drain mode at the output
~~~~~~~~~~~~~~~~~~~~~~~~

We did not touch the output allocator. In drain mode the output reports
every VC as having credit and forces the allocator's ``link_up`` high, so the
allocator keeps handing VCs to rows and picking flits as usual. The output
then discards each pick at edge 13 instead of spending a credit on it. A pick
reaches stage 11 a cycle after it is made, so it carries drain mode of its
own cycle there (``drain_pick_s11_q``). A pick made in the last cycle of drain
mode is discarded like the others, however drain mode ends. Two bits per VC
keep packets whole on the wire:

* ``pick_open`` follows the picks (head without tail sets it, tail clears
  it). A packet open at the pick while drain mode runs becomes ``cut_open``,
  and its flits are discarded up to the tail even after drain mode ends. Its
  VC may go without a credit only until the tail is in stage 11, so the head
  picked right behind that tail needs a real credit.
* ``wire_open`` follows what was sent. In drain mode the output sends one
  error tail per set bit, lowest VC first, in cycles with nothing else to
  send, and drain mode lasts until these are out. A flit without its tail
  that goes out in a cycle of drain mode counts as open for this, because
  the rest of its packet is cut. An error tail takes a credit in the cycle
  it is on the wire if the counter or ``credit_in_q`` holds one, because the
  partner counts a credit it granted the cycle before as held.

Example: VC 2 has sent the head and 11 body flits of a 33-flit packet when
the watchdog fires. The flit already at edge 13 goes out, then an error tail
on VC 2. The remaining 21 flits reach the output as the upstream delivers
them and are counted as drain discards, because ``cut_open[2]`` stays set
until the tail is picked.

Drain completion
~~~~~~~~~~~~~~~~

A packet for output ``p`` is visible in some busy vector on every cycle
from its head's buffer write until its tail leaves the output pipeline:

* ``klv_input_busy`` keeps the queued-packet count of every output, from
  the buffer write of the head to its departure on the row bus, then holds
  the packet as the open packet of its (column, VC) until the tail is on the
  row bus. The row bus register is checked directly. The adaptive decision
  is taken before the write, so a head is counted by the one port it will
  leave on.
* ``klv_tile_switch`` counts packets per row input and output row from the
  head entering the row buffer to the tail leaving it, and adds its column
  channel registers.
* The output port reports column channel registers, column buffer
  occupancy, ``pick_open`` and its own pipeline.

The counts overlap at every hand-over, so there is no cycle in which a
packet is seen nowhere. Heads looked up just before the down bit arrived
are written a few cycles later, so the controller believes the reduced busy
bit only 32 cycles after drain mode began.

Port reset
~~~~~~~~~~

The sequence is a four-state machine: idle, quiesce, wait and done.
``ready`` falls on entry to quiesce, which also brings the link down, so the
input front truncates its open packets through its link-down path. We wait
16 cycles so that those truncations (up to one per VC) have reached the
buffer, and then pulse the flush. The flush clears the input buffer's queues,
free list and fill counter, zeroes the front's committed counts, and makes
the row-bus arbiter send an error tail on every VC it still has locked. The
arbiter's row-buffer occupancy counters are left alone, since those flits
are still in row buffers and their credits come back. The wait state holds
until ``RESET_MIN_TIME`` has passed, the drain is complete and input ``p``
is quiet. Done holds until software releases the port, and ``ready`` rises
on the same edge that returns the machine to idle.

Zero-load latency budget
------------------------

A head that is sampled from the ``rx`` pins by clock edge 1 leaves on the
``tx`` pins after edge 13 (``latency`` measures 13 cycles). Each row ends in
a register.

.. list-table::
   :header-rows: 1

   * - edge
     - unit
     - stage
   * - 1
     - input front
     - link input register
   * - 2
     - input front, route unit
     - framing check, header decode, table read
   * - 3
     - input front, route unit
     - candidate selection, live mask, level
   * - 4
     - input front, adaptive unit
     - route joined to the head, drop decision, adaptive compare, write to
       the buffer
   * - 5
     - row-bus arbiter
     - zero-load bypass, arbitration, credit check, row bus register
   * - 6
     - switch slice
     - row bus register at the tile
   * - 7
     - switch slice
     - row buffer write and read bypass, column VC and switch allocation
   * - 8
     - switch slice
     - crossbar, column channel register
   * - 9
     - output slice
     - column channel register at the output
   * - 10
     - output slice
     - column buffer bypass, output allocation, first stage
   * - 11
     - output slice
     - output allocation, second stage, pick register
   * - 12
     - output slice
     - column buffer read, credit decrement, error tail
   * - 13
     - output slice
     - link output register

Three edges are spare against the limit of 16.

Formal proofs
-------------

The invariants are checked with SymbiYosys on the reduced build
(``KLV_SMALL``: 2 x 2 tiles, two VCs, four-flit buffers). Units are proved
with a harness around each unit in ``formal/``, and the switch slice and the
whole reduced router are checked as well, bounded. A harness drives its unit
from free inputs, legalises them itself (a write waits for a free slot, a
column buffer front holds until it is read, a link partner sends only on a
held credit), and keeps small monitor state machines, so every property is
one expression over registered state. The only assumption is a reset in the
first cycle, after which ``rst_n`` stays high; it is held by
``klv_formal_reset``, which every harness instantiates. The data is carried
and never computed, so the unit harnesses cut it to a few symbolic bits. The
switch and router harnesses keep the package's 128-bit flit (no define
narrows it). They drive only the bits that a property reads and hold the
rest at zero, and the bit-level model that ``abc`` works on drops every flop
bit that no property reads.

Most unit proofs are unbounded (``abc pdr``). The input buffer, the input
front, the switch slice and the router are bounded model checks (``abc
bmc3``) at the depth that fits the CI budget, because their unbounded proofs
did not converge in that time. A bounded check proves nothing past its depth. The unbounded
attempts that do not fit run in ``make formal-deep`` (``formal/deep/``),
outside CI, with an hour per task. Where a proof needed help to converge,
the harness also asserts a lemma over the unit's own counters (for example
that the subswitch's column occupancy is the model's count plus the credit
in its input register). A lemma is proved like any other property, but it
is a step of the proof and is not repeated in the checker.

Each proof file copies ``rtl/`` and reads the package and its harness, and
slang finds every other module by name in ``rtl/`` (``-y rtl --libext
.sv``), so a new primitive needs no change to the proof files. The RTL
checkers are not read, because no module instantiates them by name.

Each file also has a cover task (``smtbmc yices``), the router's in ``make
formal-deep``, that shows the monitors
reach their interesting states within its depth, for example a tracked flit
leaving or a VC waiting on an empty credit counter.

.. list-table::
   :header-rows: 1

   * - proof (``formal/``)
     - unit and size
     - what is proved
   * - ``klv_formal_vc_buffer``
     - ``klv_vc_buffer``, 4 slots, 2 queues, 2 data bits, 1 metadata bit
     - Two tracked flits of one queue each leave exactly once, intact (data
       and metadata) and in order, at the position a shadow count predicts.
       The occupancy and front-valid outputs match the shadow count, and the
       first tracked flit's metadata is on the queue front when it is next.
   * - ``klv_formal_input_buffer``
     - ``klv_input_buffer``, 4 slots, 16 lists (2 columns x 2 VCs x 4
       classes), 2 data bits; the harness writes only into a free slot,
       counting a popped slot as taken until it reaches the freed register,
       keeps packets framed per arrival VC, and truncates only an open
       packet. As the row-bus arbiter it makes every pick the buffer takes:
       a pop of any non-empty list, the bypass of a write into an empty
       list, and the early naming of any non-empty list in a cycle without
       a pop, which is more than the arbiter does (it names only the
       input's one non-empty list); no flush; bounded
     - Two tracked flits of one list leave the read stage exactly once, one
       cycle after an early pop and two after any other, in order, with
       their data, head bit, route and class, and with the tail and poison
       bits set exactly when a truncation marked them. The read data are
       valid exactly on those cycles, and the early list output follows
       the naming and the pops before it. The slot of the first tracked
       flit is not handed to another write while it waits, and the held
       slots, the freed register, the free stack and the unfilled range add
       up to the buffer. The front tail bit of the list is right while the
       first waits at its front. The list valid bits match shadow counts,
       the bypass is offered with every write, every truncation gives an
       error tail exactly when the last flit of its VC has left, and every
       pop or bypass returns one slot on its VC one cycle later.
   * - ``klv_formal_input_front``
     - ``klv_input_front`` with a link partner that sends any flit on a held
       credit (header length 0 to 3, free classes), a route stand-in that
       answers each head two cycles later and may drop it, and a buffer
       stand-in that returns a slot for any flit it holds; link up, no
       flush or dead-link end, allotment and reservation per VC 0 to 7 and
       input timeout 0 to 3, all fixed at reset, reservations that together
       exceed the 4 slots left at zero
     - Every flit the partner sends comes out of stage 4 four cycles later
       as exactly one buffer write or one counted drop on its VC, and a
       dropped head comes with a drop reason at stage 2 or from the route
       unit. No flit is counted as sent without credit. Per VC the
       committed count is at least the partner's credits plus the credits
       on the wire plus the flits held in the buffer, and at most that plus
       the flits in the front. It never passes the allotment, the committed
       counts together never pass 4, and neither do the claims
       (the larger of committed count and reservation, summed over VCs).
   * - ``klv_formal_rr_arbiter``
     - ``klv_rr_arbiter``, 4 requesters
     - A request held until granted loses at most 3 advances. The grant is
       one-hot, requested, and present whenever any request is.
   * - ``klv_formal_output``
     - ``klv_output_alloc`` and ``klv_output_port``, 2 rows, 2 link VCs,
       4 downstream credits per VC, link up, class weights 8:4:2:1, age
       threshold 6, free requester counts, packets of 1 to 4 flits with one
       service class each
     - On the link, a head comes only on a closed VC and a body flit only on
       an open one, and every flit of an open packet comes from the row of its
       head. A flit leaves on the VC its queue asked for. No flit is picked
       on a VC without a credit, and per VC the credit counter plus the
       credits and flits in flight plus the partner's buffer and owed credits
       always equals the allotment. A body flit of an open packet whose VC
       has a credit is passed over at most 24 times (``BODY_WAIT_MAX``)
       before it is read.
   * - ``klv_formal_output_link``
     - as above, with ``link_up`` free
     - The link ownership checks above, with the link dropping at any cycle.
       The partner clears its open packets when the link drops.
   * - ``klv_formal_subswitch``
     - ``klv_subswitch_alloc``, 2 row inputs x 2 arrival VCs, 2 column
       outputs x 2 VCs, 4-flit column buffers, class weights 8:4:2:1, age
       threshold 4, free stamps, queue depths, lift requests and flits
       behind the fronts
     - A head takes a column VC only while no packet holds it, and every
       other flit on that VC comes from the row input and arrival VC of its
       head. A row input gets at most one grant, reads exactly when granted
       and only a valid front, and the grant is on the column of the
       front's row. A flit goes only into its VC's reserved slot or, while
       that VC is not blocked, into a free shared slot, and no column buffer
       holds more than 4 flits.
   * - ``klv_formal_switch``
     - ``klv_tile_switch`` as tile (0, 0): row buffers, allocator and
       crossbar, row-bus senders that keep the row-bus credit rule and also
       send flits for the other column, free column-buffer reads and blocked
       bits, lift requests held low; bounded, depth 12
     - A tracked flit leaves on the column channel of its row exactly once,
       intact, at the position its row input and arrival VC predict. On the
       channel a column VC has one owner from head to tail. A row-buffer
       credit comes back exactly one cycle before its flit leaves, at most
       one flit of a row input leaves per cycle, and the sender's count
       always equals what the slice holds for it. That count is also exactly
       the flits in the slice's entry register and row buffer plus the
       credits on their way back (``row_credits_conserved``), which is the
       form an induction can use. In the same way the allocator's count of
       each column VC is exactly the flits in the crossbar, on the channel
       and in the column buffer, plus the credit in the allocator's input
       register (``column_credits_conserved``). Column buffers keep the
       sharing rule (checked against the counts and blocked bits the
       switch saw at its grant) and never overflow.
   * - ``klv_formal_router``
     - ``klv_router`` with four upstream and four downstream link partners
       and one APB write; bounded, depth 20, and from its configured idle
       state in ``make formal-deep``, bounded, depth 15 (depth 17 with
       ports 0 and 3 sending alone)
     - See "Router harness" below.

We ran every task of ``make formal-prove`` on a tree with the input-side
pipelining and the output rework merged, with ``scripts/run_formal.sh`` two
at a time at a machine load of 15 to 28 on 6 cores. The input-side
pipelining is not in this tree; every task of this tree also passed in its
CI run, with the CPU times given in the README. The ``make formal-deep``
column gives the last result of each attempt, from the tree before unless
it says otherwise. Every figure is CPU time, which sets the CI budget, and
wall time is given only for the tasks stopped by a limit. CPU times grow
with the load on this machine, so the figures are on the high side.

.. list-table::
   :header-rows: 1

   * - proof
     - CI task (``make formal-prove``)
     - cover task
     - ``make formal-deep``
   * - ``klv_formal_vc_buffer``
     - proved, 214 s
     - every cover reached, 0 s
     -
   * - ``klv_formal_rr_arbiter``
     - proved, 0 s
     - every cover reached, 0 s
     -
   * - ``klv_formal_output``
     - proved, 69 s
     - every cover reached, 3 s
     -
   * - ``klv_formal_output_link``
     - proved, 14 s
     - every cover reached, 2 s
     -
   * - ``klv_formal_subswitch``
     - proved, 5 s
     - every cover reached, 1 s
     -
   * - ``klv_formal_switch``
     - no failure to depth 12, 105 s
     - every cover reached, 7 s
     - undecided, stopped after 228 s of CPU (651 s wall) to free the
       machine; for this tree see "Formal runs outside CI" in the
       verification document
   * - ``klv_formal_router``
     - no failure to depth 20, 256 s (899 s wall)
     - in ``make formal-deep``
     - no failure to depth 22, 357 s; every cover reached, 211 s; for the
       checks from the configured state see "Formal runs outside CI" in the
       verification document
   * - ``klv_formal_input_buffer``
     - no failure to depth 8, 10 s
     - every cover reached, 2 s
     - with induction lemmas written for the input-side pipelining, which
       is not in this tree: k-induction over 2 steps (``smtbmc yices``)
       undecided after 11 minutes, ``abc pdr`` undecided after 19 minutes,
       both stopped by hand; this tree's buffer has no lemmas, and its
       ``abc pdr`` run is in "Formal runs outside CI" in the verification
       document
   * - ``klv_formal_input_front``
     - proved by k-induction over 3 steps, 4 s
     - every cover reached, 3 s
     -

``make formal-sim`` (build and 20,000 random cycles) took 109 s of CPU. With
it the CI tasks add up to 804 s of CPU against a budget of 900 s. The router
check took 899 s of wall time at that load, more than the ten minutes that
``scripts/run_formal.sh`` gives a task by default, so a loaded machine
needs a larger ``FORMAL_TIMEOUT``. The router cover
task left CI for ``make formal-deep`` because with it the sum passed the
budget. The deep runs above were stopped by their own limits of 900 s
rather than the hour that ``make formal-deep`` gives, so a longer run may
still decide them.

The body-flit bound was NUM_VCS - 1 lost picks while the output picked
flits by plain round robin. With class deficits and requester tokens a
class with the larger weight may take several flits in a row, so the bound
is now a number of picks, and the harness keeps one class per packet and at
most 4 flits per packet, which bounds how long an escalated head can lift the
owner of its VC. With 4 credits per VC the credit loop also paces the
competing VC, so this bound is looser than it looks. Run by hand with 12
credits per VC (bounded model check, ``smtbmc``), the harness found a real
fault: a body whose class had no head waiting dropped out of the deficit
refills after losing one cycle and was passed over for as long as another
class streamed (more than 24 picks at depth 30). The deficit counters now
count a requesting body as active (see "Arbitration"), and
``tb_klv_dwrr`` keeps the case. With the fix and 12 credits, a body still
waited 31 picks at depth 36, because flits that escalation sends charge
their class, which then waits a further round of the other classes' weights;
the unbounded proof with 8 or 12 credits did not finish within 50 minutes,
so no bound is claimed for allotments above 4.

The output harness gives every head a stamp one cycle younger than the
cutoff and no lifted column VC, so its heads escalate by their wait at the
column-buffer front alone. Escalation by stamp, the lift from the subswitch
and the displacement of a next owner are checked by ``tb_output_alloc_age``
and ``tb_subswitch_age``, and the lift held until the tail by
``tb_output_alloc_lift``, in simulation, not by a proof.

The tracked-flit method works like this. The harness picks a flit at its
write and records its data, metadata and the number of flits ahead of it in
its queue. Every read of that queue counts the number down, and the read
that finds it at zero must return the recorded flit one cycle later. A lost
flit, a duplicate or a swap shifts the queue, so some choice of tracked
flits sees the wrong data. The second flit is picked while the first waits,
which covers the order of the two.

The switch harness uses the same method for one flit per row input and
arrival VC, counted from the row bus to the column channel. The crossbar
keeps the order of each row input, so the slice is one queue per row input
and arrival VC from outside.

The switch slice is built from parts that are proved alone: its row buffers
are ``klv_vc_buffer`` at the size of ``klv_formal_vc_buffer``, and its
column VC ownership and column credits come from ``klv_subswitch_alloc``,
which ``klv_formal_subswitch`` proves unbounded. The bounded switch check
ties them together through the crossbar and the returns to the inputs.

Router harness
~~~~~~~~~~~~~~

The router harness makes one APB write after reset, ``PORT_ROLE`` = 0x55,
so that all four ports are terminal ports. A head presented from the cycle
in which that write's ``apb_pready`` is high is routed by its terminal field.
Earlier heads, and heads whose terminal field is 4 to 7, are dropped as
unroutable. Each upstream partner keeps the link rules of the interface
specification: it sends only on a held credit, one packet at a time per VC,
1 or 2 flits with the length field and message class that the header
states, and ``partner_ready`` is always high. Each downstream partner grants
up to 2 credits per VC at will and frees its buffer at will. Every flit
carries a tag in the reserved header bits from bit 61 up (the same bits of
body flits): source port, VC, a packet parity bit, the flit index, one free
data bit, and two marker bits that only the tracked packet and the second
packet of its flow set. The solver picks the tracked packet at its head, and
picks the second among the later packets of the same port and VC, which the
partner sends with the tracked packet's header. The harness reads the row buses, column channels, their
credits and the input reason events inside ``klv_router`` in one block at
its top, so the checks follow those signals when the units around them
change.

.. list-table::
   :header-rows: 1

   * - property
     - what it states
   * - ``tracked_leaves_intact``, ``tracked_on_one_port``
     - Every flit of the tracked packet that leaves does so on the port its
       terminal field names, on its VC, in index order, with head and tail
       where they belong, without poison and with its data, and none leaves
       after the tail. An unroutable tracked packet never leaves.
   * - ``tracked_drop_counted``
     - An unroutable tracked head is counted at its input with reason
       unroutable 4 cycles after it is presented.
   * - ``flow_in_order``
     - No flit of the second packet of an ordered flow leaves before the
       tail of the first.
   * - ``column_head_on_free_vc``, ``column_one_owner``
     - On every column channel a head comes only on a free column VC, and
       every other flit carries the tag of the packet that holds it.
   * - ``link_head_on_free_vc``, ``link_one_owner``
     - The same on every link VC at the pins.
   * - ``row_buses_fit``, ``row_credits_for_flits``
     - For every input, tile and VC, a row-buffer credit comes back only for
       a flit sent, and the flits sent and not credited stay within 4 and
       the shared pool within 2.
   * - ``column_buffers_fit``, ``column_credits_for_flits``
     - The same for every subswitch and column buffer.
   * - ``row_credits_conserved``
     - For every input, tile and VC, the flits sent and not credited are
       exactly those in the tile switch's entry register and row buffer plus
       the credit in the switch's return register.
   * - ``column_credits_conserved``
     - For every subswitch, output tile and column VC, the flits sent and
       not credited are exactly those in the output tile's column-channel
       register and column buffer. The credit leaves with the output pick,
       a cycle before the buffer frees the slot, so no term for it is needed.
   * - ``input_credit_bound``
     - Per port and VC, the credits the partner holds plus the flits of
       routable packets still in the input port stay within the allotment
       (2 at reset).
   * - ``output_credit_held``
     - The router sends on a link VC only while the partner has granted it a
       credit.

The write takes effect at step 10 after reset. From then on the first flit
reaches a row bus at step 15, a column channel at step 18 and the pins at
step 23 (the cover task and the Verilator run agree on the first two).
Within depth 20 the check therefore covers the drops at the input, the input
credit bound, the row-buffer loops and the first flits on the column
channels. The checks at the pins (the tracked packet leaving, flow order,
link ownership and output credits) are not reached by the bound and rest on
the Verilator run. The cover task shows an input drop, a head on a row bus
and a flit on a column channel within 20 steps.

Most of that depth goes on reset and the role write, so ``make formal-deep``
also runs the same harness from the state in which the write has taken
effect (``klv_formal_router_configured``). Before the check, Yosys simulates
the harness for 12 cycles with every partner input at zero (``sim -w``),
which takes the router through reset, the write and the first credits to
the upstream partners, and that end state becomes the initial state of the
check. Flops without a reset are X in that simulation and stay free. The
solver drives the partners from the first step on, and every property above
is checked. From this start a head reaches a row bus at step 5, a column
channel at step 8 and the pins at step 13, and a 2-flit tracked packet
leaves whole, tail included, at step 14. Depth 15 therefore takes the
checks at the pins into the bound. With four partners sending, each step
past the first flits at the pins costs several times the one before, so a
second task lets only the partners of ports 0 and 3 send (``SENDERS``),
one in each tile row and column, and goes two steps further. Their packets
meet in every output tile, where the column buffers of the two rows compete
for the link VCs, but never in one subswitch. Its cover task shows the second packet of an ordered flow leaving after the
first. The start is one concrete state, so the age clock, the route unit's
random state and the congestion filters begin at the simulated values, and
traffic sent during reset or the write is left to the check from reset.

Each property is also a concurrent assertion in the harness's checker
(``klv_formal_*_checker.sv``, bound into the harness). ``make formal-sim``
runs all nine harnesses, with their checkers and every RTL checker, the
reduced router's included, for 20,000 random cycles in Verilator. The
harness checkers are not part of the full-size testbench. There the RTL
checker of the switch slice (``klv_tile_switch_checker``) asserts column VC
ownership, the column sharing rule and the column credit counts in every
tile with ``--assert``, and the scoreboard checks delivery, data and order
per packet.

The proofs leave out the following:

* The input port is proved in two parts, the input buffer and the input
  front, and the route unit, the adaptive unit and the row-bus arbiter
  have no proof of their own. The buffer check is bounded at depth 8 and
  leaves out the flush. With the early picks a ninth step took 318 s, so
  CI keeps depth 8, and the unbounded attempts with ``abc pdr`` and plain
  k-induction were undecided (see "Formal runs outside CI"). Within that depth the buffer fills, a truncation
  marks a tracked flit, and a tracked flit is written into a slot taken
  from the free stack (its cover task reaches each by step 5), but longer
  runs of the free stack are not checked. Its bounded model check slows
  down sharply past step 7. Induction lemmas for it (ghost state giving
  every slot its list and position, or its depth in the free stack) were
  written for the input-side pipelining and held in a bounded check to
  depth 8, but induction over them did not finish (see the table), and
  they are not in this tree. The front is proved by k-induction over 3 steps with smtbmc. Its
  lemmas make the committed count of each VC exact (outstanding credits,
  plus the forwarded flits in stages 3 and 4 and in the write register,
  plus the flits held), tie the front's registered allotment and
  reservations to the configuration, carry a stage 2 drop reason down the
  pipeline, and state that nothing is counted in the first cycle after
  reset. The assertions are written in ``always_comb`` so that induction
  assumes them on every step it unrolls. The front proof keeps the link up and
  leaves out the flush, the dead-link end and configuration writes after
  reset. Neither proof covers the full-size buffer of 256 slots, and the
  joint order of the lists through the row-bus arbiter rests on the
  router check and on simulation.
* The router check from reset is bounded at depth 20 in CI and at depth 22
  in ``make formal-deep``, and neither reaches the pins (see "Router
  harness"). With the column-queue input port the check at depth 22 took
  357 s of CPU, which with the other tasks passed the CI budget of 900 s,
  so CI stops at depth 20. The checks from the configured state reach the
  pins, but only in ``make formal-deep``, and only the one with ports 0 and
  3 has passed its depth so far. A run by hand with ports 0 and 3
  to depth 15 took 149 s of CPU, more than the 120 s that CI can still
  give the proofs. All of them are bounded. The partners keep the link up, send no poison and no
  malformed packet, and send packets of at most 2 flits. There is no port
  reset, link death, drain, table, adaptive routing or APB access after the
  first write. "Exactly once" is checked as at most once, intact and in
  order. That the tracked packet leaves at all is not checked.
* The switch check is bounded at depth 12. Each of its last steps took about
  five times as long as the one before, so depth 13 is expected to pass the
  ten-minute limit. Its unbounded attempt (``abc pdr``, in ``make
  formal-deep``) was undecided when stopped (see "Formal runs outside CI"
  in the verification document). The row-loop balance and the lemma that
  ties the flits of each row input to the entry register, the row buffer,
  the returning credit and the column channel are the first steps toward
  k-induction. With them, induction over 4 steps (``smtbmc yices``) still
  fails on ``row_credit_with_departure``: its counterexample starts from a
  flit on the column channel whose VC field differs from the queue it was
  read from, because nothing yet ties the VC and row-input fields of the
  stored slots, the read register and the channel register to the queue
  and grant they came through. The tracked flit would also need its slot
  and position in the row buffer's list. Within the bound the tracked flit leaves and a column buffer fills
  (its cover task), but longer sequences rest on the unit proofs above and
  on simulation.
* The buffer proof takes ``klv_vc_buffer`` alone with the read bypass on. It
  does not cover the row and column buffers' reserved-slot rules, which the
  switch and subswitch checks take up.
* The output proofs hold the credit checks only with the link up, because
  the partner's credit state after a link drop is the link protocol's
  business. They count dropped flits nowhere, and they do not prove that a
  waiting head gets its VC within a bound, only that a packet in progress
  keeps moving, and that only with 4 credits per VC (above).
* The arbiter proof covers ``klv_rr_arbiter`` only. The priority and
  weighted arbiters are not proved.
* Reset is taken only at the start, never in mid-traffic.

RAM macros
----------

Arrays go through ``klv_ram_1r1w`` and ``klv_ram_1rw``. With
``KLV_ASAP7_MACROS`` defined, as ``make synth`` does, an array of more than
4,096 bits is tiled from ASAP7 macros and a smaller one stays in flops. The
wrapper chooses the macro type with ``klv_pkg::macro_pick``, which takes the
type whose tiling, including a 2 um placement halo on every side, has the
least area. Two-port arrays use the register-file macros (one read and one
write port), single-port arrays the ``fakeram7`` macros. The unused columns
of the last macro are tied off, and the unused rows are never addressed.
The ``fakeram7`` models leave ``rd_out`` unchanged in a write cycle and while
``ce_in`` is low. The ``fakeregfile`` models return the old word for a read
of the address written on the same edge and hold ``rdata_out`` while
``ren_in`` is low.

.. list-table::
   :header-rows: 1

   * - array
     - size
     - wrapper
     - macro
     - per instance
     - per tile
     - per router
   * - input buffer
     - 256 x 529
     - ``klv_ram_1r1w``
     - ``fakeregfile_128x64``
     - 18 (2 rows of 9)
     - 18
     - 1,152
   * - group table, one per bank
     - 1,024 x 16
     - ``klv_ram_1rw``
     - ``fakeram7_256x32``
     - 4 (4 rows of 1)
     - 8
     - 512
   * - row buffer, one per row input
     - 16 x 512
     - ``klv_ram_1r1w``
     - ``fakeregfile_32x46``
     - 12 (1 row of 12)
     - 96
     - 6,144
   * - column buffer, one per row
     - 16 x 512
     - ``klv_ram_1r1w``
     - ``fakeregfile_32x46``
     - 12 (1 row of 12)
     - 96
     - 6,144

A tile holds 218 macros and the router 13,952. The in-group tables (64 x 7)
and every other array are flops. The row and column buffers use only half the
depth of the 32-word macro, because 12 small macros still take less area than
the eight 64 x 64 macros that would fit the depth better.
