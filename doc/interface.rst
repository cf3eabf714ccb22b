Kelvin-RTR interface specification
==================================

Kelvin-RTR is a dragonfly fabric router with 64 flit ports, eight virtual
channels (VCs) and a 32-bit APB4 management port. Everything runs on one
clock, ``clk``, at 450 MHz. This document gives what is seen at the ports
and registers, fully enough to write a reference model and tests from. The
microarchitecture is in the architecture document of this repository.

The same RTL builds in two sizes. Figures below are for the full build; the
reduced build is given in parentheses where it differs.

.. list-table:: Build parameters
   :header-rows: 1

   * - parameter
     - full build
     - reduced build (``KLV_SMALL``)
   * - ports (``NUM_PORTS``), as tile rows x columns
     - 64 (8 x 8)
     - 4 (2 x 2)
   * - VCs (``NUM_VCS``)
     - 8
     - 2
   * - flit width (``FLIT_W``)
     - 512
     - 128
   * - input buffer per port (``IBUF_DEPTH``)
     - 256 flits
     - 4 flits
   * - row and column buffers
     - 16 flits
     - 4 flits
   * - group table entries
     - 1,024
     - 16
   * - in-group table entries
     - 64
     - 4

Ports of the block
------------------

All link signals are arrays indexed by port number ``p``. Port ``p`` sits in
tile row ``p / 8`` and tile column ``p % 8``.

.. list-table:: Top-level ports of ``klv_router``
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``clk``
     - 1
     - in
     - clock
   * - ``rst_n``
     - 1
     - in
     - global reset, asynchronous assert, released through a synchronizer
   * - ``rx_valid[p]``
     - 1
     - in
     - a flit is on port ``p``'s input this cycle
   * - ``rx_head[p]``, ``rx_tail[p]``
     - 1 each
     - in
     - first and last flit of a packet (both set for a one-flit packet)
   * - ``rx_poison[p]``
     - 1
     - in
     - packet is bad, meaningful on a tail flit only
   * - ``rx_vc[p]``
     - 3 (1)
     - in
     - VC of the flit
   * - ``rx_data[p]``
     - 512 (128)
     - in
     - flit payload, the header in bits 127:0 of a head flit
   * - ``rx_credit[p]``
     - 8 (2)
     - out
     - credit grant to the partner, one pulse per bit gives one flit of
       buffer on that VC
   * - ``ready[p]``
     - 1
     - out
     - port ``p``'s logic is out of reset
   * - ``partner_ready[p]``
     - 1
     - in
     - the link partner's logic is out of reset (its own ``ready``)
   * - ``tx_valid[p]``, ``tx_head[p]``, ``tx_tail[p]``, ``tx_poison[p]``
     - 1 each
     - out
     - flit on port ``p``'s output, same meaning as on the input
   * - ``tx_vc[p]``
     - 3 (1)
     - out
     - VC of the output flit
   * - ``tx_data[p]``
     - 512 (128)
     - out
     - output flit payload
   * - ``tx_credit[p]``
     - 8 (2)
     - in
     - credit grant from the partner to port ``p``'s output
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``apb_paddr``
     - 16
     - in
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_prdata``
     - 32
     - in, out
     - APB4 data
   * - ``apb_pstrb``
     - 4
     - in
     - write strobes, every write must set all four
   * - ``apb_pprot``
     - 3
     - in
     - ignored
   * - ``apb_pready``, ``apb_pslverr``
     - 1 each
     - out
     - APB4 completion and error
   * - ``irq``
     - 1
     - out
     - level interrupt, ``|(INT_STATUS & INT_ENABLE)``

The top-level arrays are packed, ``[NUM_PORTS-1:0]`` outermost, for example
``logic [NUM_PORTS-1:0][FLIT_W-1:0] rx_data`` and
``logic [NUM_PORTS-1:0][NUM_VCS-1:0] rx_credit``.

Link protocol
-------------

