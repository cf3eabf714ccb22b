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
by the output, credits granted by the input, the input's packet state and
output VC ownership. A discard in progress therefore ends at any link-down,
and a body flit that arrives after the link comes back is an orphan. When the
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
levels 1 and 2, local ports take every level. A disabled port takes every
level, so its heads pass the bad-VC check and, after the class check, are
dropped as unroutable.

Routing function
----------------

Routing is decided per packet, from the head, at the input. With adaptive
routing off (``CTRL[0]`` = 0) the output port and VC are a function of the
header, the arrival port and VC, the registers, the dead-link vector and the
active table bank. With adaptive routing on, the output of some packets also
depends on the congestion estimates and on a random intermediate group, and
the reference model checks the packet against its set of legal outputs
(Adaptive routing, below).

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

A port is live when its bit in ``PORT_VALID`` is set and its bit in the
dead-link vector (``LINK_DEAD``) is clear. Ports that are not live are never
chosen, neither as minimal nor as non-minimal candidates.

The flow hash ``h`` is the XOR of the five bytes of the 40-bit value
``{src, dst}``. The picked offset is ``k0 = (h * count) >> 8``. Ordered
packets, and every packet while adaptive routing is off, take the first
candidate ``(base + ((k0 + j) mod count)) mod NUM_PORTS``, for ``j`` = 0, 1,
and so on, that is live. A flow on a live link therefore never moves when
another link of the entry dies or revives. An ordered packet whose hashed
candidate (``j`` = 0) has its ``LINK_DEAD`` bit set is dropped whole with
reason ordered dead instead, because the next live link would let it overtake
older packets of its flow held beyond the dead link. A candidate whose
``PORT_VALID`` bit alone is clear is skipped as before.

An unordered packet with adaptive routing on takes the live candidate with
the lowest congestion estimate, and among equal estimates the one with the
lowest port number. The estimates are those of the cycle of the table lookup.

The packet is unroutable when no candidate is live. An in-group or terminal
output that is not live is unroutable too.

The chosen port's role must fit the hop: a group table candidate must be a
local or global port, an in-group port a local port, and a terminal output a
terminal port. Any other role makes the packet unroutable.

Ports that are down
~~~~~~~~~~~~~~~~~~~

A port is down while its ``LINK_DEAD`` bit is set, and while it is in a port
reset, from the cycle its ``ready`` falls to the cycle it rises again. A down
port is treated as if its ``PORT_VALID`` bit were clear, with one exception
for ordered packets. An ordered packet routed by the group table whose hashed
candidate (``j`` = 0 above) is down is dropped whole with reason ordered dead.
Taking the next live link would let it overtake older packets of its flow
that are still held beyond the down port. Unordered packets take the next
live candidate. An in-group or terminal route has a single candidate, so a
packet whose in-group or terminal output is down is unroutable, ordered or
not. Ordered flows whose hashed candidate is live are not affected.

A port's down state reaches the route lookup of every input at most 4 cycles
after ``LINK_DEAD`` is set or ``ready`` falls. A head looked up before that
can still be routed to the port, and its packet is discarded at the output in
drain mode.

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

Adaptive routing
~~~~~~~~~~~~~~~~

With adaptive routing on, a packet takes a UGAL decision between its minimal
output and one non-minimal output when all of the following hold:

* ``ordered`` and ``nonminimal`` are clear,
* the packet is not in its destination group (``dg != g``), so intra-group
  and same-router packets always stay minimal,
* it arrived on a terminal port (the source router), or on a local port at
  level 0 (the first local hop of the source group, the progressive
  re-evaluation),
* its minimal route is neither unroutable nor a route error,
* the input holds a usable non-minimal candidate (below).

Every other packet is routed minimally as in the sections above. Whether
adaptive routing is on is taken in the cycle of the head's lookup.

The non-minimal candidate is drawn before the packet arrives. Each input
holds two pre-drawn intermediate groups, each with its group table entry and
one link of that entry, and the two groups are always distinct. It draws a
new one, replacing the two in turn, in every cycle in which it makes no
table lookup for a head. From two 16-bit pseudo-random values ``r1`` and
``r2``, ``I = (r1 * GROUP_COUNT) >> 16`` and the link offset is
``k = (r2[7:0] * count) >> 8``, giving port ``pn = (base + k) mod
NUM_PORTS``. A draw that gives ``I == g``, equals the other held group, or
has an entry that fails the checks of the group table is thrown away. A bank
swap throws away both held draws. A head takes, of the draws held in the
cycle of its lookup, the first one whose ``I`` is not ``dg``, and the
candidate is usable when the draw is from the head's bank, ``I != dg``, ``pn`` is live,
and the role of ``pn`` is local or global. The model cannot predict ``I``,
so it accepts any ``I`` below ``GROUP_COUNT`` other than ``g`` and ``dg``
whose entry contains the output port.

The decision compares hop-weighted estimates. Let ``pm`` be the minimal
output (chosen as in the previous section), ``qm`` and ``qn`` the estimates
of ``pm`` and ``pn``, and

