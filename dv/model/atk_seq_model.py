"""Sequencer of one feed, cycle by cycle from its port events: first arrival wins, store and forward."""

from collections import Counter

LINE_A, LINE_B, LINE_R = 0, 1, 2
LAT = 4
INDEX_SIZE = 80
HISTORY_DEPTH = 16
DELIVER, DUP, HELD, DROP = 0, 1, 2, 3
VERDICT_NAMES = {DELIVER: "DELIVER", DUP: "DUP", HELD: "HELD", DROP: "DROP"}
KIND_GAP, KIND_LOST, KIND_REORDER = 4, 5, 7
RING_GAP, RING_OVERFLOW = 2, 3
TIMEOUT, WINDOW, QUOTA, SESSION, IMMEDIATE = 0, 1, 2, 3, 4
MASK40 = (1 << 40) - 1
MASK64 = (1 << 64) - 1
FAULT_DISTANCE = 1 << 31
TQ_PER_NS = 4
TQ_PER_CYCLE = 4 * 2.6042

def signed40(value):
    value &= MASK40
    return value - (1 << 40) if value & (1 << 39) else value


def age_of(now, time):
    return max(signed40(now - time), 0)


class Settled:
    """Disjoint closed intervals of settled numbers; the first one holds everything below E."""

    def __init__(self, expected):
        self.spans = [[-(1 << 70), expected - 1]]

    def run_end(self):
        return self.spans[0][1]

    def __contains__(self, number):
        return any(low <= number <= high for low, high in self.spans)

    def add(self, low, high):
        spans = [[low, high]]
        for span in self.spans:
            if span[1] < low - 1 or span[0] > high + 1:
                spans.append(span)
            else:
                spans[0] = [min(span[0], spans[0][0]), max(span[1], spans[0][1])]
        self.spans = sorted(spans)


class Packet:
    """One PKT event taken by the sequencer, a heartbeat or a REFUSED event included."""

    def __init__(self, event, serial, cycle, now):
        self.line = event["line"]
        self.session = event["session"]
        self.first = event["seq"]
        self.count = event["count"]
        self.cell = event.get("cell", 0)
        self.tq = event.get("tq", 0) & MASK40
        self.tag = event.get("tag")
        self.heartbeat = bool(event.get("heartbeat"))
        self.serial = serial
        self.start_cycle = cycle
        self.start_now = now
        self.context = None
        self.role = None            # entry, duplicate, stale, fault, reorder
        self.early = False
        self.copy = False
        self.ready = False
        self.key = None
        self.late = False
        self.received = 0
        self.first_copies = 0
        self.ended = False
        self.valid = 0
        self.trunc = False
        self.cut = False
        self.closed = False         # the port's END has been taken
        self.waiting = None         # a cut packet's count-0 outcome, held for its END
        self.abandoned = False
        self.reveal = None          # (start time, line, packet time)
        self.outcome = None

    def last_valid(self):
        return self.first + self.valid - 1

    def last(self):
        """The announced last number while the packet arrives, the last valid one after its END."""
        return self.last_valid() if self.ended else self.first + self.count - 1

    def order(self):
        return (self.key, self.serial)

    def name(self):
        return "%s%d+%d" % ("ABR"[self.line], self.first, self.count)


class Context:
    """E, the settled numbers, the entries and the heartbeat mark of one session."""

    def __init__(self, session, expected):
        self.session = session
        self.expected = expected
        self.settled = Settled(expected)
        self.lost = []              # [first, last] of lost records at or above E
        self.entries = []
        self.mark = None            # (number, reveal)
        self.reported_last = None
        self.change_now = None
        self.flushing = False

    def run_end(self):
        return self.settled.run_end()

    def reported(self):
        return self.reported_last is not None and self.run_end() + 1 <= self.reported_last

    def ordered(self):
        return sorted(self.entries, key=Packet.order)