Link state
~~~~~~~~~~

A port's link is up while both its own ``ready`` and its ``partner_ready``
are high. ``ready[p]`` is high while the port's logic is out of reset. It
falls with the global reset and stays low until the reset synchronizer has
released the logic. ``partner_ready[p]`` carries the partner's own ``ready``,
so that two routers, or a router and an endpoint, see each other's resets.

While the link is down the port sends no flit and no credit, ignores every
flit and credit on its inputs, and holds its link state at zero: credits held
by the output, credits granted by the input and output VC ownership. When the
link comes up both ends start with zero credits.

We added ``partner_ready`` to the ports that the architecture lists. With
``ready`` as an output only, a router whose neighbour is another router
cannot see that neighbour reset. Its credit counters then keep credits that
the neighbour no longer knows about, and neither end can grant again.

Flits
~~~~~

A flit is sent by raising ``valid`` for one cycle with ``head``, ``tail``,
``poison``, ``vc`` and ``data``. A packet is 1 to 33 flits on one VC. Flits
of one VC belong to one packet from its head to its tail, so packets never
interleave within a VC. Flits of different VCs interleave freely, one flit
per cycle per port. A sender sends a flit on VC ``v`` only while it holds a
credit for ``v`` and spends one credit per flit.

Credit grants
~~~~~~~~~~~~~

Credits are not preloaded. When the link comes up each receiver grants
credits per VC, at most one per cycle per VC, and goes on granting as its
buffer drains. Every flit that the receiver takes, kept or dropped, is
eventually granted back.

An input port grants a credit on VC ``v`` in a cycle when all of these hold:

* ``committed(v) < allotment(v)``,
* the total of ``committed`` over all VCs is below ``IBUF_DEPTH``,
* ``committed(v) < reservation(v)``, or the shared pool has room, that is
  ``sum over u of max(committed(u) - reservation(u), 0)`` is below
  ``IBUF_DEPTH - sum over u of reservation(u)``.

``committed(v)`` counts credits granted and not yet used plus flits of ``v``
held in the input buffer. A dropped flit uses its credit and holds no slot,
so its credit is granted again. ``allotment`` and ``reservation`` are
registers per port and VC. Software must keep the sum of one port's
allotments at or below ``IBUF_DEPTH``, and a register write that would break
this is refused. With that rule every VC reaches its full allotment on an
idle link, whatever the other VCs do.

An output port keeps a credit counter per VC, 0 to 256. A credit pulse adds
one and a flit sent takes one. Both may happen in one cycle on one VC. The
output sends on a VC only while its counter is above zero.

The link partner must follow the same rules toward the router: it grants
each VC up to its own allotment for that output and sends only on a held
credit.

Packet and header
-----------------

The header is bits 127:0 of the head flit. The rest of the head flit and all
other flits are payload, which the router carries unchanged.

.. list-table:: Header layout
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 19:0
     - ``dst``
     - destination address: group, router and terminal fields
   * - 39:20
     - ``src``
     - source address
   * - 45:40
     - ``length``
     - packet length in flits, 1 to 33
   * - 46
     - ``mclass``
     - message class
   * - 48:47
     - ``sclass``
     - service class, 0 to 3
   * - 49
     - ``ordered``
     - packets of the flow must stay in order
   * - 50
     - ``nonminimal``
     - the packet is routed through ``inter_group``
   * - 60:51
     - ``inter_group``
     - intermediate group of a non-minimal packet
   * - 127:61
     - reserved
     - carried unchanged

Address fields
~~~~~~~~~~~~~~

The register ``FIELD_WIDTHS`` gives the widths ``tw``, ``rw`` and ``gw`` of
the terminal, router and group fields. With ``dst`` as an unsigned number:

* terminal = ``dst mod 2^tw``,
* router = ``(dst >> tw) mod 2^rw``,
* group = ``(dst >> (tw + rw)) mod 2^gw``.