* ``Hm`` = 2 when ``pm`` is a global port and 3 when it is local,
* ``Hn`` = 4 when ``pn`` is a global port and 5 when it is local.

The packet goes non-minimal when ``qm * Hm > qn * Hn + UGAL_BIAS``, and
stays minimal otherwise (a tie stays minimal). A packet that goes
non-minimal leaves on ``pn`` with ``nonminimal`` set and ``inter_group`` =
``I`` in its header, all other header bits unchanged. Its output level is 1,
except at the source router toward a local ``pn``, where it is 0. It then
follows the level table, so that its later hops are routed toward ``I``
while it is in the source group.

At the first local hop the minimal output is a global port, because a second
local hop is a route error for a minimal packet. A progressive switch there
may leave on a local ``pn`` at level 1, the one second local hop that the
level table allows.

The compare is made as the head is enqueued in the input buffer, in the
cycle before its write, three cycles after the head is presented on ``rx``,
with the estimates of that moment. The output it picks is then fixed, and a
queued packet keeps it even when that output dies before the packet leaves.
The estimates that a compare in cycle ``T`` uses are the filter values ``F``
of cycle ``T - 3`` (Congestion estimate, below). The minimal output itself, including the
least congested choice among parallel links, is fixed at the lookup.

Each input counts the packets that it queued non-minimally after a decision
of its own in ``IN_COUNTER`` select 18. Packets that arrive with
``nonminimal`` set are not counted.

.. list-table:: Examples (``UGAL_BIAS`` = 0)
   :header-rows: 1

   * - arrival
     - ``pm``, ``qm``
     - ``pn``, ``qn``
     - compare
     - output
   * - terminal, level 0
     - global, 40
     - global, 10
     - 80 > 40
     - ``pn`` at level 1, non-minimal
   * - terminal, level 0
     - local, 20
     - local, 12
     - 60 > 60 fails
     - ``pm`` at level 0
   * - local, level 0, minimal
     - global, 63
     - local, 20
     - 126 > 100
     - ``pn`` at level 1, non-minimal
   * - local, level 0, ordered
     - global, 63
     - any
     - not made
     - ``pm`` at level 1

Congestion estimate
~~~~~~~~~~~~~~~~~~~

Every output ``o`` has a 6-bit estimate ``q(o)`` of its load, seen by every
input. The raw load in cycle ``t`` is

``L(t) = sum over v of max(0, DS_ALLOTMENT(o, v) - C(o, v)) + B(o)``

where ``C(o, v)`` is the output's credit counter for VC ``v`` and ``B(o)``
the number of flits held in the output's column buffers. A credit pulse on
``tx_credit`` in cycle ``t`` is in ``C`` from cycle ``t + 2``, and a flit
sent on ``tx`` in cycle ``t`` has left ``C`` in cycle ``t - 1``. With the link down
``C`` is 0, so an output whose link is down reads as fully loaded.

A first-order low-pass filter with shift ``s = CONG_CTRL[3:0]`` keeps a
value ``F`` with 15 fraction bits. It is 0 after reset and is updated every
cycle as

``F(t + 1) = F(t) - (F(t) >> s) + (L(t - 4) << (15 - s))``

so ``F >> 15`` settles exactly at a constant ``L``, and with ``s`` = 0
``F(t) >> 15 = L(t - 5)``. The estimate is

``q(t) = min(63, (F(t) >> 15) >> CONG_CTRL[11:8])``

A compare in cycle ``T`` uses ``q(T - 3)`` for every output, so a change of
load reaches a decision at most 8 cycles after it enters ``F``, as required,
and in fact after 3. Estimates are not visible at the pins or over APB. A
test reads them through decisions: with ``s`` = 0, ``UGAL_BIAS`` = 0 and
scale 0, a raw load step in cycle ``t`` changes the decisions compared from
cycle ``t + 8`` on.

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
     - flit dropped; each such flit is one event and starts no discard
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
     - flit that reaches an output in drain mode, counted per output and VC
       at the output (see Link faults and port reset)
     - flit discarded
   * - 14
     - ordered dead
     - ordered packet whose flow hash picks a port that is down
     - packet dropped whole
   * - 15
     - port reset flush
     - packet whose tail sits in the input buffer, without poison, when a
       port reset flushes the buffer (see Port reset)
     - packet dropped, or truncated in a row buffer if its head has left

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
link is up and it is not in drain mode. When its link goes down with a packet
open on an output VC, the output discards that packet's remaining flits as
they arrive, counted in ``OUT_COUNTER`` select 2, and frees the VC. A packet
is open on an output VC from the pick of its head. Up to 3 picked flits have
not yet reached ``tx``, so a packet whose head was picked but not sent when
the link goes down is discarded whole. Drain
mode, entered at a link death or a port reset, is described under Link faults
and port reset.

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

