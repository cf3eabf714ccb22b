Design review
=============

The plan was reviewed before design began by engineers who had no part in
it. They worked concrete cases through it and reported each fault with the
case that shows it. A second review of the plan against the requirements
added five more cases (SR rows), and a review of the column queues and the
pipelining for 450 MHz added DR-14 to DR-18. A review of fair shares by
virtual time and of stalled owners in shared buffers added DR-19 to DR-23.
The table gives each case, its severity,
the fix now in the architecture and the test or run that covers it. A test
named here is in ``dv/tests`` and runs in ``make test`` unless the row says
otherwise.

The fixes of DR-4, DR-15 and DR-19 to DR-22 are in the architecture but not
yet in the RTL, so their tests run as known failures (listed in
``dv/tests/cases/known_failures.list``), except ``hotspot_long_row`` and
``hotspot_one_flit``, which pass on the present arbiters. DR-23's sticky
escalation is not built either, and ``dr23_stamp_wrap`` passes without it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - Service class is not part of the VC. In a 63-to-1 hotspot where every
       input offers the four classes equally, each class leaves at its
       offered 25% instead of 53, 27, 13 and 7%.
     - high
     - One linked list per VC and service class at the input (32 per port),
       and class deficit counters at the row bus, the subswitch column-VC
       allocation and the output.
     - ``hotspot_classes`` with the four classes on every input and
       ``hotspot_classes_split`` with one class per input; unit testbench
       ``tb_klv_dwrr`` for the deficit rule.
   * - DR-2
     - A packet that owns a column VC streams through one reserved row-buffer
       slot while a waiting packet of another VC of the same input fills the
       shared slots.
     - high
     - The subswitch returns a blocked bit per arrival VC with its credits,
       and a blocked VC takes no further shared slot. The output does the
       same for the column buffers.
     - ``dr2_owner_streams``, the blocked-owner case of ``tb_tile_switch``
       and the blocked-head case of ``tb_tile_output``. ``tb_ibuf_tile_stream``
       runs the same case through the input buffer, one switch slice and one
       output slice. The throughput
       change keeps the rule where an owner of the same sender streams. An
       owner that starts after a waiting packet has filled its row buffer is
       slowed, ``tb_switch_waiting_first`` (a known failure).
   * - DR-3
     - Intra-group packets meet the UGAL condition at their destination
       router and leave non-minimally under a terminal hotspot.
     - high
     - Adaptive decisions only for packets whose destination group is not
       this router's group. The route unit gives a head no candidates unless
       it takes the group table toward another group.
     - ``dr3_terminal_hotspot``; ``adaptive_target`` and
       ``adaptive_progressive`` for the decisions that remain.
   * - DR-4
     - Round robin across rows and across VC owners gives inputs unequal
       shares of a hotspot output (up to 7:1).
     - medium
     - Requester counts per column output and VC, token-weighted switch
       allocation, counts sent with the column channel, flit deficit
       counters at the output.
     - ``hotspot_rows``: two rows of 7 senders, the others of 8, and one row
       with inputs alone on arrival levels 1 and 2. ``hotspot_fair`` is the
       plain 63-to-1 case. In ``hotspot_row_sizes`` the rows hold 1 to 8
       senders in random order, each on a random arrival level, with
       ``VTIME_SCALE`` set to the 36 senders. ``share_lone_row`` puts one
       input alone in its row against six in another row, and passes.
   * - DR-5
     - Flits sent minus credits returned is never positive under grant
       initialisation, so the congestion estimate reads zero.
     - medium
     - Programmed downstream allotment per output and VC; credits in use are
       the allotment minus the counter, floored at zero, plus the column
       buffer occupancy.
     - ``dr5_estimate_rises``, ``adaptive_staleness``, ``adaptive_target``;
       the filter against its model in the ``tb_klv_adaptive`` unit
       testbench.
   * - DR-6
     - An ordered flow hashed over the live links moves when an unrelated
       parallel link dies or revives, or at a bank swap.
     - high
     - Hash over the programmed count, a dead pick takes the next live link,
       and software quiesces ordered traffic before a swap or re-enable.
     - ``dr6_flows_stay``; ``table_swap_inflight`` swaps the banks with
       33-flit packets in flight on every port.
   * - DR-7
     - A port reset zeroes the output's credits while the partner still
       counts its grants, so the VC never gets a credit again.
     - high
     - A ready output per port; both ends restart from zero credits when it
       rises.
     - ``port_reset_terminal``, ``port_reset_local`` and
       ``port_reset_global`` reset a port of each role in mid-traffic. After
       the release the output sends exactly the partner's fresh grants on
       the probe VC, whole packets pass both ways, and the end checks find
       the credits balanced at both ends. ``port_reset_rowbuf`` resets an
       input while its flits sit in row buffers, and ``partner_ready``
       covers the restart from zero after a partner reset.
   * - DR-8
     - Credits, flits and APB accesses in the first cycles after the reset
       release are lost.
     - high
     - Ready comes from the synchronized reset, and PREADY stays low while
       the register block is in reset. A port reset keeps ready low until
       the port is released.
     - ``global_reset``: a flit and a credit in the first cycle after
       ``rst_n`` rises are ignored, and an APB access started in that cycle
       completes with its data once ``ready`` is high. The port reset tests
       send a flit, a credit and an APB read in the first cycle after
       ``ready`` rises. The flit is counted as a drop without credit, the
       probe packet spends the credit, and the read returns its register.
   * - DR-9
     - Raising a reservation while one VC fills the buffer grants credits
       for slots that do not exist.
     - high
     - A grant also needs the total committed below the buffer size.
     - ``dr9_reservation_full``
   * - DR-10
     - A partner that dies mid-packet leaves an output VC owned for good, and
       every input waiting for it hangs.
     - high
     - Per-VC input timeout ends the open packet with an error tail. A dead
       link also ends its input's open packets.
     - ``dr10_partner_stops``: the three waiting packets leave whole, the
       stalled one ends with an error tail after the timeout, one input
       timeout is counted and the rest of the packet is counted as input
       discards. ``link_dead_three_waiting`` declares the link dead
       mid-packet while three inputs wait on it.
   * - DR-11
     - Output allocation learns of a tail too late, so idle cycles follow
       every packet on one link VC and throughput falls to 0.80.
     - high
     - Ownership and credit qualify requests inside each allocator, and the
       next owner is chosen while the current packet streams.
     - ``dr11_back_to_back``, ``uniform_random``, and the handover case of
       ``tb_tile_switch``.
   * - DR-12
     - A head waiting for a slowly draining VC owner never escalates, so
       waits reach 441 cycles.
     - high
     - The wait counts from the front of the input queue whatever it waits
       for and travels with the head as a stamp through the row and column
       buffers. Escalation lifts the owner too, also at the output, and an
       escalated head takes the place of a chosen next owner that is not
       escalated. The minimum threshold is derived from the longest
       fair-share wait.
     - ``hotspot_age_min`` with 8-flit and with 33-flit packets, and
       ``hotspot_age_default`` at the reset threshold; ``age_two_points`` (a
       head that waits at its input and again at its output) and
       ``age_slow_owner`` (a head behind an owner served at 1/129 of the
       link); the escalation case of ``tb_klv_dwrr``, ``tb_subswitch_age``
       and ``tb_output_alloc_age``. Two directed tests at
       ``AGE_THRESHOLD_MIN`` check the reach of an escalation, and
       ``tb_switch_buried_age`` checks the lift by a head behind a
       row-buffer front on one switch slice. In ``escalation_row_front`` a head
       escalates at its row-buffer front behind a row-mate that holds the
       column VC, and it must take the link VC ahead of the next owner
       already chosen from another row. In ``escalation_row_slots`` a head
       escalates at its input while a younger packet of the same input and
       VC holds the row-buffer slots it needs, and it must lift that packet.
   * - DR-13
     - The latency budget had two adds in one stage and shared the row-bus
       wire with the SRAM read-out.
     - medium
     - The head is held in a register beside its buffer write, and the
       adaptive compare of a head written into an empty queue is made in
       the same stage and registered with the write, so the bypass only
       selects registered values. The broadcast carries 6-bit estimates and
       the compare forms the multiples after the two estimates are
       selected, one shift and one small add each. One spare cycle is kept
       (14 of 16).
     - ``latency``, ``dr13_latency``, and ``latency`` with ``+ADAPTIVE
       +LATENCY_GROUPS`` for heads that take a decision. Synthesis timing
       has not been run.
   * - DR-14
     - With lists per destination column, packets for a dead output share a
       list with packets for live outputs of its column. Freeing the list
       drops the live ones, and a drain that ignores queued packets lets one
       leave on the port after its re-enable.
     - high
     - Each input counts its queued packets per output. Packets queued for a
       dead or reset output travel on and are discarded at the output, and
       the drain waits until every input's count for the port is zero.
     - ``dr14_dead_in_column``: three inputs each hold packets for the dying
       output and for a live output of its column in one list. Every live
       packet is delivered, every flit for the dead port is a drain discard,
       none is counted after ``DRAIN_DONE``, and the port is re-enabled at
       once with nothing old leaving on it.
   * - DR-15
     - With one open packet per column, a level-0 packet without downstream
       credit holds back every level-1 packet of its input toward that
       column, and two routers of a group can deadlock through their level-1
       allotments.
     - high
     - Serving state per column and VC, a flit pick among all open pairs
       with a row-buffer credit, and a prefetch per column that holds only a
       flit whose packet has its credit.
     - ``dr15_vc_past_stalled``: a 33-flit VC-0 packet stalls toward a
       column-3 output that returns no credit while VC-1 packets of the same
       input go alternately to another output of that column and to the
       other seven columns. The VC-1 flits must leave at the input's rate of
       one per cycle, at least 0.99 over a 4,000-cycle window.
       ``column_queue_stall`` keeps one VC: the input sends alternately a
       one-flit packet to an output that returns no credit and a 16- to
       33-flit packet to one output in each of the other seven columns. The
       input must take one flit per cycle and the free outputs must send what
       it takes, both within 0.01 over 4,000 cycles.
   * - DR-16
     - Splitting the congestion select, the two allocators and the input
       pick adds four stages to the latency table.
     - medium
     - At most three stages are added on the zero-load path. Switch
       allocation runs speculatively beside VC allocation, and credit and
       deficit qualifiers are registered a cycle ahead.
     - ``dr13_latency`` over every port pair, with adaptive routing off and
       on (``dr13_on_a``). Its fabric has every port in the router's own
       group, so no head takes a UGAL decision there, and
       ``adaptive_latency`` covers every pair whose input takes one. All
       three run on the pipelined tree.
   * - DR-17
     - The next packet of a locked column and VC is picked only after the
       tail frees the lock, so a flow of 2-flit packets gets 0.67 flits per
       cycle.
     - medium
     - The next packet of a locked pair is picked while the current one
       streams, and the lock passes from the tail straight to the next head.
     - ``dr17_one_flow``: one input sends 24 back-to-back packets of 1, 2, 8
       and 33 flits in one flow to a free output, which must carry them at
       one flit per cycle with no idle cycle between packets.
   * - DR-18
     - With 4 groups programmed, a single pre-drawn intermediate group is the
       destination one time in three, so the adaptive gain falls near 3.
     - low
     - Two pre-drawn groups, drawn distinct. A head takes the first that is
       not its destination.
     - ``adaptive_target_4groups``: the adaptive target run with 4 groups
       programmed must reach at least 4 times the rate with adaptive routing
       off.
   * - DR-19
     - A VC owner that is stopped or slow behind its downstream keeps the
       shared slots of its row buffer. With the 450 MHz stages the slot
       loop is 6 to 9 cycles, so the owner needs 5 to 8 shared slots to
       stream, fills them and then stalls, and a VC-1 packet of the same
       input is left 3 slots (3/7 flit per cycle) or its reserved slot alone
       (1/9). A per-VC cap only fits a loop of 5 or less, and a stall mark
       frees nothing already taken. The column buffer's loop of about 8
       cycles has no slack either.
     - high
     - Each buffer's slot loop is stated from the pipelined stages. A per-VC
       cap on shared slots is used where the loop allows it. Otherwise a
       flit takes a shared slot only against a downstream credit already
       given to its packet, with column-buffer credits forwarded to the
       owning input and link credits to the owning row over flop-to-flop
       crossings.
     - ``dr15_vc_past_stalled`` (stopped owner, row buffer),
       ``dr15_slow_owner`` (the owner gets one downstream credit per 250
       cycles), and ``dr15_stalled_column`` and ``dr15_slow_column``, where
       half the VC-1 packets go to the owner's own output and share its
       column buffer. The VC-1 packets must leave at 0.99 flits per cycle or
       more in each. ``dr2_owner_streams`` still needs one flit per cycle
       for the owner.
   * - DR-20
     - Age order serves one packet per input per round. With 1- and 33-flit
       packets mixed, the flits an input gets in 100,000 cycles vary by
       about 10%, so most inputs leave the 5% band, and a row that sends
       only 33-flit packets gets 33 times the flits of a row that sends
       1-flit packets.
     - high
     - Virtual time per input and output. A packet takes the later of the
       clock and its input's stamp for that output, the stamp advances by
       the packet's length times ``VTIME_SCALE``, and every point after the
       input ranks heads by stamp less clock.
     - ``hotspot_mixed_lengths``: every packet is 1 or 33 flits at random.
       ``hotspot_long_row``: one row sends 33-flit packets and every other
       input 1-flit packets. Every input must be within 5% of an equal share.
   * - DR-21
     - With a stamp per list front, an input that sends on two levels to one
       output has two fronts. With 31 such inputs and 32 on one VC, a
       two-VC input gets 2/94 of the output (34% over) and a one-VC input
       1/94 (33% under).
     - high
     - One stamp sequence per input and output, shared by the input's VCs,
       so its second head ranks a packet behind the first.
     - ``hotspot_two_vcs``: 31 inputs send on levels 0 and 3 at once and the
       other 32 on level 0. Every input must be within 5% of an equal share.
   * - DR-22
     - Eight age classes across a threshold of about 30,700 cycles are 3,840
       cycles wide. With 1-flit packets every head sits in class 0 and round
       robin decides, so the 7 senders of the hotspot's row get 1/56 (12.5%
       over) and a lone level-1 sender wins half the link-VC picks.
     - high
     - Rank by a signed virtual-time difference of about ten bits, not by
       classes that span the threshold. The output's 64-way lowest pick is
       split into a lowest per row and a lowest across rows.
     - ``hotspot_one_flit``: 1-flit packets at the reset threshold, with one
       input alone on arrival level 1. Every input must be within 5% of an
       equal share.
   * - DR-23
     - A modular difference of a 17-bit stamp reads a head older than 65,536
       cycles as young. With 2-flit allotments over a 500 ns link a hotspot
       round takes about 234,000 cycles, so the oldest heads would rank
       youngest and could miss the wait bound by a wrap.
     - medium
     - A head whose difference would leave the narrowed range reads as the
       oldest (an old bit or a wider stamp), and escalation is sticky and
       travels with the head.
     - ``dr23_stamp_wrap`` in ``make test-small-narrow``, the reduced build
       with a 13-bit age stamp and 14-bit virtual time. Withheld credits
       hold a head at its output for 9,192 cycles, past a wrap of both, while
       a head of another row arrives 300 cycles before the credits return on
       its own link VC. Both VCs get credits in the same cycle, and the held
       head must leave first and within ``AGE_THRESHOLD_MIN`` plus 64
       cycles. It runs three rounds: both heads in class 0, then the held
       head in class 3 against class 0 from the other row, and then with the
       two link VCs swapped. ``make test-small`` runs the same test with a
       hold of 525,288 cycles, past the 17-bit and 20-bit wraps.
   * - SR-1
     - ``ready`` is only an output, so a router cannot see a neighbouring
       router reset, and the link hangs with stale credits at both ends.
     - high
     - A ``partner_ready`` input per port. While either ready is low the
       port sends nothing, ignores its inputs, ends open packets and holds
       its link state at zero.
     - ``partner_ready``
   * - SR-2
     - With allotments that sum above the buffer, idle VCs keep the shared
       credits and a busy VC on a long link falls to its reservation.
     - high
     - The allotments of one port must sum to at most the buffer size, and
       the register block refuses a write that breaks this, so every VC
       reaches its full allotment.
     - ``allotment_sum``
   * - SR-3
     - After a short port reset, credits and flits still in flight from
       before the reset reach the restarted link.
     - high
     - When port reset is built, ready stays low for a programmed minimum
       time of at least the link round trip plus the partner's response.
     - The port reset tests send stale flits and credits from the partner
       during the minimum ready-low time.
   * - SR-4
     - After a link death, ordered packets sent on the next live link can
       overtake older packets of the flow still held beyond the dead link.
     - medium
     - Ordered packets whose hash picks a dead port, or one in a port
       reset, are dropped with reason "ordered dead" until software
       re-enables the port.
     - ``link_cut_ordered``
   * - SR-5
     - Credits are per VC, so when one partner sends several classes on one
       VC, low-class packets fill the allotment and the classes leave at
       the partner's mix.
     - medium
     - Every sender queues by class and applies the class weights when it
       picks the next packet for a VC. The link partner rule is in the
       interface specification.
     - ``hotspot_classes``. Every link partner of the testbench queues by
       class and follows the deficit rule.