Bits of ``dst`` above ``tw + rw + gw`` are ignored. At reset ``tw`` = 4,
``rw`` = 5 and ``gw`` = 10.

VCs and levels
~~~~~~~~~~~~~~

The VC number is ``mclass * NUM_LEVELS + level``, with four levels in the
full build (``vc = {mclass, level[1:0]}``) and one in the reduced build,
where every level reads as 0. Levels follow the hop taken and never decrease
along a path.

.. list-table:: Output level of a hop
   :header-rows: 1

   * - hop
     - output level
   * - first local hop in the source group
     - 0
   * - second local hop in the source group, only after a progressive switch
       to non-minimal
     - 1
   * - global hop out of the source group
     - 1
   * - local hop in the intermediate group
     - 2
   * - global hop out of the intermediate group
     - 2
   * - local hop in the destination group
     - 3
   * - ejection on a terminal port
     - arrival level, unchanged

In the reduced build every computed level is clamped to 0.

Port roles
~~~~~~~~~~

Each port has a role in ``PORT_ROLE``: disabled (0), terminal (1), local (2)
or global (3). An arrival level is legal for the arrival port's role as
follows, after clamping: terminal ports take level 0 only, global ports take
levels 1 and 2, local ports take every level. A packet arriving on a
disabled port is dropped as unroutable.

Routing function
----------------

Routing is decided once per packet, from the head, at the input. With
adaptive routing off, which is the only mode built today, the output port
and VC are a function of the header, the arrival port and VC, the registers
and the active table bank.

Where the packet is
~~~~~~~~~~~~~~~~~~~

Let ``g`` be this router's group (``ROUTER_ID.group``), ``dg`` the packet's
destination group field and ``La`` the arrival level.

* The packet is in its destination group when ``dg == g``.
* It is in its intermediate group when ``dg != g``, ``nonminimal`` is set and
  ``inter_group == g``.
* Otherwise it is in its source group.

The target group is ``inter_group`` for a non-minimal packet in its source
group and ``dg`` otherwise.

Candidate ports
~~~~~~~~~~~~~~~

* Target group not ``g``: the group table entry at the target group gives
  ``valid``, ``base`` and ``count``. The candidates are ports
  ``(base + k) mod NUM_PORTS`` for ``k`` from 0 to ``count - 1``.
  The packet is unroutable when the target group is not below the table
  size, the entry is not valid, ``count`` is 0 or above ``NUM_PORTS``, or
  ``base`` is not below ``NUM_PORTS``.
* Target group ``g`` and router field not ``ROUTER_ID.router``: the in-group
  table entry at the router field gives ``valid`` and ``port``. It is
  unroutable when the router field is not below the table size, the entry is
  not valid or ``port`` is not below ``NUM_PORTS``.
* Target group ``g`` and router field equal to ``ROUTER_ID.router``: the
  terminal field is the output port. It is unroutable when the field is not
  below ``NUM_PORTS``.

.. list-table:: Table entries
   :header-rows: 1

   * - table
     - bits
     - fields
   * - group table
     - 16
     - ``[5:0]`` base, ``[11:6]`` count, ``[14:12]`` reserved, ``[15]`` valid
   * - in-group table
     - 7
     - ``[5:0]`` port, ``[6]`` valid

Choice among the candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow hash ``h`` is the XOR of the five bytes of the 40-bit value
``{src, dst}``. The picked offset is ``k0 = (h * count) >> 8``. The output is
the first candidate ``(base + ((k0 + j) mod count)) mod NUM_PORTS``, for
``j`` = 0, 1, and so on, whose bit in ``PORT_VALID`` is set. A flow on a live
link therefore never moves when another link of the entry dies or revives.
The packet is unroutable when no candidate is valid. An in-group or terminal
output whose ``PORT_VALID`` bit is clear is unroutable too.

The chosen port's role must fit the hop: a group table candidate must be a
local or global port, an in-group port a local port, and a terminal output a
terminal port. Any other role makes the packet unroutable.