At the output, a column buffer queue can hold heads of several classes, and
only its front can be served. Rule 3 therefore reads as follows there. The
refill still comes when no active class has ``D[c] > 0``, but every class
with a head anywhere in a column buffer queue, at its front or behind
another flit, takes part in it. Its ``D[c]`` becomes the smaller of
``D[c] + W[c]`` and ``W[c]``. A class with no head at the output
drops a positive ``D[c]`` to 0, and a negative ``D[c]`` rises by ``W[c]``
at each refill, to 0 at most. For example, with weights 8 and 1, a class-1
head queued behind two class-0 packets of its row keeps ``D[1] = 1`` over
the refills that class 0 takes meanwhile and goes first once it reaches the
front. A class-1 packet of 4 flits leaves ``D[1] = -3``, which three
refills pay back even while the next class-1 packet has not reached the
output.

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
VC). Its head's wait runs from the cycle it reaches the front of its input
queue until it leaves on ``tx``, whatever it waits for: a buffer slot, a VC
held by another packet, a downstream credit, a lost arbitration, or the
packets ahead of it in a row or column buffer. The wait travels with the
head, so a head that reached ``AGE_THRESHOLD`` cycles at one point is
escalated at every later point from the cycle it reaches the front there.
A head is also escalated at a point once it has waited ``AGE_THRESHOLD``
cycles at that point alone.

