#!/usr/bin/env python3
# Abstract cycle model of the shares one output gives, for comparing arbitration rules before RTL.

import argparse
import collections
import random
import sys

WEIGHTS = [8, 4, 2, 1]
RESET_WEIGHTS = list(WEIGHTS)
ROWS = 8
COLUMNS = 8

ROW_BUFFER = 16
COLUMN_BUFFER = 16
INPUT_BUFFER = 64
LINK_DELAY = 2
INPUT_CREDIT_DELAY = 4
ROW_BUS_DELAY = 2
ROW_CREDIT_DELAY = 3
COLUMN_DELAY = 2
COLUMN_CREDIT_DELAY = 5
WANT_DELAY = 6
ROW_CAP = 2
BROADCAST_DELAY = 8
BROADCAST_STEP = 1
VTIME_SCALE = 63
VTIME_LEAD_MAX = 4096
VRANK_SHIFT = 3
VRANK_LOW = -512
VRANK_HIGH = 511
MIXED_LENGTHS = (1, 33)

# present  class deficits everywhere, one row deficit per row at the output
# R1       row deficits per (row, class), a class stays active while a head of it is in a column buffer
# R2       R1 and a want level per (row, class) fed back to the subswitch; R2pulse clears it at a grant
# R3       stamps from the clock, advance length x scale / W; R3fan with the fan-in as scale
# R4       self-clocked stamps, the input clamps to the output's last sent stamp; R4in keeps the
#          input's class deficits for its own pick; R3out and R4out keep class deficits at the output
# R1b      R1 with banking: live counts take their quantum at every refill, a refill comes when no
#          count that can be served now is positive, counts held within +-B (R1b2W, R1b64, R1b256),
#          at the output and at the subswitch; -out and -sub bank at one point only
# subfix   subswitch class active while a head of it is in any row-buffer queue, capped at W,
#          round-robin kept per class; R1+subfix and R1b64-out+subfix add the output rule
# R4cls    R4in with the class deficits above the stamp at the subswitch and the output, a class
#          active while a head of it is anywhere in a row- or column-buffer queue
# V1       one stamp per input and output, advance length x K, class deficits above the stamp at
#          the subswitch and the output, a class active while a head of it is at a queue front;
#          V1h keeps a class active while a head of it is anywhere in the queue
# VC       stamps per input and class, advance length x K, a clock per class (the output's last
#          sent stamp of that class), class deficits above the stamp, hidden heads active
# R4n      R4in with the advance length x K x n[c] / W[c], n[c] the inputs that hold class-c
#          packets for the output anywhere from the input buffer to the column buffer, summed over
#          the rows and sent back with the clock; R4nq counts only packets still at the input,
#          R4ns also an input whose stamp for the class is ahead of the clock, R4nv only the latter;
#          the stamp compare is swept over the 64 outputs, so each bit is refreshed every 64 cycles
# VT       stamps per input, output and class from the global clock T, S = max(T, V) as the head
#          leaves the input, V = min(S + length x K, T + 4096), rank (S - T) >> 3 within -512..511;
#          class deficits above the rank at the subswitch and the output, the subswitch's as in
#          present, the output's with a class active while a head of it is anywhere in a
#          column-buffer queue, refilled to min(D + W, W), an absent class paying back W a refill;
#          no row deficits; the input picks by class deficits; VT1 shares one stamp among the classes
# VTs      VT with a clock per class, the stamp of the output's last sent flit of that class, in
#          place of T at the input, in the lead bound and in every rank
# VTn      VT with the advance length x (sum of W over the classes held) x n[c] / W[c], n[c] as in
#          R4n, in fractions of a cycle, ranks across classes and no class deficits at the
#          subswitch or the output; VTn-out keeps the output's class deficits
# VTbB     VT with B cycles of under-service banked, S = max(T - B, V), so an idle or stale stamp
#          is brought up to T - B and not to T (VTb256, VTb1024, VTb4096); VTb1024c16k also lets
#          V run to T + 16384, past the rank's saturation at T + 4096
RANKED = ("R4cls", "V1", "V1h", "VC")
HIDDEN = ("R4cls", "V1h", "VC")
COUNTED = ("R4n", "R4nq", "R4ns", "R4nv")
SWEEP = 64
VIRTUAL = ("R3", "R3fan", "R3out", "R4", "R4in", "R4out") + COUNTED + RANKED
SELF_CLOCKED = ("R4", "R4in", "R4out") + COUNTED + RANKED
DEFICIT_PICK = ("R4in",) + COUNTED + RANKED
COUNT_DELAY = 6
BANKED = tuple(f"R1b{b}{point}" for b in ("2W", "64", "256") for point in ("", "-out", "-sub"))
RULES = ("present", "R1", "R2", "R2pulse", "R3", "R3fan", "R3out", "R4", "R4in", "R4out") + BANKED + (
    "subfix", "R1+subfix", "R1b64-out+subfix", "R1b256-out+subfix", "R1b64-sub+R1")