Output VC
~~~~~~~~~

The output level comes from the hop:

.. list-table:: Output level by position
   :header-rows: 1

   * - position
     - output role
     - output level
   * - any
     - terminal
     - ``La``
   * - destination group, arrived on a terminal port
     - local
     - 0
   * - destination group, arrived on a local or global port
     - local
     - 3
   * - intermediate group
     - local or global
     - 2
   * - source group, arrived on a terminal port
     - local
     - 0
   * - source group
     - global
     - 1
   * - source group, arrived on a local or global port
     - local
     - route error (a second local hop needs a progressive switch)

A packet whose output level, after clamping, is below its arrival level is
dropped with reason route error. The output VC is ``mclass * NUM_LEVELS +
level`` with the header's ``mclass``.

Ordering
~~~~~~~~

Packets that arrive on one input, VC and service class and leave on one
output and VC leave in arrival order. Packets of different service classes on
one input VC may pass each other, because each class has its own queue at the
input. While tables and ``PORT_VALID`` do not change, every packet
of a flow (one ``src``, ``dst``, ``mclass`` and ``sclass``) takes one output.
A bank swap or a change of ``PORT_VALID`` may move a flow, and packets queued
on the old path can then arrive after newer ones, so software must quiesce
ordered traffic toward the groups concerned before either change.

Input checks and drops
----------------------

Every input checks framing and length per VC and counts each event once, in
its input counter for that reason (``IN_COUNTER``). A packet is dropped whole
only while its head has not left the input. Once it has, it is truncated
instead: the input ends it with an error tail, a flit with ``tail`` and
``poison`` set, and discards the packet's remaining flits. The error tail is
the last flit of the packet that the input still holds, marked, or a flit
with all-zero data when none is left.

A packet is open on a VC from its accepted head until its tail. The discard
that follows a drop or a truncation ends at the packet's tail, or at a head on
that VC, which is then taken as a new packet.

.. list-table:: Reasons, in the order they are checked for one flit
   :header-rows: 1

   * - code
     - reason
     - condition
     - action
   * - 0
     - no credit
     - flit on a VC with no credit outstanding
     - flit dropped; a packet open on that VC is truncated
   * - 2
     - head in packet
     - head while a packet is open on that VC
     - open packet truncated; the head is then checked as a new packet
   * - 1
     - orphan flit
     - body or tail flit with no open packet and no discard in progress
     - flit dropped
   * - 3
     - bad length
     - head with length 0 or above 33
     - packet dropped whole
   * - 4
     - bad VC
     - head whose arrival level is not legal for the port's role
     - packet dropped whole
   * - 5
     - class mismatch
     - head whose ``mclass`` differs from its VC's message class
     - packet dropped whole
   * - 8
     - unroutable
     - no valid route, or arrival on a disabled port
     - packet dropped whole
   * - 9
     - route error
     - level rule broken, or a hop that the level table does not allow
     - packet dropped whole
   * - 6
     - short packet
     - tail before the header's length
     - tail forwarded with poison
   * - 7
     - long packet
     - flit number ``length`` is not a tail
     - that flit forwarded as an error tail, the rest discarded
   * - 10
     - poison in
     - tail arriving with poison set
     - forwarded unchanged, counted
   * - 11
     - input timeout
     - a packet open on a VC receives no flit for ``INPUT_TIMEOUT`` cycles
       while the link is up and the partner holds a credit for that VC
     - truncated
   * - 12
     - link down
     - the link goes down with a packet open on a VC
     - truncated
   * - 13
     - drain discard
     - reserved for the dead-link drain, not built
     -
   * - 14
     - ordered dead
     - ordered packet whose flow hash picks a dead link (not built)
     - dropped whole, until software has quiesced the flow and restored
       its path; the next live link would let it overtake older packets
       held beyond the dead link