class SequencerModel:
    def __init__(self, cfg):
        self.cfg = dict(window=0, reorder_to=0, recover_to=0, start_seq=1, silence_to=0, drain_to=0,
                        enable=1, ports=(0, 1, 2))
        self.cfg.update(cfg)
        self.verdicts = []          # (cycle, packet, index, code)
        self.outcomes = []          # (cycle, packet, fields)
        self.records = []           # (cycle, ring, fields)
        self.skews = []             # (cycle, signed value)
        self.counts = Counter()
        self.trace_lines = []
        self.serial = 0
        self.cycle = 0
        self.now = 0
        self.open = [None, None, None]
        self.packets = []
        self.pending_gap = False
        self.in_timeouts = False
        self.enabled = bool(self.cfg["enable"])
        self.clear_feed()

    def clear_feed(self):
        self.current = None
        self.old = None
        self.previous = None        # (session, saved E)
        self.last_live = None
        self.history = []           # (line, session, first, packet time)

    # OUTPUTS
    def trace(self, text):
        self.trace_lines.append("%d %s" % (self.cycle, text))

    def count(self, name, amount=1):
        self.counts[name] += amount

    def outcome(self, packet, first=0, count=0):
        if packet.outcome is not None or packet.waiting is not None:
            return
        # The port's writer owns a cut packet's cells until its END, so a count-0 outcome waits for it.
        if packet.cut and not packet.closed and count == 0:
            packet.waiting = (first, count)
            self.trace("outcome %s waits for its END" % packet.name())
            return
        gap = False
        if count:
            gap, self.pending_gap = self.pending_gap, False
        packet.outcome = dict(cell=packet.cell, first=first, count=count, gap=gap, recovered=packet.line == LINE_R,
                              held=packet.early, line=packet.line, trunc=packet.trunc)
        self.outcomes.append((self.cycle, packet, packet.outcome))
        self.trace("outcome %s first %d count %d" % (packet.name(), first, count))

    def record(self, ring, fields):
        self.records.append((self.cycle, ring, fields))

    def timeouts_zero(self):
        return self.cfg["reorder_to"] == 0 and self.cfg["recover_to"] == 0

    def contexts(self):
        return [context for context in (self.old, self.current) if context is not None]

    # RUN AND HOLES
    def settle(self, context, low, high):
        context.settled.add(low, high)
        run_end = context.run_end()
        for entry in context.entries:
            if not entry.ready and entry.first <= run_end + 1:
                entry.ready = True
        if context.mark is not None and context.mark[0] <= run_end + 1:
            context.mark = None

    def lowest_waiting(self, context):
        """The lowest early entry that is not ready, first in index order on a tie."""
        waiting = [entry for entry in context.entries if not entry.ready]
        return min(waiting, key=Packet.order) if waiting else None

    def ready_arriving(self, context):
        return any(entry.ready and not entry.ended for entry in context.entries)

    def hole(self, context, extra=None):
        """The open hole as (end, reveal) with end exclusive, or None. extra is a window-full packet."""
        if self.ready_arriving(context):
            return None
        start = context.run_end() + 1
        items = [(entry.first, 0, entry.serial, entry.reveal) for entry in context.entries if not entry.ready]
        if context.mark is not None and context.mark[0] > start:
            items.append((context.mark[0], 1, 0, context.mark[1]))
        if extra is not None and extra[0] > start:
            items.append((extra[0], 2, 0, extra[1]))
        if not items:
            return None
        # The earliest start time of the waiting entries, the mark and a window-full packet gives the
        # record's line and time: an entry, then the mark, then the window-full packet on a tie, and the
        # entry that started first.
        end = min(item[0] for item in items)
        return end, min(items, key=lambda item: (item[3][0], item[1], item[2]))[3]

    def gap_record(self, context, last, reveal):
        self.count("GAPS")
        context.reported_last = last
        self.hole_record(KIND_GAP, context, last, reveal, 0)

    def hole_record(self, kind, context, last, reveal, reason):
        first = context.run_end() + 1
        self.trace("%s %d-%d reason %d" % ("gap" if kind == KIND_GAP else "lost", first, last, reason))
        # due marks a record of the timeouts step, which the design may send up to 24 cycles late.
        self.record(RING_GAP, dict(kind=kind, reason=reason, line=reveal[1], port=0, seq_first=first & MASK64,
                                   seq_last=last & MASK64, tq=reveal[2], due=self.in_timeouts))

    def declare(self, context, end, reveal, reason):
        """A gap record unless reported, then one lost record for R + 1 to end - 1, settled at once. A reported
        hole is cut at its gap record's last number."""
        if context.reported():
            end = min(end, context.reported_last + 1)
        first, last = context.run_end() + 1, end - 1
        if not context.reported():
            self.gap_record(context, last, reveal)
        self.count("LOST")
        self.hole_record(KIND_LOST, context, last, reveal, reason)
        context.lost.append([first, last])
        self.settle(context, first, last)
        self.skip_lost(context)

    def declare_below(self, context, limit, reason, extra=None):
        """Declare the holes from R + 1 one by one, cut at the mark, until R + 1 reaches limit."""
        while context.run_end() + 1 < limit:
            found = self.hole(context, extra)
            if found is None:
                return
            end, reveal = found
            self.declare(context, min(end, limit), reveal, reason)

    def skip_lost(self, context):
        moved = True
        while moved:
            moved = False
            for span in list(context.lost):
                if span[1] < context.expected:
                    context.lost.remove(span)
                elif span[0] <= context.expected:
                    context.expected = span[1] + 1
                    context.lost.remove(span)
                    self.pending_gap = True
                    moved = True

    # RELEASE
    def head(self, context):
        """The reached entry that is not passed and started first."""
        reached = [entry for entry in context.entries
                   if entry.first <= context.expected <= entry.last()]
        return min(reached, key=lambda entry: entry.serial) if reached else None

    def passed(self, context):
        """The ended entry below E that started first."""
        passed = [entry for entry in context.entries if entry.ended and entry.last() < context.expected]
        return min(passed, key=lambda entry: entry.serial) if passed else None

    def can_release(self, context):
        head = self.head(context)
        return head is not None and head.ended or self.passed(context) is not None

    def release_head(self, context):
        """Release the head once it has ended or pass an ended entry below E, whichever started first;
        True when one left."""
        head = self.head(context)
        passed = self.passed(context)
        if head is None or not head.ended or passed is not None and passed.serial < head.serial:
            head = passed
            if head is None:
                return False
            context.entries.remove(head)
            self.trace("pass %s" % head.name())
            self.outcome(head)
            return True
        context.entries.remove(head)
        start = context.expected
        self.trace("release %s from %d" % (head.name(), start))
        self.outcome(head, start - head.first, head.first + head.valid - start)
        context.expected = head.first + head.valid
        self.skip_lost(context)
        return True

    def flush_step(self):
        old = self.old
        if self.release_head(old):
            return
        found = self.hole(old)
        if found is not None:
            self.declare(old, found[0], found[1], SESSION)
            return
        if old.entries:
            raise AssertionError("flush: entry %s above E %d with no hole" % (old.ordered()[0].name(), old.expected))
        self.trace("flush done, E %d saved" % old.expected)
        self.previous = (old.session, old.expected)
        self.history = [item for item in self.history if item[1] != old.session]
        self.old = None

    # TIMEOUTS
    def timeouts(self, context):
        self.in_timeouts = True
        try:
            self.timeouts_of(context)
        finally:
            self.in_timeouts = False

    def timeouts_of(self, context):
        reorder = self.cfg["reorder_to"] * TQ_PER_NS
        lost_at = reorder + self.cfg["recover_to"] * TQ_PER_NS
        reason = IMMEDIATE if self.timeouts_zero() else TIMEOUT
        while True:
            found = self.hole(context)
            if found is None:
                return
            end, reveal = found
            age = age_of(self.now, reveal[0])
            if not context.reported() and age >= reorder:
                self.gap_record(context, end - 1, reveal)
            if age < lost_at:
                return
            self.declare(context, end, reveal, reason)

    def drain_end(self):
        old = self.old
        if old is None or old.flushing:
            return
        if age_of(self.now, old.change_now) < self.cfg["drain_to"] * TQ_PER_NS:
            return
        self.trace("drain of the old session ends")
        old.flushing = True
        for entry in old.entries:
            if not entry.ended:
                entry.ended = True
                entry.cut = True
                entry.valid = entry.received
                entry.trunc = False

    # VERDICTS
    def message(self, packet, index):
        packet.received = index + 1
        number = packet.first + index
        context = packet.context
        if not self.enabled or packet.abandoned:
            code = DROP
        elif packet.role in ("stale", "fault", "reorder") or packet.cut:
            code = DROP
        elif number in context.settled:
            code = DUP
        else:
            self.settle(context, number, number)
            packet.first_copies += 1
            code = HELD if packet.early else DELIVER
        if code in (DELIVER, HELD):
            self.count("DELIVERED")
        elif code == DUP:
            self.count("DUPLICATE")
        self.verdicts.append((self.cycle + LAT, packet, index, code))
        self.trace("%s %d %s" % (packet.name(), number, VERDICT_NAMES[code]))

    # ENDS
    def end(self, packet, valid, trunc):
        packet.closed = True
        if packet.cut:
            if packet.waiting is not None:
                first, count = packet.waiting
                packet.waiting = None
                self.outcome(packet, first, count)
            return
        if packet.outcome is not None and packet.role == "entry":
            return
        packet.ended = True
        packet.valid = valid
        packet.trunc = bool(trunc)
        if packet.role != "entry" or packet.abandoned:
            self.outcome(packet)
            return
        context = packet.context
        if packet.first_copies == 0:
            self.trace("nothing received %s" % packet.name())
            context.entries.remove(packet)
            self.outcome(packet)
        if packet.trunc:
            self.raise_mark(context, packet.first + packet.count, (self.now, packet.line, packet.tq))

    # STARTS
    def classify(self, packet):
        """The context of a PKT, heartbeat or REFUSED event after the session rules, or None (stale)."""
        session = packet.session
        current, old = self.current, self.old
        if current is not None and session == current.session:
            return current
        if old is not None and session == old.session and not old.flushing:
            return old
        if current is None:
            self.trace("first session at %d" % packet.first)
            self.current = Context(session, packet.first)
            self.count("SESSIONS")
            return self.current
        if old is not None:
            return None
        expected = self.cfg["start_seq"]
        if self.previous is not None and session == self.previous[0]:
            if age_of(self.now, self.last_live) < self.cfg["silence_to"] * TQ_PER_NS:
                return None
            expected = self.previous[1]
            self.trace("takeback at %d" % expected)
        else:
            self.trace("session change, E %d" % expected)
        current.change_now = self.now
        self.old = current
        self.current = Context(session, expected)
        self.count("SESSIONS")
        return self.current

    def index_used(self):
        return sum(len(context.entries) for context in self.contexts())

    def window_used(self):
        # A slot is a first number, so a copy keeps it after the entry it copied is freed.
        return sum(len({entry.first for entry in context.entries if entry.early and not entry.ready})
                   for context in self.contexts())

    def insert(self, context, packet, early):
        packet.role = "entry"
        packet.early = early
        packet.ready = not early
        packet.key = packet.first if early else context.run_end() + 1
        packet.reveal = (self.now, packet.line, packet.tq)
        context.entries.append(packet)
        if early:
            self.count("HELD")
        self.trace("%s %s key %d" % ("hold" if early else "run", packet.name(), packet.key))

    def index_order(self):
        ordered = []
        for context in self.contexts():
            ordered.extend(context.ordered())
        return ordered

    def reorder_drop(self, packet):
        self.trace("reorder drop %s" % packet.name())
        packet.role = "reorder"
        self.count("REORDER")
        self.record(RING_OVERFLOW, dict(kind=KIND_REORDER, reason=0, line=packet.line,
                                        port=self.cfg["ports"][packet.line], seq_first=packet.first & MASK64,
                                        seq_last=packet.count, tq=packet.tq))

    def too_far(self, context, number):
        return FAULT_DISTANCE <= (number - context.expected) & MASK64 < 1 << 63

    def start(self, packet):
        context = self.classify(packet)
        if context is None:
            self.trace("stale %s" % packet.name())
            packet.role = "stale"
            self.count("STALE")
            return
        packet.context = context
        if context is self.current:
            self.last_live = self.now
        if packet.heartbeat:
            self.heartbeat(context, packet)
            return
        self.skew(packet, context)
        first, run_end = packet.first, context.run_end()
        if self.too_far(context, first):
            self.trace("session fault %s" % packet.name())
            packet.role = "fault"
            self.count("STALE")
            return
        if first + packet.count - 1 <= run_end:
            packet.role = "duplicate"
            if packet.line == LINE_R:
                packet.late = True
                self.count("LATE_RECOV")
            self.trace("duplicate packet %s" % packet.name())
            return
        if self.index_used() >= INDEX_SIZE:
            self.reorder_drop(packet)
            return
        if first <= run_end + 1:
            self.insert(context, packet, False)
            return
        packet.copy = any(entry.first == first for entry in context.entries)
        if packet.copy or self.window_used() < self.cfg["window"]:
            self.insert(context, packet, True)
            return
        self.window_full(context, packet)

    def window_full(self, context, packet):
        first = packet.first
        reveal = (self.now, packet.line, packet.tq)
        lowest = self.lowest_waiting(context)
        if self.ready_arriving(context) or context is self.current and self.old is not None:
            self.reorder_drop(packet)
            return
        if lowest is None or first < lowest.first:
            self.trace("window full below the held entries at %s" % packet.name())
            self.declare_below(context, first, WINDOW, (first, reveal))
            self.insert(context, packet, False)
            return
        if not lowest.ended:
            self.reorder_drop(packet)
            return
        self.trace("window full above %s at %s" % (lowest.name(), packet.name()))
        self.declare_below(context, lowest.first, WINDOW, (first, reveal))
        self.insert(context, packet, first > context.run_end() + 1)

    def raise_mark(self, context, number, reveal):
        if number <= context.run_end() + 1:
            return
        if context.mark is None:
            context.mark = (number, reveal)
        else:
            earlier = reveal if reveal[0] < context.mark[1][0] else context.mark[1]
            context.mark = (max(context.mark[0], number), earlier)

    def heartbeat(self, context, packet):
        number = packet.first
        self.trace("heartbeat %s%d" % ("ABR"[packet.line], number))
        if self.too_far(context, number):
            self.trace("session fault")
            self.count("STALE")
            return
        self.raise_mark(context, number, (self.now, packet.line, packet.tq))

    def refused(self, packet):
        context = self.classify(packet)
        if context is None:
            return
        if context is self.current:
            self.last_live = self.now
        if context is not self.current or self.old is not None or self.ready_arriving(context):
            return
        lowest = self.lowest_waiting(context)
        if lowest is None:
            return
        self.trace("quota refusal %s" % packet.name())
        self.declare_below(context, lowest.first, QUOTA)

    def skew(self, packet, context):
        if packet.line not in (LINE_A, LINE_B):
            return
        other = LINE_B - packet.line
        partner = next((time for line, session, first, time in reversed(self.history)
                        if line == other and session == context.session and first == packet.first), None)
        if partner is not None:
            tq_a, tq_b = (partner, packet.tq) if other == LINE_A else (packet.tq, partner)
            value = signed40(tq_b - tq_a)
            self.skews.append((self.cycle, value))
            self.count("SKEW")
            self.trace("skew %d" % value)
        elif packet.first in context.settled:
            self.count("SKEW")
            self.trace("lagging copy without a partner")
        self.history.append((packet.line, context.session, packet.first, packet.tq))
        del self.history[:-HISTORY_DEPTH]

    # FEED ENABLE
    def set_enable(self, enable, cycle=None):
        """ENABLE as it reads from the cycle given on; taken before that cycle's events."""
        if cycle is not None:
            self.cycle = cycle
        enable = bool(enable)
        if enable == self.enabled:
            return
        self.enabled = enable
        self.trace("feed %s" % ("enabled" if enable else "disabled"))
        if enable:
            self.clear_feed()
            return
        for entry in sorted(self.index_order(), key=lambda entry: entry.serial):
            entry.abandoned = True
            if entry.ended:
                self.outcome(entry)
        for packet in self.open:
            if packet is not None:
                packet.abandoned = True
        self.clear_feed()

    # CYCLE
    def step(self, cycle, now, events=()):
        """One clock cycle: messages, ends, drain end with timeouts or a flush step, the release step,
        then starts, each group in line order."""
        self.cycle = cycle
        self.now = now
        order = {"MSG": 0, "END": 1, "PKT": 2, "REFUSED": 2}
        events = sorted(events, key=lambda event: (order[event["kind"]], event["line"], event.get("index", 0)))
        for event in events:
            if event["kind"] == "MSG":
                self.serial += 1
                packet = self.open[event["line"]]
                if packet is not None:
                    self.message(packet, event["index"])
        for event in events:
            if event["kind"] == "END":
                self.serial += 1
                packet = self.open[event["line"]]
                if packet is not None:
                    self.end(packet, event["index"], event.get("trunc", 0))
                    self.open[event["line"]] = None
        if self.enabled:
            self.drain_end()
            if self.old is not None:
                self.timeouts(self.old)
                if self.old.flushing:
                    self.flush_step()
                else:
                    self.release_head(self.old)
            elif self.current is not None:
                self.timeouts(self.current)
                self.release_head(self.current)
        for event in events:
            if event["kind"] not in ("PKT", "REFUSED"):
                continue
            self.serial += 1
            if not self.enabled:
                continue
            packet = Packet(event, self.serial, cycle, now)
            if event["kind"] == "REFUSED":
                packet.role = "refused"
                self.refused(packet)
                continue
            if not packet.heartbeat:
                self.packets.append(packet)
                self.open[packet.line] = packet
            self.trace("start %s" % packet.name())
            self.start(packet)

    def busy(self):
        """True when the next cycle can change state without any event."""
        if not self.enabled:
            return False
        if self.old is not None and self.old.flushing:
            return True
        context = self.old if self.old is not None else self.current
        return context is not None and self.can_release(context)

    def wakeup(self):
        """Earliest now at which a drain ends or a gap or lost record is due, or None."""
        if not self.enabled:
            return None
        reorder = self.cfg["reorder_to"] * TQ_PER_NS
        lost_at = reorder + self.cfg["recover_to"] * TQ_PER_NS
        times = []
        if self.old is not None and not self.old.flushing:
            times.append(self.old.change_now + self.cfg["drain_to"] * TQ_PER_NS)
        context = self.old if self.old is not None else self.current
        if context is not None and not context.flushing:
            found = self.hole(context)
            if found is not None:
                times.append(found[1][0] + (lost_at if context.reported() else reorder))
        return min(times) if times else None