RULES += tuple(r + "L" for r in ("R1", "R1b64", "R1b256", "R1b64-out", "R1+subfix", "R1b64-out+subfix"))
BANKED_CLOCK = ("VTb256", "VTb1024", "VTb4096", "VTb1024c16k")
GLOBAL_CLOCK = ("VT", "VT1", "VTs", "VTn", "VTn-out") + BANKED_CLOCK
CLASS_CLOCKED = ("VTs",)
WEIGHED = ("VTn", "VTn-out")
RULES += COUNTED + RANKED + GLOBAL_CLOCK


def vtime_bank(rule):
    """Cycles of under-service a stamp keeps, and its lead bound over T."""
    if rule not in BANKED_CLOCK:
        return 0, VTIME_LEAD_MAX
    bank, _, lead = rule[3:].partition("c")
    return int(bank), int(lead.rstrip("k")) * 1024 if lead else VTIME_LEAD_MAX


def output_mode(rule):
    rule = rule.rstrip("L")
    if rule.startswith("R1b") and "-sub" not in rule:
        return "bank"
    if rule in ("R1", "R2", "R2pulse", "R1+subfix", "R1b64-sub+R1"):
        return "R1"
    return "present"


def switch_mode(rule):
    rule = rule.rstrip("L")
    if rule.endswith("subfix"):
        return "fix"
    if rule.startswith("R1b") and "-out" not in rule:
        return "bank"
    return "present"


def bound(rule):
    rule = rule.rstrip("L")
    if not rule.startswith("R1b"):
        return None
    size = rule[3:].split("-")[0].split("+")[0]
    return None if size == "2W" else int(size)


class Flit:
    __slots__ = ("source", "sclass", "head", "tail", "length", "stamp")

    def __init__(self, source, sclass, head, tail, length, stamp=0):
        self.source = source
        self.sclass = sclass
        self.head = head
        self.tail = tail
        self.length = length
        self.stamp = stamp


class Delay:
    """Items that land a fixed number of cycles after they are sent."""

    def __init__(self, cycles):
        self.cycles = cycles
        self.items = collections.deque()

    def send(self, now, item):
        self.items.append((now + self.cycles, item))

    def landed(self, now):
        out = []
        while self.items and self.items[0][0] <= now:
            out.append(self.items.popleft()[1])
        return out


class Deficits:
    """Deficit rule of one point: charge per flit, refill when no active class is positive."""

    def __init__(self, keys, weight, cap=None, floor=-32):
        self.count = {k: 0 for k in keys}
        self.weight = weight
        self.cap = cap
        self.floor = floor

    def refill(self, active, payback=False):
        """With payback, an active count refills to at most W and an absent class pays back
        W of a debt."""
        if not active or any(self.count[k] > 0 for k in active):
            return
        for k in self.count:
            if k in active:
                self.count[k] += self.weight(k)
                if payback:
                    self.count[k] = min(self.count[k], self.weight(k))
                elif self.cap is not None:
                    self.count[k] = min(self.count[k], self.cap(k))
            elif self.count[k] > 0:
                self.count[k] = 0
            elif payback:
                self.count[k] = min(self.count[k] + self.weight(k), 0)

    def bank(self, live, ready, limit):
        """Live keys take their quantum whenever no key that can be served now is positive."""
        if not ready or any(self.count[k] > 0 for k in ready):
            return
        for k in live:
            top = limit(k)
            self.count[k] = min(self.count[k] + self.weight(k), top)

    def positive(self, k):
        return self.count[k] > 0

    def charge(self, k):
        self.count[k] = max(self.floor, self.count[k] - 1)