For one head, the checks in order are bad length, bad VC, class mismatch,
then the route checks; the first failing one is counted. A one-flit packet
(head and tail in one flit) with length 1 is complete. A head with length 1
and no tail is a long packet: it is forwarded with ``tail`` and ``poison``
set. A tail that is both short and poisoned counts as short packet. A poison
bit on a flit that is not a tail is ignored and carried unchanged. The
input timeout is off when ``INPUT_TIMEOUT`` is 0.

A flit without credit also ends the framing of its VC. A tail closes it, and
a head, or a body flit while a packet is open or discarded, starts a discard
up to the next tail or head. Inside a packet that the route checks dropped,
a head is not counted as head in packet, and no other event on its flits is
counted. The input timeout counts consecutive cycles with no flit on the VC
while the partner holds a credit for it, and restarts whenever the partner
holds none. ``IN_COUNTER`` select 16 counts every flit taken while the link
is up, including flits without credit, and select 17 counts heads written to
the buffer. A counted event reaches its counter and ``INT_STATUS`` within
two cycles.

Grants are conservative near the limits. ``committed`` also counts the flits
in the input pipeline (up to three cycles), only one VC is granted per cycle
while the total or the shared count is within ``NUM_VCS`` of
``IBUF_DEPTH``, and grants pause for two cycles after a reservation change or
a link-down.

Outputs send what the inputs forward. An output never drops a flit while its
link is up. When its link goes down with a packet open on an output VC, the
output discards that packet's remaining flits as they arrive, counted in
``OUT_COUNTER`` select 2, and frees the VC.

Sharing an output
-----------------

Every place where packets of several inputs or service classes meet is an
arbitration point: the input's row bus, the subswitch that hands out a
column VC, and the output port. All three follow the rules below, so the
shares seen at an output are set by the class weights and by the number of
inputs competing, not by where the inputs sit in the tile array. A packet
that wins a VC at any point holds it until its tail.

Service classes and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header's 2-bit ``sclass`` names one of four service classes. Class
``c`` has the weight ``W[c]``, byte ``c`` of ``CLASS_WEIGHT``, in flits. The
reset weights are 8, 4, 2 and 1 for classes 0 to 3. A weight of 0 is served
as 1.

Each arbitration point keeps a deficit ``D[c]`` per class, in flits, which
is 0 after reset. The deficit rule is:

#. Every flit of class ``c`` that passes the point subtracts 1 from
   ``D[c]``, head and tail included.
#. Among heads that compete for one VC, or for one output, a head of a class
   with ``D[c] > 0`` goes before a head of a class with ``D[c] <= 0``.
   Among heads of equal standing the choice is round robin.
#. A class is active at a point while it has a head waiting there or a flit
   passing. Whenever no active class has ``D[c] > 0``, every active class
   adds ``W[c]`` to ``D[c]`` before the next choice, and every class that is
   not active drops a positive ``D[c]`` to 0, so an idle class saves up
   nothing.

A packet that has started keeps its VC to the tail even when its class runs
out of deficit, so ``D[c]`` can fall to -32. What it overdraws is paid back
in the next rounds. For example, with weights 8 and 1 and 8-flit packets on
both classes, class 0 starts one packet per round and class 1 one packet in
eight rounds, which is 8:1 over time.

The result at an output is this. While flits of a set ``S`` of classes are
waiting for the output, class ``c`` in ``S`` receives ``W[c] / (sum of W
over S)`` of the flits the output sends. Within a class, every input that
keeps packets waiting for the output receives an equal share, whatever row,
column, arrival VC or output VC it uses. Over 100,000 cycles of a backlogged
hotspot each share is within 5% of these values, relative.