An escalated head goes before every request that is not escalated, whatever
the class deficits and shares. Escalated heads among themselves are served
round robin, except at the output, which gives a link VC to escalated heads
in the order they escalated. Where the next owner of a VC has already been chosen
and is not escalated, an escalated head that waits for that VC takes its
place. The packet that holds the VC the escalated head waits for (the
input's lock on its arrival VC, the column VC or the output VC) is lifted to
the same standing at that point until its tail. A packet that holds a lifted
column VC is escalated at the output as well, so that it gets the output VC
next and frees the column VC, and it keeps the top standing at the output
until its tail leaves there, also after the escalated head has taken the
column VC. Flits of escalated and lifted packets are
charged to their class like any other.

With ``AGE_THRESHOLD`` at or above the longest wait of fair service, and the output's downstream returning credits without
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

The tests measure a head's wait inside the testbench, from the row buses
and the pins. The start they take is never later than the cycle the head
reaches the front of its input queue, so a measured wait is never below the
true wait, and a test that passes shows that no head of its run waited
longer than the bound. The verification document gives the start ("Head
waits").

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
can follow a tail on the next cycle on one output VC. The one exception is
a packet that waits for its output VC behind a packet of the same input
(the DR-2 case). The owner streams at one flit per cycle, and the waiting
packet may lose one cycle when it starts, so a 33-flit follower takes at
most 34 cycles from its head to its tail on the link.

Management interface
--------------------

The APB4 completer has a 16-bit byte address and 32-bit data. Every transfer
runs through the same fixed sequence in the register block and completes in
the eighth cycle of its access phase, so ``apb_pready`` is low for seven
cycles and high for one. ``apb_pready`` stays low while the register block is
in reset, so a transfer that starts in the first cycles after ``rst_n`` rises
completes once the block is out of reset. A write with ``apb_pstrb`` other
than ``4'hF``, a write to a read-only register, an access to an unmapped
address or to a port or VC that the build does not have, and a refused write
all complete with ``apb_pslverr`` set and change nothing. Reads of unmapped
addresses return 0.

Register map
~~~~~~~~~~~~

``p`` is a port number and ``v`` a VC number. Per-port per-VC registers keep
a stride of eight VCs in both builds. Registers that hold one bit per port
take ports 31:0 at the lower address and ports 63:32 at the higher one. The
reduced build has no higher word, so an access to it completes with
``apb_pslverr``. Bits that a register does not name read 0 and ignore
writes.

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
     - ``[0]`` adaptive enable. ``[1]`` counter reads clear: while set, a
       counter read also clears the counter it returns. ``[8]`` bank swap:
       write 1 to flip the active bank, reads 0.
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
     - ``[2:0]`` ``tw``, ``[10:8]`` ``rw``, ``[19:16]`` ``gw``. A write with
       ``tw`` or ``rw`` above 6, ``gw`` above 10 or a sum above 20 is
       refused.
   * - ``0x0018``
     - ``INPUT_TIMEOUT``
     - RW
     - 4096
     - ``[15:0]`` cycles, 0 turns the timeout off
   * - ``0x001C``
     - ``CONG_CTRL``
     - RW
     - ``0x00000002``
     - ``[3:0]`` filter shift ``s``, ``[11:8]`` scale, the right shift from
       load to estimate
   * - ``0x0020``
     - ``INT_STATUS``
     - W1C
     - 0
     - ``[18:0]`` interrupt causes, see Interrupts
   * - ``0x0024``
     - ``INT_ENABLE``
     - RW
     - 0
     - ``[18:0]`` one enable per cause
   * - ``0x0028``
     - ``UGAL_BIAS``
     - RW
     - 0
     - ``[7:0]`` bias added to the non-minimal side of the UGAL compare
   * - ``0x002C``
     - ``GROUP_COUNT``
     - RW
     - 1024 (16)
     - ``[10:0]`` number of groups over which intermediate groups are
       drawn, 2 to the group table size; a write outside that range is
       refused
   * - ``0x0030``, ``0x0034``
     - ``PORT_VALID``
     - RW
     - all ones
     - one bit per port, a clear bit removes the port from routing
   * - ``0x0038``
     - ``VTIME_SCALE``
     - RW
     - 63
     - ``[6:0]`` virtual-time scale, the amount by which an input's virtual
       stamp for an output advances per flit it sends there, 1 to 127; a
       write of 0 is refused. The arbiters of this release do not rank by
       virtual time yet, so the value is stored and read back and has no
       other effect
   * - ``0x0040 + 4k``
     - ``PORT_ROLE``
     - RW
     - 0
     - ``k`` = 0 to 3, port ``16k + i`` in bits ``[2i+1:2i]``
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
   * - ``0x0058``
     - ``WATCHDOG``
     - RW
     - 0
     - ``[19:0]`` credit-starved cycles after which an output's link is
       declared dead, 0 turns the watchdog off
   * - ``0x005C``
     - ``RESET_MIN_TIME``
     - RW
     - 512
     - ``[15:0]`` minimum cycles that ``ready`` stays low in a port reset
   * - ``0x0060``, ``0x0064``
     - ``PORT_RESET``
     - RW
     - 0
     - one bit per port, a set bit holds the port in reset
   * - ``0x0068``, ``0x006C``
     - ``LINK_DEAD``
     - RW1P
     - 0
     - one bit per port, set while the port's link is declared dead. Writing
       1 to a bit re-enables that port, writing 0 has no effect.
   * - ``0x0070``, ``0x0074``
     - ``DRAIN_DONE``
     - RO
     - 0
     - one bit per port, set while the port's drain is complete
   * - ``0x0078``, ``0x007C``
     - ``RESET_DONE``
     - RO
     - 0
     - one bit per port, set while the port's link-facing state is reset
       and the port waits for release
   * - ``0x1000 + 4(8p + v)``
     - ``ALLOTMENT``
     - RW
     - ``IBUF_DEPTH / NUM_VCS``
     - ``[8:0]`` credits granted at most on input ``p`` VC ``v``, 2 to
       ``IBUF_DEPTH``. A write outside that range is refused (below 2 or
       above ``IBUF_DEPTH``), and so is a write that leaves the port's sum
       above ``IBUF_DEPTH``.
   * - ``0x1800 + 4(8p + v)``
     - ``RESERVATION``
     - RW
     - 2
     - ``[8:0]`` buffer slots reserved for input ``p`` VC ``v``, at most
       ``IBUF_DEPTH``. A write outside that range is refused (above
       ``IBUF_DEPTH``)
   * - ``0x2000 + 4(8p + v)``
     - ``DS_ALLOTMENT``
     - RW
     - ``IBUF_DEPTH / NUM_VCS``
     - ``[8:0]`` downstream allotment of output ``p`` VC ``v``, 0 to 256,
       for the congestion estimate. A write outside that range is refused
       (above 256)
   * - ``0x4000 + 4i``
     - ``GROUP_TABLE``
     - WO
     - undefined
     - entry ``i`` of the inactive bank of every input, reads return 0
   * - ``0x6000 + 4i``
     - ``INGROUP_TABLE``
     - WO
     - not valid
     - entry ``i`` of the inactive bank of every input, reads return 0
   * - ``0x8000 + 0x80p + 4s``
     - ``IN_COUNTER``
     - RC
     - 0
     - counter ``s`` = 0 to 18 of input ``p``, see Counters
   * - ``0xA000 + 0x80p + 4s``
     - ``OUT_COUNTER``
     - RC
     - 0
     - counter ``s`` = 0 to 4 of output ``p``, see Counters
   * - ``0xC000 + 0x100p + 0x20k + 4v``
     - ``VC_COUNTER``
     - RC
     - 0
     - counter kind ``k`` = 0 to 4 of port ``p`` and VC ``v``, see Counters

Access RW1P means that a write of 1 to a bit sends a one-cycle request and
the bit reads the state. Access RC means that a read returns the counter and
a write of any value clears it.

Group table entries that no packet looks up need not be written, and
entries never written read as undefined in a lookup. With adaptive routing
on, the draw of intermediate groups looks up every entry below
``GROUP_COUNT``, so software must write all of them (an invalid entry is a
correct way to exclude a group) before it sets ``CTRL[0]``. In-group entries
reset to not valid in both banks.

The fault and drain controller owns the meaning of ``WATCHDOG``,
``RESET_MIN_TIME``, ``PORT_RESET``, ``LINK_DEAD``, ``DRAIN_DONE`` and
``RESET_DONE``. The register block only stores the first three and shows the
controller's status bits in the last three.

Counters
~~~~~~~~

Every port has 64 counters in the full build (34 in the reduced build), kept
in a small RAM in its tile. All counters are 32 bits wide and wrap from
``0xFFFFFFFF`` to 0. Nothing saturates and nothing raises an interrupt on a
wrap, so software takes differences modulo 2^32. At 450 MHz a counter that
counts every cycle wraps after about 9.5 s, so it must be read at least that
often.

.. list-table:: Per-port input counters, ``IN_COUNTER`` select ``s``
   :header-rows: 1

   * - ``s``
     - counts
   * - 0 to 15
     - events of reason ``s``, see Input checks and drops. Select 13 stays
       0, because drain discards are counted only at the output
       (``OUT_COUNTER`` select 3, ``VC_COUNTER`` kind 4)
   * - 16
     - flits received while the link is up, including flits without credit
   * - 17
     - packets received (heads written to the input buffer)
   * - 18
     - packets sent non-minimally by this input's adaptive decision

.. list-table:: Per-port output counters, ``OUT_COUNTER`` select ``s``
   :header-rows: 1

   * - ``s``
     - counts
   * - 0
     - flits sent
   * - 1
     - packets sent (heads)
   * - 2
     - flits discarded because the link went down
   * - 3
     - flits discarded by a drain
   * - 4
     - stall cycles, in which at least one VC of the output stalls

.. list-table:: Per-VC counters, ``VC_COUNTER`` kind ``k`` of port ``p``, VC ``v``
   :header-rows: 1

   * - ``k``
     - counts
   * - 0
     - flits that input ``p`` discarded on VC ``v``, for any reason
   * - 1
     - flits that output ``p`` sent on VC ``v``
   * - 2
     - packets that output ``p`` sent on VC ``v``
   * - 3
     - stall cycles of output ``p`` VC ``v``
   * - 4
     - flits that output ``p`` discarded on VC ``v``, at link down or in a
       drain

An output VC stalls in a cycle when its link is up, a flit for that VC waits
at the front of one of the output's column buffers, and the output's credit
counter for that VC is zero. The sum of the per-VC stall counts of a port
is therefore at least its port stall count, and larger when several VCs
stall at once.

A flit is sent (select 0 and kind 1) when it is on ``tx[p]`` in a cycle in
which ``ready[p]`` and ``partner_ready[p]`` are both high, which is when the
partner takes it. Every such flit counts once, the error tails included,
both those that end a truncated packet from an input and those that the
output sends at a death. A packet is sent (select 1 and kind 2) when its head
is sent, so an error tail is never a packet. A flit that does not reach the
wire is never sent. The output discards it instead and counts it in select 2
(link down) or select 3 (drain), and in kind 4. This includes a flit that is
already in the output's link register when the link goes down.

Input flits discarded on a VC (kind 0) count each flit that the input did not
write to its buffer: flits without credit, flits of packets dropped whole,
and the flits discarded after a truncation. They also count the flits that a
port-reset flush removes from the buffer. The error tail that ends a
truncated packet is written, so it is not a discard. Reason counters count
events instead, one per packet dropped or truncated. For example a 5-flit
packet with a bad length adds 1 to ``IN_COUNTER`` select 3 and 5 to kind 0
of its VC.

A read of a counter takes a snapshot of it in the read's sample cycle, which
is the fourth cycle of the access phase. The value returned holds every event
that reached the counter before the sample cycle, and an event in the sample
cycle or later is held for the next read. A write to a counter clears it in
the sample cycle of the write in the same way: events before it are lost,
and an event in the sample cycle or later is kept. With ``CTRL[1]`` set, a
read clears the counter in its own sample cycle, so every event is returned
by exactly one read. Software that needs exact totals under traffic should
use this mode, because a read followed by a separate clear loses the events
between the two. Counters clear at the global reset and keep their values
through a port reset.

Tables and bank swap
~~~~~~~~~~~~~~~~~~~~

Software writes table entries into the inactive bank. Each write reaches
every input's copy on the same cycle. A write of 1 to ``CTRL[8]`` flips the
active bank for all inputs on one cycle. A head takes the bank that is
active in the cycle of its lookup, and every lookup for that packet uses it.
Writes and the swap take effect in the order of their APB transfers.

The swap takes effect at a fixed cycle, seen at the pins. Let ``P`` be the
cycle in which ``apb_pready`` is high for the write that sets ``CTRL[8]``. A
head flit presented on ``rx`` in cycle ``P - 1`` or later is routed by the new
bank, and one presented in cycle ``P - 2`` or earlier by the old bank. Every
other flit of a packet follows its head. A head that is dropped at the input
by its own checks is not looked up at all. For example, with a transfer whose
access phase starts in cycle 100, the completer holds ``apb_pready`` high in
cycle 107, the eighth cycle of the access phase, and heads on ``rx`` from
cycle 106 on take the new bank.

The routing registers reach the inputs one cycle later than the swap. These
are ``ROUTER_ID``, ``FIELD_WIDTHS``, ``GROUP_COUNT``, ``PORT_VALID``,
``PORT_ROLE`` and the adaptive enable in ``CTRL[0]``. With ``P`` defined as
above for the write, a head presented on ``rx`` in cycle ``P`` or later is
routed and checked with the new value, and one presented in cycle ``P - 1``
or earlier with the old value. In the example, heads from cycle 107 on see a
new ``PORT_ROLE``. Because two APB transfers are at least eight cycles apart,
a routing register write followed by a swap still takes effect first.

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
     - at the output the head that escalated first gets the link VC first,
       and heads that escalate in the same cycle go in row order; elsewhere
       they are served round robin and the order between them is free
   * - a ``CLASS_WEIGHT`` write under traffic
     - the new weights are added at the next refill of each point; deficits
       already held are kept
   * - an ``AGE_THRESHOLD`` write under traffic
     - waits already counted are kept and compared with the new value from
       the next cycle, so a lower value can escalate waiting heads at once
   * - a head whose whole wait passes ``AGE_THRESHOLD + 65,536`` cycles
     - the wait is carried modulo 131,072 cycles, so from then on the head
       is escalated only by its wait at the point where it stands
   * - ``INT_STATUS`` write-one-to-clear in the cycle a new event sets
       the same bit
     - the bit stays set
   * - counter read or clear in the cycle an event reaches that counter
     - the event is left out of the value read and kept after the clear, so
       it is counted once, by the next read
   * - several events for one port in one cycle (a flit, a packet, a drop
       and stalls on several VCs)
     - every counter concerned counts its event in that cycle, none is lost
   * - the count of a port-reset flush in the sample cycle of a read or
       clear of one of its counters
     - like a single event: the whole count is left out of the value read
       and kept after the clear
   * - a port's status bit rises in the cycle software clears its
       ``INT_STATUS`` bit
     - the bit stays set

Interrupts
~~~~~~~~~~

``INT_STATUS`` holds one sticky bit per cause, and a write of 1 to a bit
clears it. ``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0 to 15
     - reason ``r``
     - any input counts an event of reason ``r``. Bit 13 is never set,
       because drain discards are counted only at the output
   * - 16
     - ``INT_LINK_DEAD``
     - the ``LINK_DEAD`` bit of any port rises
   * - 17
     - ``INT_DRAIN_DONE``
     - the ``DRAIN_DONE`` bit of any port rises
   * - 18
     - ``INT_RESET_DONE``
     - the ``RESET_DONE`` bit of any port rises

Bits 16 to 18 are set on the rising edge of a port's status bit, not on its
level, so clearing one of them while the status stays high leaves it clear.
Software finds the port from ``LINK_DEAD``, ``DRAIN_DONE`` or
``RESET_DONE``. A reason reaches ``INT_STATUS`` within two cycles of being
counted, and a status bit within four cycles of changing.

Link faults and port reset
--------------------------

Each port has a fault and drain controller. It watches the output for a
link that has stopped returning credits, takes a dead link out of service,
and runs the port reset that software requests. Both cases use the same
drain mode at the output, so nothing queued toward the port stays stuck
behind it.

.. list-table:: Port status seen by software
   :header-rows: 1

   * - bit of port ``p``
     - set when
     - cleared when
   * - ``LINK_DEAD[p]``
     - the watchdog declares the link dead
     - software writes 1 to it
   * - ``DRAIN_DONE[p]``
     - the port is dead or in reset and its drain is complete
     - the port leaves drain mode (dead bit cleared, or ``ready`` rises)
   * - ``RESET_DONE[p]``
     - the port reset is complete and the port waits for release
     - ``ready[p]`` rises

Watchdog and dead link
~~~~~~~~~~~~~~~~~~~~~~

A cycle is starved when a flit for output ``p`` waits at the front of one of
its column buffers on some VC ``w`` while the output holds no credit for
``w``. The watchdog counts starved cycles and clears on every cycle in which
a credit pulse arrives on ``tx_credit[p]`` or a flit is sent on ``tx[p]``.
Cycles that are neither starved nor clearing leave the count as it is. The
count also runs while ``partner_ready[p]`` is low, because a partner that
never comes back must not hold traffic forever. When the count reaches
``WATCHDOG`` the link is declared dead. ``WATCHDOG`` = 0 turns the watchdog
off. It does not count while the port is dead or in a port reset.

Seen at the pins, a port whose partner stops returning credits while traffic
waits is declared dead between ``WATCHDOG`` and ``WATCHDOG + 4`` cycles after
its last credit pulse or sent flit, whichever is later. ``LINK_DEAD[p]``
reads 1 from then on. For example, with ``WATCHDOG`` = 1000 and the last
credit pulse in cycle 5000, the port is dead by cycle 6004.

A declaration has three effects, all within 4 cycles:

#. The port is down (see Ports that are down), so the inputs stop routing to
   it.
#. The output enters drain mode.
#. Input ``p`` ends every packet it has open with an error tail, counted as
   link down (reason 12), and discards the rest of each such packet up to its
   tail. The input otherwise keeps working: it grants credits and takes new
   packets from its partner as before.

Drain mode
~~~~~~~~~~

In drain mode the output sends nothing more, except the error tails below,
and discards every flit that reaches it.

* Flits that the output had picked before it entered drain mode still go out,
  at most 3 of them.
* A packet open on the wire, whose head was sent and whose tail was not, is
  ended with an error tail: a flit with ``tail`` and ``poison`` set, ``head``
  clear, all-zero data and the packet's VC. Open VCs get one error tail each,
  on consecutive cycles, lowest VC first. An error tail is sent whether or
  not the output holds a credit for its VC and takes one if it does. A
  downstream router that receives it without a credit drops it as no credit,
  which also ends its open packet on that VC. No error tail is sent while the
  link is down, because the partner then ends its open packets itself.
* Every other flit that reaches the output is discarded and counted as a
  drain discard (reason 13) for the output and its VC. The flits of a packet
  that the output began to discard are discarded up to its tail, even if
  drain mode ends in between, so the link never carries a packet without its
  head.
* Credit pulses from the partner are counted as usual while the link is up.

The drain is complete when no input buffer, row buffer, subswitch, column
buffer or output stage holds a flit of a packet for output ``p`` or a packet
for ``p`` whose tail has not passed, and at least 32 cycles have passed since
drain mode began. ``DRAIN_DONE[p]`` is then set. Because port ``p`` is down,
no new packet is routed to it, so the drain ends even under full traffic on
the other ports.

A packet queued in an input buffer for ``p`` when ``p`` goes down is not
taken out of its queue. It leaves the input in its turn, reaches output
``p`` and is discarded there, counted as a drain discard. Each input counts
its queued packets per output, and the drain is not complete while any
input's count for ``p`` is above zero. No packet that was in the router when
``p`` went down therefore reaches output ``p`` after ``DRAIN_DONE[p]`` is
set, and the packets for other outputs queued around it are delivered.

Outcome of a link death
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - packet
     - outcome
   * - on the wire of output ``p`` at the declaration
     - ends with an error tail on ``tx[p]``; its remaining flits are drain
       discards
   * - queued anywhere in the router for output ``p``, head not yet sent
     - every flit is a drain discard at output ``p``
   * - head arriving at an input after ``p`` is down, ordered, flow hash
       picks ``p``
     - dropped whole at the input, reason ordered dead (14)
   * - head arriving after ``p`` is down, any other packet that could use
       ``p``
     - routed to the next live candidate, or unroutable when there is none
   * - open on input ``p`` at the declaration
     - ended with an error tail, reason link down; the rest of it is
       discarded at input ``p``
   * - any packet of a flow between two live ports
     - not affected

Every flit still returns its credit upstream, so the inputs that fed output
``p`` keep balanced credits with their partners.

Re-enable
~~~~~~~~~

A dead port stays dead, drained and down until software re-enables it. The
sequence is:

#. Repair the link, so that the partner returns credits again.
#. Quiesce ordered traffic toward the groups that reach through port ``p``
   (see Ordering), since re-enabling the port moves flows back onto it.
#. If the partner may have lost its link state, hold port ``p`` in reset
   (next section) and wait for ``RESET_DONE[p]``.
#. Write 1 to bit ``p`` of ``LINK_DEAD``. The dead bit and ``DRAIN_DONE[p]``
   clear, the watchdog restarts from 0, and port ``p`` is no longer down. The
   output sends again from the next packet on each VC. A head presented on
   ``rx`` 6 or more cycles after the cycle in which ``apb_pready`` is high for
   this write is routed with port ``p`` live. One presented earlier may still
   find it down.
#. Release the port reset if it was held in step 3.

The output's credit counters keep counting the partner's credits while the
port is dead, so step 3 is not needed when the partner kept its state.
Writing 1 to the ``LINK_DEAD`` bit of a port that is not dead does nothing.
If the watchdog fires in the same cycle as the write, the write wins and the
count restarts.

Port reset
~~~~~~~~~~

A port reset quiesces one port under traffic and restarts its link from zero
credits at both ends. Software starts it by writing 1 to bit ``p`` of
``PORT_RESET`` and ends it by writing 0. The steps are:

#. ``ready[p]`` falls at most 4 cycles after ``apb_pready`` of the write of 1.
   The link is down from then on. The port takes no flit and no credit on its
   inputs and sends nothing, and the partner returns its own link state to
   zero. Port ``p`` is down for routing.
#. Input ``p`` ends its packets open at the link with error tails, counted as
   link down, as at any link-down.
#. 16 cycles after ``ready`` falls, input ``p`` discards every flit in its
   input buffer. Packets whose head had already left for a row buffer are
   ended there with an error tail. The input keeps its row-bus credit
   counters running, since its flits can still sit in row buffers. The flush
   is counted in one step, within 8 cycles and before ``RESET_DONE[p]`` is
   set. Each discarded flit adds 1 to ``VC_COUNTER`` kind 0 of its VC. Each
   packet whose tail was in the buffer without poison adds 1 to
   ``IN_COUNTER`` select 15 (port reset flush). A packet whose tail carries
   poison or is an error tail was counted under its own reason when it was
   truncated or poisoned, for example link down in step 2, so it is not
   counted again. Because the link has been down for 16 cycles, every packet
   that still has flits in the buffer has its tail there too.
#. The output drains as in drain mode. With the link down it sends nothing.
#. When ``ready`` has been low for at least ``RESET_MIN_TIME`` cycles, the
   drain is complete and input ``p`` has nothing left in any row buffer, the
   link-facing state has been reset and ``RESET_DONE[p]`` is set.
#. Software writes 0 to bit ``p`` of ``PORT_RESET``, before or after
   ``RESET_DONE[p]`` is set. ``ready[p]`` rises 1 to 4 cycles after the later
   of the two, and ``RESET_DONE[p]`` and ``DRAIN_DONE[p]`` clear. A head
   presented on ``rx`` of any port 4 or more cycles after ``ready[p]`` rises
   is routed with port ``p`` up. Both ends then grant credits from zero.

The flush count holds every flit that input ``p`` took before ``ready``
fell and that is still in its buffer, each exactly once. The error tail of
step 2 is the last flit of its packet that the buffer holds, marked with
``tail`` and ``poison``, so it is one of those flits and is not added to them.
When the buffer holds no flit of that packet, the error tail is a new flit
with all-zero data that goes to the row buffer, and it is never a discard. A
flit on ``rx`` in the cycle in which ``ready`` falls is not taken, so a packet
whose tail comes in that cycle is open at the link down and counts as link
down, not as a port reset flush. For example, ``ready`` falls while the
partner presents the tail of a 20-flit packet on VC 0, none of which has left
the buffer. The input took 19 flits of it, and step 2 marks the 19th as the
error tail and counts one link down. The flush then adds 19 to
``VC_COUNTER`` kind 0 of VC 0 and nothing to select 15 for that packet.

``RESET_MIN_TIME`` must cover the link round trip plus the partner's
response to ``ready``, so that flits and credits that were in flight before
the reset cannot reach the restarted link. A flit or credit that arrives
while ``ready`` is low is ignored, and one that arrives in the first cycle
after ``ready`` rises is taken under the new link state. The reset value of
512 cycles covers a 500 ns round trip (225 cycles) with room for the
partner.

.. list-table:: State at the end of a port reset
   :header-rows: 1

   * - kept
     - reset
   * - every register, including ``PORT_VALID``, ``LINK_DEAD`` and the
       tables
     - output credit counters and the packets open on the wire
   * - every counter and ``INT_STATUS``
     - input credits granted, packet state and input timeouts
   * - input row-bus credit counters and row-buffer occupancy
     - output VC ownership, the watchdog count
   * - traffic between other ports
     - flits held in input buffer ``p`` and queued for output ``p``

A port reset does not clear ``LINK_DEAD``. A dead port that is reset stays
dead after its release until software writes its ``LINK_DEAD`` bit. APB
accesses are served as usual during a port reset. A second write of 1 to
``PORT_RESET`` while the port is in reset has no effect.

Where faults meet traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - death or port reset while a packet for ``p`` streams from an input
     - the flits already past the output's pick are sent (at most 3), the
       packet ends with an error tail on the wire (death with the link up)
       or is cut by the link going down (port reset), the rest are drain
       discards
   * - port reset of ``p`` while its packets sit in row buffers of other
       tiles
     - each such packet is ended with an error tail at its output, which
       sends it on as a truncated packet
   * - head looked up in the cycles before ``p`` is down
     - routed to ``p`` and discarded at the output as drain discards
   * - death of ``p`` during a port reset of ``p``
     - cannot happen, the watchdog is stopped
   * - port reset of a dead port
     - runs as usual; the port stays dead after release
   * - watchdog firing in the cycle of a write of 1 to ``LINK_DEAD``
     - the write wins
   * - bank swap during a death or port reset
     - no interaction; each packet is routed by one bank as in Tables and
       bank swap, and a packet routed to a down port is discarded as above
   * - flit, credit or APB access in the first cycle after ``ready`` rises
     - the flit and credit are taken under the new link state, and APB is
       never stopped by a port reset

Resets
------

The global reset ``rst_n`` clears all state: registers take their reset
values, counters clear, buffers empty and every link goes down. ``ready``
rises once the reset synchronizer releases the logic, two to three cycles
after ``rst_n`` rises. Until then no port takes a flit or a credit and APB
waits. The group table keeps undefined contents across a reset.

A port reset, which quiesces one port under traffic, is described under
Link faults and port reset.

Rules that bind the link partner
--------------------------------

A sender that carries several service classes on one VC keeps one queue
per VC and class. When a VC is free for a new packet, it chooses the next
packet for that VC among the class queues that hold one by the deficit rule
of "Service classes and weights", with its own deficit per VC and class and
the ``CLASS_WEIGHT`` values of the router it sends to. Credits are per VC,
so the router's own class weighting can only share out what the partner
offers on that VC.