def vtime_rank(stamp, clock):
    return max(VRANK_LOW, min(VRANK_HIGH, int((stamp - clock) // (1 << VRANK_SHIFT))))


def round_robin(candidates, pointer, size):
    """candidates: (standing, index); highest standing, then first index after pointer."""
    best = max(s for s, _ in candidates)
    tied = [i for s, i in candidates if s == best]
    return min(tied, key=lambda i: (i - pointer - 1) % size)


class Partner:
    """Link partner of one input: one queue per class, always two packets queued."""

    def __init__(self, port, classes, length):
        self.port = port
        self.classes = classes
        self.length = length
        self.deficits = Deficits(classes, lambda c: WEIGHTS[c])
        self.pointer = 0
        self.current = None
        self.left = 0
        self.credits = INPUT_BUFFER
        self.draw = random.Random(port)

    def packet_length(self):
        if self.length:
            return self.length
        return self.draw.choice(MIXED_LENGTHS)

    def step(self, now, link):
        if self.credits == 0:
            return
        if self.left == 0:
            self.deficits.refill(set(self.classes))
            picks = [(self.deficits.positive(c), c) for c in self.classes]
            self.current = round_robin(picks, self.pointer, 4)
            self.pointer = self.current
            self.left = self.packet_length()
            self.size = self.left
        c = self.current
        flit = Flit(self.port, c, self.left == self.size, self.left == 1, self.size)
        self.left -= 1
        self.deficits.charge(c)
        self.credits -= 1
        link.send(now, flit)


class Input:
    """Input buffer with one list per class, and the row-bus packet and flit pick."""

    def __init__(self, port, rule, virtual, scale=None):
        self.port = port
        self.scale = scale
        self.rule = rule
        self.lists = [collections.deque() for _ in range(4)]
        self.deficits = Deficits(range(4), lambda c: WEIGHTS[c])
        self.pointer = 0
        self.open = None
        self.row_credits = ROW_BUFFER
        self.virtual = virtual
        self.stamp = [0] * 4
        self.ahead = set()

    def take(self, flit):
        self.lists[flit.sclass].append(flit)

    def clock(self, now, system_time, c):
        if system_time is None:
            return now
        if isinstance(system_time, tuple):
            return system_time[c]
        return system_time

    def advance(self, c, holders):
        if self.rule in COUNTED:
            return self.virtual * max(1, holders[c]) / WEIGHTS[c]
        if self.rule in ("V1", "V1h", "VC"):
            return self.virtual
        return self.virtual / WEIGHTS[c]

    def holds(self):
        if self.rule == "R4nv":
            return set(self.ahead)
        out = {c for c in range(4) if self.lists[c]}
        if self.open is not None:
            out.add(self.open)
        if self.rule == "R4ns":
            out |= self.ahead
        return out

    def step(self, now, row_bus, partner_credit, system_time, holders=None):
        if (now + self.port) % SWEEP == 0 and system_time is not None:
            clock = self.clock(now, system_time, 0)
            self.ahead = {c for c in range(4) if self.stamp[c] > clock}
        if self.open is None:
            waiting = [c for c in range(4) if self.lists[c]]
            if not waiting:
                return
            if self.virtual and self.rule not in DEFICIT_PICK:
                base = now if system_time is None else system_time
                picks = [(-max(base, self.stamp[c]), c) for c in waiting]
            else:
                self.deficits.refill(set(waiting))
                picks = [(self.deficits.positive(c), c) for c in waiting]
            self.open = round_robin(picks, self.pointer, 4)
            self.pointer = self.open
            if self.virtual:
                c = self.open
                key = 0 if self.rule in ("V1", "V1h") else c
                self.stamp[key] = max(self.clock(now, system_time, c), self.stamp[key])
                self.open_stamp = self.stamp[key]
                self.stamp[key] += self.lists[c][0].length * self.advance(c, holders)
        c = self.open
        if not self.lists[c] or self.row_credits == 0:
            return
        flit = self.lists[c].popleft()
        if self.rule in GLOBAL_CLOCK and flit.head:
            key = 0 if self.rule == "VT1" else c
            clock = system_time[c] if self.rule in CLASS_CLOCKED else now
            step = self.scale
            if self.rule in WEIGHED:
                present = [k for k in range(4) if holders[k]]
                step = sum(WEIGHTS[k] for k in present) * max(1, holders[c]) / WEIGHTS[c]
            bank, lead = vtime_bank(self.rule)
            start = max(clock - bank, self.stamp[key])
            self.stamp[key] = min(start + flit.length * step, clock + lead)
            self.open_stamp = start
        if self.virtual or self.rule in GLOBAL_CLOCK:
            flit.stamp = self.open_stamp
        if not self.virtual or self.rule in DEFICIT_PICK:
            self.deficits.refill({c} | {k for k in range(4) if self.lists[k]})
        self.deficits.charge(c)
        self.row_credits -= 1
        row_bus.send(now, flit)
        partner_credit.send(now, 1)
        if flit.tail:
            self.open = None


class Subswitch:
    """Column VC allocation of one tile toward the output's row, one VC."""

    def __init__(self, row, ports, rule):
        self.ports = ports
        self.rule = rule
        self.queues = {p: collections.deque() for p in ports}
        self.deficits = Deficits(range(4), lambda c: WEIGHTS[c])
        self.pointer = 0
        self.owner = None
        self.column_credits = COLUMN_BUFFER
        self.want = [False] * 4
        self.owner_class = None
        self.mode = switch_mode(rule)
        self.limit = bound(rule) if self.mode == "bank" else None
        self.class_pointer = [0] * 4
        self.pointer_class = 0
        self.clock = [0] * 4
        if self.mode == "fix":
            self.deficits.cap = lambda c: WEIGHTS[c]

    def live(self):
        out = {f.sclass for p in self.ports for f in self.queues[p] if f.head}
        if self.owner is not None:
            out.add(self.owner_class)
        return out

    def ready(self):
        return {self.queues[p][0].sclass for p in self.ports if self.queues[p] and self.queues[p][0].head}

    def refill(self, extra=()):
        if self.mode == "bank":
            limit = (lambda c: 2 * WEIGHTS[c]) if self.limit is None else (lambda c: self.limit)
            self.deficits.floor = -(2 * max(WEIGHTS) if self.limit is None else self.limit)
            self.deficits.bank(self.live() | set(extra), self.ready() | set(extra), limit)
        elif self.mode == "fix":
            self.deficits.refill(self.live() | set(extra))

    def ranked_active(self):
        if self.rule in HIDDEN:
            return self.live()
        out = {self.queues[p][0].sclass for p in self.ports if self.queues[p]}
        if self.owner is not None:
            out.add(self.owner_class)
        return out

    def requesters(self):
        return sum(1 for p in self.ports if (self.queues[p] and self.queues[p][0].head) or p == self.owner)

    def requesters_by_class(self, hidden=False):
        """Each input counts once per class, as the RTL ORs its heads per column."""
        pairs = set()
        for p in self.ports:
            q = self.queues[p]
            heads = [f for f in q if f.head] if hidden else [q[0]] if q and q[0].head else []
            pairs |= {(p, f.sclass) for f in heads}
        if self.owner is not None:
            pairs.add((self.owner, self.owner_class))
        counts = [0] * 4
        for _, c in pairs:
            counts[c] += 1
        return counts

    def step(self, now, column, row_credit):
        virtual = self.rule in VIRTUAL
        if self.owner is None:
            heads = [p for p in self.ports if self.queues[p] and self.queues[p][0].head]
            if not heads:
                return
            if self.rule in RANKED:
                self.deficits.refill(self.ranked_active())
                picks = [((self.deficits.positive(self.queues[p][0].sclass), -self.queues[p][0].stamp), p)
                         for p in heads]
            elif self.rule in GLOBAL_CLOCK:
                self.deficits.refill({self.queues[p][0].sclass for p in self.ports if self.queues[p]})
                picks = []
                for p in heads:
                    f = self.queues[p][0]
                    clock = self.clock[f.sclass] if self.rule in CLASS_CLOCKED else now
                    positive = self.rule in WEIGHED or self.deficits.positive(f.sclass)
                    picks.append(((positive, -vtime_rank(f.stamp, clock)), p))
            elif virtual:
                picks = [(-self.queues[p][0].stamp, p) for p in heads]
            else:
                if self.mode == "present":
                    fronts = {self.queues[p][0].sclass for p in self.ports if self.queues[p]}
                    self.deficits.refill(fronts)
                else:
                    self.refill()
                picks = []
                for p in heads:
                    c = self.queues[p][0].sclass
                    wanted = self.want[c] if self.rule in ("R2", "R2pulse") else False
                    picks.append(((wanted, self.deficits.positive(c)), p))
            if self.mode == "fix":
                best = max(s for s, _ in picks)
                classes = sorted({self.queues[p][0].sclass for s, p in picks if s == best})
                c = min(classes, key=lambda k: (k - self.pointer_class - 1) % 4)
                tied = [(s, p) for s, p in picks if s == best and self.queues[p][0].sclass == c]
                self.owner = round_robin(tied, self.class_pointer[c], COLUMNS)
                self.class_pointer[c] = self.owner
                self.pointer_class = c
            else:
                self.owner = round_robin(picks, self.pointer, COLUMNS)
            self.owner_class = self.queues[self.owner][0].sclass
            self.pointer = self.owner
            if self.rule == "R2pulse":
                self.want[self.owner_class] = False
        p = self.owner
        q = self.queues[p]
        if not q or self.column_credits == 0:
            return
        flit = q.popleft()
        if self.rule in RANKED:
            self.deficits.refill(self.ranked_active() | {flit.sclass})
        elif self.mode != "present":
            self.refill([flit.sclass])
        elif not virtual:
            self.deficits.refill({flit.sclass} | {self.queues[k][0].sclass for k in self.ports if self.queues[k]})
        self.deficits.charge(flit.sclass)
        self.column_credits -= 1
        column.send(now, flit)
        row_credit[p].send(now, 1)
        if flit.tail:
            self.owner = None


class Output:
    """Output allocator for link VC 0 among the column buffers of the rows."""

    def __init__(self, rows, rule):
        self.rows = rows
        self.rule = rule
        self.buffers = {r: collections.deque() for r in rows}
        self.mode = output_mode(rule)
        self.limit = bound(rule)
        per_class = self.mode != "present"
        cap = (lambda c: 2 * WEIGHTS[c]) if per_class else None
        self.classes = Deficits(range(4), lambda c: WEIGHTS[c], cap=cap)
        if per_class:
            keys = [(r, c) for r in rows for c in range(4)]
        else:
            keys = list(rows)
        self.row_deficits = Deficits(keys, lambda k: self.requester_count(k))
        self.counts = {}
        self.pointer = 0
        self.owner = None
        self.owner_class = None
        self.last_stamp = 0
        self.class_stamp = [0] * 4
        self.hidden = self.mode != "present" or rule in HIDDEN + GLOBAL_CLOCK

    def requester_count(self, key):
        return max(1, self.counts.get(key, 1))

    def class_active(self):
        if self.hidden:
            active = {f.sclass for r in self.rows for f in self.buffers[r] if f.head}
        else:
            active = {self.buffers[r][0].sclass for r in self.rows if self.buffers[r] and self.buffers[r][0].head}
        if self.owner is not None:
            active.add(self.owner_class)
        return active

    def wants(self):
        """Per row and class: the class is positive here and its heads in the row sit behind another class."""
        out = {}
        for r in self.rows:
            q = self.buffers[r]
            front = q[0].sclass if q else None
            hidden = {f.sclass for f in q if f.head} - {front}
            out[r] = [c in hidden and self.classes.positive(c) for c in range(4)]
        return out

    def step(self, now, column_credit, sent):
        virtual = self.rule in VIRTUAL
        if self.owner is None:
            heads = [r for r in self.rows if self.buffers[r] and self.buffers[r][0].head]
            if not heads:
                return
            per_class = self.mode != "present"
            if self.rule in GLOBAL_CLOCK and self.rule != "VTn":
                self.classes.refill(self.class_active(), payback=True)
            elif self.mode == "bank":
                self._bank(heads)
            elif not virtual or self.rule in ("R3out", "R4out") + RANKED:
                self.classes.refill(self.class_active())
            if self.rule in GLOBAL_CLOCK:
                picks = []
                for r in heads:
                    f = self.buffers[r][0]
                    clock = self.class_stamp[f.sclass] if self.rule in CLASS_CLOCKED else now
                    positive = self.rule == "VTn" or self.classes.positive(f.sclass)
                    picks.append(((positive, -vtime_rank(f.stamp, clock)), r))
            elif virtual:
                picks = []
                for r in heads:
                    f = self.buffers[r][0]
                    standing = -f.stamp
                    if self.rule in ("R3out", "R4out") + RANKED:
                        standing = (self.classes.positive(f.sclass), -f.stamp)
                    picks.append((standing, r))
            else:
                if self.mode == "bank":
                    pass
                elif per_class:
                    for c in range(4):
                        live = {(r, c) for r in self.rows
                                if any(f.head and f.sclass == c for f in self.buffers[r])}
                        if self.owner is not None and self.owner_class == c:
                            live.add((self.owner, c))
                        self._refill_rows(live, c)
                else:
                    live = {r for r in self.rows if self.buffers[r]}
                    if self.owner is not None:
                        live.add(self.owner)
                    self.row_deficits.refill(live)
                picks = []
                for r in heads:
                    c = self.buffers[r][0].sclass
                    key = (r, c) if per_class else r
                    picks.append(((self.classes.positive(c), self.row_deficits.positive(key)), r))
            self.owner = round_robin(picks, self.pointer, ROWS)
            self.owner_class = self.buffers[self.owner][0].sclass
            self.pointer = self.owner
        r = self.owner
        if not self.buffers[r]:
            return
        flit = self.buffers[r].popleft()
        self.classes.charge(flit.sclass)
        if self.mode != "present":
            self.row_deficits.charge((r, flit.sclass))
        elif not virtual and self.rule not in GLOBAL_CLOCK:
            self.row_deficits.charge(r)
        self.last_stamp = flit.stamp
        self.class_stamp[flit.sclass] = flit.stamp
        column_credit[r].send(now, 1)
        sent.append(flit)
        if flit.tail:
            self.owner = None

    def _bank(self, heads):
        if self.limit is None:
            class_limit = lambda c: 2 * WEIGHTS[c]
            row_limit = lambda k: 2 * self.requester_count(k)
            self.classes.floor = -2 * max(WEIGHTS)
            self.row_deficits.floor = -2 * 8
        else:
            class_limit = row_limit = lambda k: self.limit
            self.classes.floor = self.row_deficits.floor = -self.limit
        ready = {self.buffers[r][0].sclass for r in heads}
        self.classes.bank(self.class_active(), ready, class_limit)
        for c in range(4):
            live = {(r, c) for r in self.rows if any(f.head and f.sclass == c for f in self.buffers[r])}
            ready = {(r, c) for r in heads if self.buffers[r][0].sclass == c}
            self.row_deficits.bank(live, ready, row_limit)

    def _refill_rows(self, live, c):
        keys = [(r, c) for r in self.rows]
        if not live or any(self.row_deficits.count[k] > 0 for k in live):
            return
        for k in keys:
            if k in live:
                self.row_deficits.count[k] = min(self.row_deficits.count[k] + self.requester_count(k),
                                                 ROW_CAP * self.requester_count(k))
            elif self.row_deficits.count[k] > 0:
                self.row_deficits.count[k] = 0


def run(senders, output_port, rule, length, cycles, warmup, scale=None, off=None, lengths=None):
    """senders: {port: [classes]}, lengths: {port: flits} for senders with a length of their own.
    Returns flits sent per (port, class) over the window."""
    lengths = lengths or {}
    virtual = None
    if rule in ("R3", "R3out"):
        virtual = scale
    elif rule == "R3fan":
        virtual = len(senders)
    elif rule in SELF_CLOCKED:
        virtual = 16
    vtime_scale = len(senders) if VTIME_SCALE == "senders" else int(VTIME_SCALE)
    partners = {p: Partner(p, cl, lengths.get(p, length)) for p, cl in senders.items()}
    inputs = {p: Input(p, rule, virtual, vtime_scale) for p in senders}
    links = {p: Delay(LINK_DELAY) for p in senders}
    input_credits = {p: Delay(INPUT_CREDIT_DELAY) for p in senders}
    row_buses = {p: Delay(ROW_BUS_DELAY) for p in senders}
    row_credits = {p: Delay(ROW_CREDIT_DELAY) for p in senders}
    rows = sorted({p // COLUMNS for p in senders})
    switches = {r: Subswitch(r, [p for p in senders if p // COLUMNS == r], rule) for r in rows}
    columns = {r: Delay(COLUMN_DELAY) for r in rows}
    column_credits = {r: Delay(COLUMN_CREDIT_DELAY) for r in rows}
    wants = Delay(WANT_DELAY)
    broadcast = collections.deque()
    holder_counts = collections.deque()
    output = Output(rows, rule)
    counts = collections.Counter()
    sent = []
    metrics = {"busy": 0, "gap": 0, "spread": 0}
    last_head = {}

    for now in range(warmup + cycles):

        # landings
        for p in senders:
            for f in links[p].landed(now):
                inputs[p].take(f)
            partners[p].credits += len(input_credits[p].landed(now))
            for f in row_buses[p].landed(now):
                switches[p // COLUMNS].queues[p].append(f)
            inputs[p].row_credits += len(row_credits[p].landed(now))
        for r in rows:
            for f in columns[r].landed(now):
                output.buffers[r].append(f)
            switches[r].column_credits += len(column_credits[r].landed(now))
        for w in wants.landed(now):
            for r in rows:
                if rule == "R2":
                    switches[r].want = list(w[r])
                else:
                    switches[r].want = [a or b for a, b in zip(switches[r].want, w[r])]

        # requester counts to the output
        for r in rows:
            if output_mode(rule) != "present":
                by_class = switches[r].requesters_by_class(hidden=rule.endswith("L"))
                for c in range(4):
                    output.counts[(r, c)] = by_class[c]
            else:
                output.counts[r] = switches[r].requesters()

        # output allocator
        sent.clear()
        output.step(now, column_credits, sent)
        for f in sent:
            if now >= warmup:
                counts[(f.source, f.sclass)] += 1
                metrics["busy"] += 1
                if f.head:
                    if f.source in last_head:
                        metrics["gap"] = max(metrics["gap"], now - last_head[f.source])
                    last_head[f.source] = now
        if (rule in VIRTUAL or rule in GLOBAL_CLOCK) and rule != "VC" and now >= warmup:
            fronts = [output.buffers[r][0].stamp for r in rows if output.buffers[r]]
            if fronts:
                metrics["spread"] = max(metrics["spread"], max(fronts) - min(fronts))
        if rule in ("R2", "R2pulse"):
            wants.send(now, output.wants())
        if rule == "VC" or rule in CLASS_CLOCKED:
            broadcast.append(tuple(s // BROADCAST_STEP * BROADCAST_STEP for s in output.class_stamp))
            system_time = broadcast.popleft() if len(broadcast) > BROADCAST_DELAY else (0,) * 4
        else:
            broadcast.append(output.last_stamp // BROADCAST_STEP * BROADCAST_STEP)
            system_time = broadcast.popleft() if len(broadcast) > BROADCAST_DELAY else 0
        if rule not in SELF_CLOCKED + CLASS_CLOCKED:
            system_time = None
        if rule in CLASS_CLOCKED:
            for r in rows:
                switches[r].clock = list(system_time)

        # inputs holding each class, gathered per row and sent back with the clock
        holders = None
        if rule in COUNTED + WEIGHED:
            pairs = {(p, c) for p in senders for c in inputs[p].holds()}
            for r in rows if rule in ("R4n",) + WEIGHED else ():
                pairs |= {(f.source, f.sclass) for q in switches[r].queues.values() for f in q}
                pairs |= {(f.source, f.sclass) for f in output.buffers[r]}
            held = [0] * 4
            for _, c in pairs:
                held[c] += 1
            holder_counts.append(held)
            holders = holder_counts.popleft() if len(holder_counts) > COUNT_DELAY + BROADCAST_DELAY else [1] * 4

        # subswitches, row buses, partners
        for r in rows:
            switches[r].step(now, columns[r], row_credits)
        for p in senders:
            inputs[p].step(now, row_buses[p], input_credits[p], system_time, holders)
            if off is None or p != off[0] or not off[1] <= now < off[2]:
                partners[p].step(now, links[p])

    metrics["busy"] /= cycles
    return counts, metrics


def shares(counts, senders, expect=None):
    """Class share over target, and per-input share over an equal share within each class."""
    total = sum(counts.values())
    classes = sorted({c for cl in senders.values() for c in cl})
    weight_sum = sum(WEIGHTS[c] for c in classes)
    class_ratio = {}
    input_ratio = {}
    for c in classes:
        got = sum(v for (p, k), v in counts.items() if k == c)
        target = expect[c] if expect else WEIGHTS[c] / weight_sum
        class_ratio[c] = got / total / target
        members = [p for p, cl in senders.items() if c in cl]
        for p in members:
            input_ratio[(p, c)] = counts[(p, c)] / (got / len(members)) if got else 0.0
    return class_ratio, input_ratio


PLACEMENTS = {}
SENDER_SETS = {}
SENDER_LENGTHS = {}
EXPECTED = {}


def placement_senders(spec):
    """OUT:A:B:C puts a (classes 0 and 3), b (class 0) and c (class 3) on ports p = 8 x row + column."""
    ports = [int(x) for x in spec.split(":")]
    if len(ports) != 4 or len(set(ports)) != 4 or not all(0 <= p < ROWS * COLUMNS for p in ports):
        raise ValueError(f"placement {spec}: want OUT:A:B:C, four different ports below {ROWS * COLUMNS}")
    output_port, a, b, c = ports

    # The model has no output row or column, so OUT only names the run.
    return {a: [0, 3], b: [0], c: [3]}, output_port


def load_placements(path):
    """One case a line, # starts a comment. Either name, output, a, b and c, or name, output
    and PORT/CLASSES for every sender (2/03 sends classes 0 and 3 from port 2), or
    PORT/CLASSES/LENGTH for a sender with packets of its own length, then optionally
    expect=CLASS:FRACTION,... to replace the class shares by weight."""
    names = []
    for line in open(path):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        name, ports = fields[0], fields[1:]
        if all(f.isdigit() for f in ports):
            PLACEMENTS[name] = ":".join(ports)
            placement_senders(PLACEMENTS[name])
        else:
            senders = {}
            for field in ports[1:]:
                if field.startswith("expect="):
                    pairs = (item.split(":") for item in field[len("expect="):].split(","))
                    EXPECTED[name] = {int(c): eval_fraction(f) for c, f in pairs}
                    continue
                port, classes, *length = field.split("/")
                senders[int(port)] = [int(c) for c in classes]
                if length:
                    SENDER_LENGTHS.setdefault(name, {})[int(port)] = int(length[0])
            if len(senders) < 2 or not all(0 <= p < ROWS * COLUMNS for p in senders):
                raise ValueError(f"case {name}: want OUTPUT then two or more PORT/CLASSES")
            SENDER_SETS[name] = (senders, int(ports[0]))
        names.append(name)
    return names


def eval_fraction(text):
    top, _, bottom = text.partition("/")
    return int(top) / int(bottom or 1)


def case_senders(name):
    if name in PLACEMENTS:
        return placement_senders(PLACEMENTS[name])
    if name in SENDER_SETS:
        return SENDER_SETS[name]
    if ":" in name:
        return placement_senders(name)
    if name == "case1":
        return {2: [0, 3], 36: [0], 21: [3]}, 62
    if name == "case1swap":
        return {2: [0, 3], 21: [0], 36: [3]}, 62
    if name == "case2":
        return {48: [0, 3], 56: [0], 52: [3]}, 14
    if name == "hotspot":
        return {p: [0] for p in range(63)}, 63
    if name == "rowsizes":
        sizes = [3, 8, 1, 6, 2, 7, 5, 4]
        return {r * COLUMNS + k: [0] for r, n in enumerate(sizes) for k in range(n)}, 63
    if name == "hotspot4":
        return {p: [0, 1, 2, 3] for p in range(63)}, 63
    if name.startswith("hotspot_split_"):
        output_port = int(name.split("_")[2])
        return {p: [p % 4] for p in range(ROWS * COLUMNS) if p != output_port}, output_port
    raise ValueError(name)


def case_weights(name):
    """A name ending in _weights_A_B_C_D runs with those class weights."""
    if "_weights_" in name:
        return [int(w) for w in name.split("_weights_")[1].split("_")]
    return list(RESET_WEIGHTS)


def summary(rule, case, length, cycles, warmup, scale=None):
    WEIGHTS[:] = case_weights(case)
    senders, output_port = case_senders(case)
    if scale is None:
        scale = sum(WEIGHTS[c] for cl in senders.values() for c in cl)
    lengths = SENDER_LENGTHS.get(case)
    counts, metrics = run(senders, output_port, rule, length, cycles, warmup, scale, lengths=lengths)
    if lengths:
        length = "+".join(dict.fromkeys(str(lengths.get(p, length) or "1/33") for p in senders))
    class_ratio, input_ratio = shares(counts, senders, EXPECTED.get(case))
    worst = max(abs(v - 1) for v in list(class_ratio.values()) + list(input_ratio.values()))
    scale = len(senders) if VTIME_SCALE == "senders" else VTIME_SCALE
    return {"rule": rule, "case": case, "length": length, "scale": scale, "classes": class_ratio,
            "low": min(input_ratio.values()), "high": max(input_ratio.values()),
            "pass": worst <= 0.05, **metrics}


def table(rules, cases, lengths, cycles, warmup, jobs):
    import multiprocessing
    runs = [(r, c, n, cycles[c.startswith(("hotspot", "rowsizes"))], warmup)
            for r in rules for c in cases for n in lengths]
    with multiprocessing.Pool(jobs) as pool:
        results = pool.starmap(summary, runs)
    print("| rule | K | case | flits | class shares / target | inputs / equal share | link | head gap | stamp spread"
          " | verdict |")
    print("|---|---|---|---|---|---|---|---|---|---|")
    for s in results:
        classes = " ".join(f"{v:.3f}" for v in s["classes"].values())
        verdict = "pass" if s["pass"] else "miss"
        print(f"| {s['rule']} | {s['scale']} | {s['case']} | {s['length'] or '1/33'} | {classes} | {s['low']:.3f} to {s['high']:.3f}"
              f" | {s['busy']:.3f} | {s['gap']} | {s['spread']:.0f} | {verdict} |")


def main():
    global BROADCAST_DELAY, BROADCAST_STEP, WANT_DELAY, COUNT_DELAY, SWEEP, VTIME_SCALE
    parser = argparse.ArgumentParser()
    parser.add_argument("--rule", default="present", choices=RULES)
    parser.add_argument("--case", default="case1", help="a named case, a name from --placements, or OUT:A:B:C")
    parser.add_argument("--length", type=int, default=1, help="flits per packet, 0 for 1 and 33 mixed")
    parser.add_argument("--cycles", type=int, default=2400)
    parser.add_argument("--warmup", type=int, default=300)
    parser.add_argument("--scale", type=float, default=None, help="R3 scale, the sum of the weights of all flows if left out")
    parser.add_argument("--want-delay", type=int, default=WANT_DELAY)
    parser.add_argument("--detail", action="store_true")
    parser.add_argument("--table", action="store_true")
    parser.add_argument("--off", default=None, help="port:start:end, the partner sends nothing in between")
    parser.add_argument("--broadcast-delay", type=int, default=BROADCAST_DELAY)
    parser.add_argument("--broadcast-step", type=int, default=BROADCAST_STEP)
    parser.add_argument("--count-delay", type=int, default=COUNT_DELAY,
                        help="cycles from an input's class bits to the output's count, before the broadcast")
    parser.add_argument("--vtime-scale", default=str(VTIME_SCALE),
                        help="K of the VT rules, or 'senders' for the number of senders")
    parser.add_argument("--sweep", type=int, default=SWEEP, help="cycles between two stamp compares of one input")
    parser.add_argument("--rules", default=",".join(RULES))
    parser.add_argument("--cases", default=None, help="the six named cases, or the placements' names if given")
    parser.add_argument("--placements", default=None,
                        help="comma-separated files of named cases, as OUT:A:B:C or OUTPUT PORT/CLASSES ...")
    parser.add_argument("--hotspot-cycles", type=int, default=30000)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--lengths", default="1,4", help="packet lengths of --table, 0 for 1 and 33 mixed")
    args = parser.parse_args()

    BROADCAST_DELAY = args.broadcast_delay
    BROADCAST_STEP = args.broadcast_step
    WANT_DELAY = args.want_delay
    COUNT_DELAY = args.count_delay
    SWEEP = args.sweep
    VTIME_SCALE = args.vtime_scale if args.vtime_scale == "senders" else int(args.vtime_scale)
    off = tuple(int(x) for x in args.off.split(":")) if args.off else None
    cases = "case1,case1swap,case2,hotspot,hotspot4,rowsizes"
    if args.placements:
        cases = ",".join(name for path in args.placements.split(",") for name in load_placements(path))
    if args.cases:
        cases = args.cases

    if args.table:
        table(args.rules.split(","), cases.split(","), [int(n) for n in args.lengths.split(",")],
              {False: args.cycles, True: args.hotspot_cycles}, args.warmup, args.jobs)
        return 0

    WEIGHTS[:] = case_weights(args.case)
    senders, output_port = case_senders(args.case)
    scale = args.scale
    if scale is None:
        scale = sum(WEIGHTS[c] for cl in senders.values() for c in cl)
    lengths = SENDER_LENGTHS.get(args.case)
    counts, metrics = run(senders, output_port, args.rule, args.length, args.cycles, args.warmup, scale, off,
                          lengths)
    class_ratio, input_ratio = shares(counts, senders, EXPECTED.get(args.case))
    low = min(input_ratio.values())
    high = max(input_ratio.values())
    classes = " ".join(f"c{c}={v:.3f}" for c, v in class_ratio.items())
    worst = max(abs(v - 1) for v in list(class_ratio.values()) + list(input_ratio.values()))
    verdict = "pass" if worst <= 0.05 else "miss"
    length = args.length or "1/33"
    print(f"{args.rule:8s} {args.case:9s} len={length} classes {classes} inputs {low:.3f}..{high:.3f} {verdict}"
          f" link {metrics['busy']:.3f} gap {metrics['gap']} spread {metrics['spread']:.0f}")
    if args.detail:
        for (p, c), v in sorted(input_ratio.items()):
            print(f"  input {p} class {c}: {counts[(p, c)]} flits, {v:.3f}")


if __name__ == "__main__":
    sys.exit(main())