The router can only weight what the link partner hands it. Credits are per
VC, so a partner that filled a VC's credits with low-class packets would
hold back its own high class. The partner therefore keeps one queue per VC
and class, and chooses the next packet for a VC by the same deficit rule
with the weights programmed in the router it sends to (see "Rules that bind
the link partner").

Wait and escalation
~~~~~~~~~~~~~~~~~~~

A packet waits at up to three arbitration points on its way: in its input
queue (input, arrival VC and service class), in its row-buffer queue (input,
tile and arrival VC) and in its column-buffer queue (row, output and output
VC). At each point its head's wait runs from the cycle it reaches the front
of that queue until it is granted there, whatever it waits for: a buffer
slot, a VC held by another packet, a downstream credit or a lost
arbitration.

When the wait at a point reaches ``AGE_THRESHOLD`` cycles the head is
escalated there. An escalated head goes before every request that is not
escalated, whatever the class deficits and shares, and escalated heads among
themselves are served round robin. The packet that holds the VC the
escalated head waits for (the input's lock on its arrival VC, the column VC
or the output VC) is lifted to the same standing at that point until its
tail. Flits of escalated and lifted packets are charged to their class like
any other.

The wait of a head as a whole runs from reaching the front of its input
queue to leaving on ``tx``. With ``AGE_THRESHOLD`` at or above the longest
wait of fair service, and the output's downstream returning credits without
stalling, no head waits more than ``AGE_THRESHOLD + 64`` cycles as a whole.
Escalation cannot bound a wait that fair service already exceeds. With a
lower threshold many heads would be escalated at once and would wait for
each other in round robin, so the register refuses any value below
``AGE_THRESHOLD_MIN``.

``AGE_THRESHOLD_MIN`` is the longest fair-share wait of one service class
at one output with 33-flit packets, rounded up to a multiple of 64:

.. list-table:: Derivation of ``AGE_THRESHOLD_MIN``
   :header-rows: 1

   * - term
     - cycles
   * - one 33-flit packet of each of the other 62 inputs
     - 2,046
   * - the rest of this input's own previous packet, still in the router
     - 33
   * - lead that the flit deficits with carry-over allow another row, one
       packet
     - 33
   * - pipeline from the queue front to ``tx`` at zero load, at most
     - 16
   * - total
     - 2,128
   * - ``AGE_THRESHOLD_MIN``, rounded up
     - 2,176

When several classes wait for one output, class ``c`` is served at
``W[c] / (sum of W)`` of the link, and its fair-share wait stretches by the
inverse of that fraction. Software that wants the class weights to hold
under heavy load sets ``AGE_THRESHOLD`` to at least
``2,128 x (sum of W) / W[c]`` for the lowest-weight class in use. The reset
value, 32,768, covers the reset weights (2,128 x 15 = 31,920).

The tests measure the wait at the pins, from the later of the head's
arrival on ``rx`` and the departure on ``tx`` of the tail of the previous
packet of the same input, arrival VC and class, to the head's departure on
``tx``. That start is never earlier than the true one, so the measured wait
never exceeds the true wait.

Performance
-----------

Latency and throughput figures are measured at the pins. A head flit
presented on ``rx`` in cycle ``t`` and sent on ``tx`` in cycle ``t + n`` has
a latency of ``n`` cycles.

.. list-table:: Targets
   :header-rows: 1

   * - figure
     - target
   * - zero-load head latency, any input to any output
     - at most 16 cycles
   * - uniform random 8-flit packets on all 64 ports, ideal downstream
       credits
     - at least 0.87 flits accepted per port per cycle
   * - 63-to-1 hotspot over 100,000 cycles, share of each input
     - within 5% of 1/63, relative
   * - the same with every input offering the four classes, weights 8:4:2:1,
       share of each class
     - within 5% of its weight over the sum of the weights, relative
   * - longest wait of any head, at the reset ``AGE_THRESHOLD`` and at
       ``AGE_THRESHOLD_MIN``
     - at most ``AGE_THRESHOLD + 64`` cycles

Every stage moves one flit per cycle per input and per output, and a head
can follow a tail on the next cycle on one output VC.

Management interface
--------------------

The APB4 completer has a 16-bit byte address and 32-bit data. Every access
takes at least one wait state, and ``apb_pready`` stays low while the
register block is in reset, so a transfer that starts in the first cycles
after ``rst_n`` rises completes once the block is out of reset. A write with
``apb_pstrb`` other than ``4'hF``, a write to a read-only register, an
access to an unmapped address or to a port or VC that the build does not
have, and a refused write all complete with ``apb_pslverr`` set and change
nothing. Reads of unmapped addresses return 0.

Register map
~~~~~~~~~~~~

``p`` is a port number and ``v`` a VC number. Per-port per-VC registers keep
a stride of eight VCs in both builds.

.. list-table:: Registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x4B4C5652``
     - block identifier
   * - ``0x0004``
     - ``PARAMS``
     - RO
     - build
     - ``[7:0]`` ports, ``[15:8]`` VCs, ``[31:16]`` ``IBUF_DEPTH``
   * - ``0x0008``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` adaptive enable (no effect yet); ``[8]`` bank swap, write 1 to
       flip the active bank, reads 0
   * - ``0x000C``
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` active bank
   * - ``0x0010``
     - ``ROUTER_ID``
     - RW
     - 0
     - ``[9:0]`` group, ``[21:16]`` router
   * - ``0x0014``
     - ``FIELD_WIDTHS``
     - RW
     - ``0x000A0504``
     - ``[2:0]`` ``tw``, ``[10:8]`` ``rw``, ``[19:16]`` ``gw``; a write with
       ``tw`` or ``rw`` above 6, ``gw`` above 10 or a sum above 20 is
       refused
   * - ``0x0018``
     - ``INPUT_TIMEOUT``
     - RW
     - 4096
     - ``[15:0]`` cycles, 0 turns the timeout off
   * - ``0x0020``
     - ``INT_STATUS``
     - W1C
     - 0
     - ``[15:0]`` bit ``r`` is set when any input counts reason ``r``
   * - ``0x0024``
     - ``INT_ENABLE``
     - RW
     - 0
     - ``[15:0]``
   * - ``0x0050``
     - ``CLASS_WEIGHT``
     - RW
     - ``0x01020408``
     - byte ``c`` is the weight of service class ``c`` in flits, 0 served
       as 1
   * - ``0x0054``
     - ``AGE_THRESHOLD``
     - RW
     - 32,768
     - ``[15:0]`` cycles of wait before a head is escalated,
       ``AGE_THRESHOLD_MIN`` (2,176) to 65,535; a write below the minimum is
       refused
   * - ``0x0030``, ``0x0034``
     - ``PORT_VALID``
     - RW
     - all ones
     - ports 31:0, then 63:32; a clear bit removes the port from routing
   * - ``0x0040 + 4k``
     - ``PORT_ROLE``
     - RW
     - 0
     - ``k`` = 0 to 3, port ``16k + i`` in bits ``[2i+1:2i]``
   * - ``0x1000 + 4(8p + v)``
     - ``ALLOTMENT``
     - RW
     - ``IBUF_DEPTH / NUM_VCS``
     - ``[8:0]`` credits granted at most on input ``p`` VC ``v``, 2 to
       ``IBUF_DEPTH``; a write that leaves the port's sum above
       ``IBUF_DEPTH`` is refused
   * - ``0x1800 + 4(8p + v)``
     - ``RESERVATION``
     - RW
     - 2
     - ``[8:0]`` buffer slots reserved for input ``p`` VC ``v``, at most
       ``IBUF_DEPTH``
   * - ``0x2000 + 4(8p + v)``
     - ``DS_ALLOTMENT``
     - RW
     - ``IBUF_DEPTH / NUM_VCS``
     - ``[8:0]`` downstream allotment of output ``p`` VC ``v``, 0 to 256,
       for the congestion estimate (not used yet)
   * - ``0x4000 + 4i``
     - ``GROUP_TABLE``
     - WO
     - undefined
     - entry ``i`` of the inactive bank of every input; reads return 0
   * - ``0x6000 + 4i``
     - ``INGROUP_TABLE``
     - WO
     - not valid
     - entry ``i`` of the inactive bank of every input; reads return 0
   * - ``0x8000 + 0x80p + 4s``
     - ``IN_COUNTER``
     - RO
     - 0
     - input ``p``: ``s`` = 0 to 15 the count of reason ``s``, 16 flits
       received, 17 packets received (heads accepted)
   * - ``0xA000 + 0x80p + 4s``
     - ``OUT_COUNTER``
     - RO
     - 0
     - output ``p``: ``s`` = 0 flits sent, 1 packets sent (heads), 2 flits
       discarded at link down

Counters are 32 bits and wrap. Group table entries that no packet looks up
need not be written, and entries never written read as undefined in a
lookup. In-group entries reset to not valid in both banks.

Tables and bank swap
~~~~~~~~~~~~~~~~~~~~

Software writes table entries into the inactive bank. Each write reaches
every input's copy on the same cycle. A write of 1 to ``CTRL[8]`` flips the
active bank for all inputs on one cycle. A head takes the bank that is
active in the cycle of its lookup, and every lookup for that packet uses it.
Writes and the swap take effect in the order of their APB transfers.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table:: Outcomes of simultaneous requests
   :header-rows: 1

   * - case
     - outcome
   * - APB write to a table entry during a lookup of that entry
     - the write goes to the inactive bank and the lookup reads the active
       bank, so the lookup sees the old entry
   * - bank swap in the cycle of a lookup
     - a lookup in the cycle the swap takes effect or later uses the new
       bank; one before uses the old bank, and its packet keeps it
   * - credit return and flit sent on one VC in one cycle
     - both count, the counter does not change
   * - two heads for one output VC
     - one wins and owns the VC until its tail, the other waits; the order
       between them is free
   * - reservation or allotment change under traffic
     - takes effect for the next grant decision; credits already granted
       stay valid, and the buffer never overflows because of the total
       check
   * - heads of several inputs or classes for one VC or one output
     - the deficit rule decides between classes, and the inputs of one
       class get equal shares over time; the order of any two packets is
       free
   * - two escalated heads for one VC or one output
     - served round robin; the order between them is free
   * - a ``CLASS_WEIGHT`` write under traffic
     - the new weights are added at the next refill of each point; deficits
       already held are kept
   * - an ``AGE_THRESHOLD`` write under traffic
     - waits already counted are kept and compared with the new value from
       the next cycle, so a lower value can escalate waiting heads at once
   * - ``INT_STATUS`` write-one-to-clear in the cycle a new event sets
       the same bit
     - the bit stays set

Interrupts
~~~~~~~~~~

``INT_STATUS[r]`` is set when any input counts an event of reason ``r``.
``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero.

Resets
------

The global reset ``rst_n`` clears all state: registers take their reset
values, counters clear, buffers empty and every link goes down. ``ready``
rises once the reset synchronizer releases the logic, two to three cycles
after ``rst_n`` rises. Until then no port takes a flit or a credit and APB
waits. The group table keeps undefined contents across a reset.

A port reset, which quiesces one port under traffic, belongs to the fault
and drain controller and is not built yet. When it is built, ``ready`` of the
port will stay low for a programmed minimum time, at least the link round
trip plus the partner's response time, so that flits and credits still in
flight from before the reset cannot reach the restarted link.

Rules that bind the link partner
--------------------------------

A sender that carries several service classes on one VC keeps one queue
per VC and class. When a VC is free for a new packet, it chooses the next
packet for that VC among the class queues that hold one by the deficit rule
of "Service classes and weights", with its own deficit per VC and class and
the ``CLASS_WEIGHT`` values of the router it sends to. Credits are per VC,
so the router's own class weighting can only share out what the partner
offers on that VC.
