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

Every stage moves one flit per cycle per input and per output, and a head
can follow a tail on the next cycle on one output VC.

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
     - ``[3:0]`` congestion filter shift, ``[11:8]`` congestion scale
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
   * - ``0x0030``, ``0x0034``
     - ``PORT_VALID``
     - RW
     - all ones
     - one bit per port, a clear bit removes the port from routing
   * - ``0x0040 + 4k``
     - ``PORT_ROLE``
     - RW
     - 0
     - ``k`` = 0 to 3, port ``16k + i`` in bits ``[2i+1:2i]``
   * - ``0x0050``
     - ``CLASS_WEIGHT``
     - RW
     - ``0x01020408``
     - weight in flits of service class ``c`` in bits ``[8c+7:8c]``. A write
       with any weight of 0 is refused.
   * - ``0x0054``
     - ``AGE_THRESHOLD``
     - RW
     - 1024
     - ``[15:0]`` cycles a head waits at the front of its queue before it is
       escalated. A write below 256 is refused.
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
       ``IBUF_DEPTH``. A write that leaves the port's sum above
       ``IBUF_DEPTH`` is refused.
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
       for the congestion estimate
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
entries never written read as undefined in a lookup. In-group entries reset
to not valid in both banks.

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
     - events of reason ``s``, see Input checks and drops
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
at the front of one of the output's column buffers, and the VC has no
downstream credit left for it. The sum of the per-VC stall counts of a port
is therefore at least its port stall count, and larger when several VCs
stall at once.

Input flits discarded on a VC (kind 0) count each flit that the input did not
write to its buffer: flits without credit, flits of packets dropped whole,
and the flits discarded after a truncation. The error tail that ends a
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
   * - ``INT_STATUS`` write-one-to-clear in the cycle a new event sets
       the same bit
     - the bit stays set
   * - counter read or clear in the cycle an event reaches that counter
     - the event is left out of the value read and kept after the clear, so
       it is counted once, by the next read
   * - several events for one port in one cycle (a flit, a packet, a drop
       and stalls on several VCs)
     - every counter concerned counts its event in that cycle, none is lost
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
     - any input counts an event of reason ``r``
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

A sender that carries several service classes on one VC must queue them
apart and pick the next packet for a VC by the programmed class weights.
Credits are per VC, so the router's own class weighting can only share out
what the partner offers on that VC.
