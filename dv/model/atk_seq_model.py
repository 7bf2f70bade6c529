"""Sequencer of one feed, cycle by cycle from its port events: first arrival wins, store and forward."""

from collections import Counter, deque

LINE_A, LINE_B, LINE_R = 0, 1, 2
LAT = 5
INDEX_SIZE = 80
QUEUE_SIZE = 8
FREE_RESERVE = 8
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

# PIPELINE, in cycles after the port cycle of an event
SESSION_STAGE = 2
VERDICT_STAGE = 4
START_DECISION = 4
CLOSE_STAGE = 4             # an END enters the END queue
END_DECISION = 6            # earliest decision of an END
RUN_AGE = 2                 # a decision sees R and E at the end of D - 2
ARRIVING_AGE = 3
SLOTS_AGE = 4
LOWEST_AGE = 5
SLOT_FORWARD = 3
LOWEST_FORWARD = 4
RELEASE_AGE = 3             # the release step sees the index at the end of t - 3
RELEASE_MASK = 2
FLUSH_SETTLE = 6            # cycles the old context must show empty before the flush ends
DRAIN_EARLY_DELAY = 2       # from the decision that leaves too few free entries to the drain end
SNAPSHOTS = 8


def signed40(value):
    value &= MASK40
    return value - (1 << 40) if value & (1 << 39) else value


def age_of(now, time):
    return max(signed40(now - time), 0)


class Settled:
    """Disjoint closed intervals of settled numbers; the first one holds everything below E."""

    def __init__(self, expected):
        self.spans = [[-(1 << 70), expected - 1]]

    def copy(self):
        other = Settled(0)
        other.spans = [list(span) for span in self.spans]
        return other

    def __contains__(self, number):
        return any(low <= number <= high for low, high in self.spans)

    def run_from(self, number):
        """The last number of the run of settled numbers that holds number."""
        for low, high in self.spans:
            if low <= number <= high:
                return high
        return None

    def lowest_at_or_above(self, number):
        found = [max(low, number) for low, high in self.spans if high >= number]
        return min(found) if found else None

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
        self.refused = event["kind"] == "REFUSED"
        self.serial = serial
        self.start_cycle = cycle
        self.start_now = now
        self.context = None
        self.role = None            # entry, duplicate, stale, fault, reorder
        self.early = False
        self.copy = False
        self.slot = False           # holds its first number's window slot
        self.key = None
        self.late = False
        self.received = 0
        self.first_copies = 0
        self.ended = False
        self.valid = 0
        self.trunc = False
        self.cut = False
        self.cut_port = None        # messages of later port cycles get DROP
        self.cut_time = None        # event time of an END of the cut's port cycle
        self.closed = False         # the port's END has been decided
        self.waiting = None         # a cut packet's count-0 outcome, held for its END
        self.abandoned = False
        self.abandon_cycle = None
        self.start_reveal = None    # (start time, line, packet time)
        self.reveal = None
        self.outcome = None
        self.end_port = None
        self.end_decided = None
        self.message_ports = []

    def last_valid(self):
        return self.first + self.valid - 1

    def last(self):
        """The announced last number while the packet arrives, the last valid one after its END."""
        return self.last_valid() if self.ended else self.first + self.count - 1

    def order(self):
        return (self.first, self.serial)

    def name(self):
        return "%s%d+%d" % ("ABR"[self.line], self.first, self.count)


class Context:
    """E, R, the settled numbers, the entries and the heartbeat mark of one session."""

    def __init__(self, session, expected):
        self.session = session
        self.expected = expected
        self.run = expected - 1
        self.settled = Settled(expected)
        self.lost = []              # [first, last] of lost records at or above E
        self.entries = []
        self.mark = None            # (number, reveal)
        self.reported_last = None
        self.change_now = None
        self.flushing = False

    def reported(self):
        return self.reported_last is not None and self.run + 1 <= self.reported_last

    def ordered(self):
        return sorted(self.entries, key=Packet.order)


class Decision:
    """What one engine decision did, for the forwarding of the decisions after it."""

    def __init__(self, cycle, kind):
        self.cycle = cycle
        self.kind = kind
        self.inserted = None
        self.freed = None
        self.ended = None
        self.slot = False
        self.loss = None            # (context, last number)


class Snapshot:
    """The index, R and E at the end of a cycle."""

    def __init__(self, model):
        self.entries = []
        self.run = {}
        self.expected = {}
        self.settled = {}
        for context in model.contexts():
            self.run[id(context)] = context.run
            self.expected[id(context)] = context.expected
            self.settled[id(context)] = context.settled.copy()
            for entry in context.entries:
                self.entries.append((entry, context, entry.first, entry.last(), entry.ended, entry.slot))

    def ready(self, context, first):
        return first <= self.run.get(id(context), first) + 1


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
        self.cycle = -1
        self.now = 0
        self.nows = {}
        self.open = [None, None, None]
        self.packets = []
        self.pending = {}           # port cycle -> [(kind, line, packet, index)]
        self.starts = deque()       # (port cycle, packet) classified, waiting for their decision
        self.queue = deque()        # (ready cycle, packet, valid, trunc, cut)
        self.queue_peak = 0
        self.losses = deque()       # (apply cycle, loss)
        self.step_request = None    # (cycle, context, last, reason)
        self.decisions = deque(maxlen=LOWEST_FORWARD)
        self.declared = []          # decision cycles of the losses that declared numbers
        self.room_reads = []        # decision cycles that read the room for a window-full or quota loss
        self.snapshots = deque()
        self.release_acted = deque(maxlen=RELEASE_MASK)
        self.release_blocked_until = -1
        self.drain_early = None     # cycle in which the drain ends early
        self.flush_quiet = 0
        self.pending_gap = False
        self.in_timeouts = False
        self.enabled = bool(self.cfg["enable"])
        self.disable_cycle = None
        self.passing = []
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

    def event_time(self, port_cycle):
        """The event time of port cycle, from the now given for it or from cfg now_of for a cycle not stepped."""
        if port_cycle in self.nows:
            return self.nows[port_cycle]
        if self.cfg.get("now_of") is not None:
            return self.cfg["now_of"](port_cycle)
        return self.now

    def timeouts_zero(self):
        return self.cfg["reorder_to"] == 0 and self.cfg["recover_to"] == 0

    def contexts(self):
        return [context for context in (self.old, self.current) if context is not None]

    def releasing(self):
        return self.old if self.old is not None else self.current

    def index_used(self):
        return sum(len(context.entries) for context in self.contexts())

    def window_used(self):
        return sum(len({entry.first for entry in context.entries if entry.slot and entry.first > context.run + 1})
                   for context in self.contexts())

    def index_order(self):
        ordered = []
        for context in self.contexts():
            ordered.extend(context.ordered())
        return ordered

    # STATE AS THE DECISIONS SEE IT
    def snapshot(self, cycle):
        """The snapshot at the end of cycle, or of the last cycle before it that was stepped."""
        found = None
        for taken, snapshot in self.snapshots:
            if taken <= cycle:
                found = snapshot
        return found

    def seen_run(self, context, cycle):
        snapshot = self.snapshot(cycle - RUN_AGE)
        run = snapshot.run.get(id(context), context.expected - 1) if snapshot else context.expected - 1
        for decision in self.decisions:
            if decision.loss is not None and decision.cycle >= cycle - RUN_AGE and decision.loss[0] is context:
                run = max(run, decision.loss[1])
        return run

    def seen_settled(self, context, number):
        return number <= self.seen_run(context, self.cycle)

    def seen_expected(self, context, cycle):
        snapshot = self.snapshot(cycle - RUN_AGE)
        return snapshot.expected.get(id(context), context.expected) if snapshot else context.expected

    def last_decisions(self, cycles):
        """The decisions of the given number of cycles before this one, which the summaries do not show yet."""
        return [decision for decision in self.decisions if decision.cycle >= self.cycle - cycles]

    def previous_decision(self, cycle):
        decision = self.decisions[-1] if self.decisions else None
        return decision if decision is not None and decision.cycle == cycle - 1 else None

    def copy_match(self, context, first, cycle):
        snapshot = self.snapshot(cycle - RUN_AGE)
        entries = [item[0] for item in snapshot.entries if item[1] is context] if snapshot else []
        previous = self.previous_decision(cycle)
        if previous is not None:
            if previous.inserted is not None and previous.inserted.context is context:
                entries.append(previous.inserted)
            if previous.freed is not None and previous.freed in entries:
                entries.remove(previous.freed)
        return [entry for entry in entries if entry.first == first]

    def seen_arriving(self, context, cycle):
        snapshot = self.snapshot(cycle - ARRIVING_AGE)
        arriving = set()
        if snapshot:
            arriving = {item[0] for item in snapshot.entries
                        if item[1] is context and not item[4] and snapshot.ready(context, item[2])}
        previous = self.previous_decision(cycle)
        if previous is not None:
            inserted = previous.inserted
            if inserted is not None and inserted.context is context and not inserted.early:
                arriving.add(inserted)
            if previous.ended is not None:
                arriving.discard(previous.ended)
        return bool(arriving)

    def seen_slots(self, cycle):
        snapshot = self.snapshot(cycle - SLOTS_AGE)
        taken = 0
        if snapshot:
            taken = sum(1 for entry, context, first, _, _, slot in snapshot.entries
                        if slot and not snapshot.ready(context, first))
        return taken + sum(1 for decision in self.last_decisions(SLOT_FORWARD) if decision.slot)

    def seen_lowest(self, context, cycle):
        """L as (entry, ended) and the revealing start of a window-full loss."""
        snapshot = self.snapshot(cycle - LOWEST_AGE)
        lowest = None
        if snapshot:
            holders = [(first, entry.serial, entry, ended) for entry, owner, first, _, ended, slot in snapshot.entries
                       if owner is context and slot and not snapshot.ready(context, first)]
            if holders:
                lowest = min(holders, key=lambda item: item[:2])
        for decision in self.last_decisions(LOWEST_FORWARD):
            inserted = decision.inserted
            if inserted is None or inserted.context is not context or not inserted.early:
                continue
            if lowest is None or (inserted.first, inserted.serial) < lowest[:2]:
                lowest = (inserted.first, inserted.serial, inserted, False)
        return (lowest[2], lowest[3]) if lowest else (None, False)

    def revealing(self, context, packet, cycle):
        snapshot = self.snapshot(cycle - RUN_AGE)
        if snapshot is None:
            return packet.start_reveal
        above = [entry for entry, owner, first, _, _, _ in snapshot.entries
                 if owner is context and first > packet.first and entry.early and not snapshot.ready(context, first)]
        return min(above, key=lambda entry: entry.serial).start_reveal if above else packet.start_reveal

    # HOLES
    def lowest_waiting(self, context):
        """The lowest slot holder that is not ready, the entry of its number that started first."""
        waiting = [entry for entry in context.entries if entry.slot and entry.first > context.run + 1]
        return min(waiting, key=Packet.order) if waiting else None

    def ready_arriving(self, context):
        return any(entry.first <= context.run + 1 and not entry.ended for entry in context.entries)

    def hole_items(self, context, extra=None):
        start = context.run + 1
        items = []
        lowest = self.lowest_waiting(context)
        if lowest is not None:
            items.append((lowest.first, 0, lowest.reveal))
        if context.mark is not None and context.mark[0] > start:
            items.append((context.mark[0], 1, context.mark[1]))
        if extra is not None and extra[0] > start:
            items.append((extra[0], 2, extra[1]))
        return items

    def hole(self, context, extra=None):
        """The open hole as (end, reveal) with end exclusive, or None."""
        if self.ready_arriving(context):
            return None
        return self.hole_of(context, extra)

    def hole_of(self, context, extra=None):
        items = self.hole_items(context, extra)
        if not items:
            return None
        # On a tie of reveal times L gives the record's line and time, then the mark, then the declaring start.
        end = min(item[0] for item in items)
        return end, min(items, key=lambda item: (signed40(item[2][0] - self.now), item[1]))[2]

    def gap_record(self, context, last, reveal):
        self.count("GAPS")
        context.reported_last = last
        self.hole_record(KIND_GAP, context, last, reveal, 0)

    def hole_record(self, kind, context, last, reveal, reason):
        first = context.run + 1
        self.trace("%s %d-%d reason %d" % ("gap" if kind == KIND_GAP else "lost", first, last, reason))
        # due marks a record of the hole timers, which the design may send up to 24 cycles late.
        self.record(RING_GAP, dict(kind=kind, reason=reason, line=reveal[1], port=0, seq_first=first & MASK64,
                                   seq_last=last & MASK64, tq=reveal[2], due=self.in_timeouts))

    def settle(self, context, low, high):
        context.settled.add(low, high)
        if context.mark is not None and context.mark[0] <= context.run + 1:
            context.mark = None

    def apply_loss(self, loss):
        """The R stage: from R + 1 up to the posted last number, below the lowest settled number."""
        context, last, reason, declarer, fallback = loss
        if context not in self.contexts():
            return
        first = context.run + 1
        if self.at_run_arriving(context, first, last):
            self.trace("loss to %d dropped for a packet at the run" % last)
            return
        if self.ready_early_arriving(context, first):
            self.trace("loss to %d dropped for a ready early entry" % last)
            return
        settled = context.settled.lowest_at_or_above(first)
        if settled is not None:
            last = min(last, settled - 1)
        if last < first:
            self.trace("loss to %d empty" % loss[1])
            return
        self.declared.append(self.cycle - 1)
        self.in_timeouts = reason in (TIMEOUT, IMMEDIATE)
        try:
            while context.run < last:
                found = self.hole_of(context, declarer)
                reveal = found[1] if found is not None else fallback
                piece = last
                if context.mark is not None and context.run + 1 < context.mark[0] <= piece:
                    piece = context.mark[0] - 1
                if context.reported():
                    piece = min(piece, context.reported_last)
                if not context.reported():
                    self.gap_record(context, piece, reveal)
                self.count("LOST")
                self.hole_record(KIND_LOST, context, piece, reveal, reason)
                low = context.run + 1
                context.lost.append([low, piece])
                context.run = piece
                self.settle(context, low, piece)
                self.skip_lost(context)
        finally:
            self.in_timeouts = False

    def at_run_arriving(self, context, low, high):
        """A packet at the run whose END is not decided, starting at or below high with numbers from low on."""
        return any(not entry.early and not entry.ended and entry.first <= high and entry.first + entry.count - 1 >= low
                   for entry in context.entries)

    def ready_early_arriving(self, context, low):
        """An early packet whose END is not decided, starting at or below low with numbers from low on."""
        return any(entry.early and not entry.ended and entry.first <= low and entry.first + entry.count - 1 >= low
                   for entry in context.entries)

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
                    self.release_blocked_until = self.cycle + RELEASE_MASK
                    moved = True

    def raise_mark(self, context, number, reveal):
        if number <= context.run + 1:
            return
        if context.mark is None:
            context.mark = (number, reveal)
        else:
            context.mark = (max(context.mark[0], number), context.mark[1])

    # MESSAGE PATH
    def message(self, packet, index, port_cycle):
        packet.received = max(packet.received, index + 1)
        packet.message_ports.append(port_cycle)
        number = packet.first + index
        context = packet.context
        if packet.abandoned and port_cycle >= packet.abandon_cycle:
            code = DROP
        elif packet.role in ("stale", "fault", "reorder", None) or context is None:
            code = DROP
        elif packet.cut_port is not None and port_cycle > packet.cut_port:
            code = DROP
        elif number in context.settled:
            code = DUP
        else:
            self.settle(context, number, number)
            packet.first_copies += 1
            code = HELD if packet.early else DELIVER
            if number == context.run + 1:
                context.run = number
        if code in (DELIVER, HELD):
            self.count("DELIVERED")
        elif code == DUP:
            self.count("DUPLICATE")
        self.verdicts.append((port_cycle + LAT, packet, index, code))
        self.trace("%s %d %s" % (packet.name(), number, VERDICT_NAMES[code]))

    def run_stage(self, port_cycle, before):
        """Messages of a port cycle in line order, then one step over a settled run, then the loss."""
        for kind, line, packet, index in self.pending.get(port_cycle, []):
            if kind == "MSG" and packet is not None:
                self.message(packet, index, port_cycle)
        for context in self.contexts():
            settled = before.get(id(context))
            if settled is not None and context.run + 1 in settled:
                context.run = max(context.run, settled.run_from(context.run + 1))
            if context.mark is not None and context.mark[0] <= context.run + 1:
                context.mark = None
        while self.losses and self.losses[0][0] <= self.cycle:
            self.apply_loss(self.losses.popleft()[1])

    # SESSIONS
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

    def session_stage(self, port_cycle):
        if not self.enabled:
            return
        self.drain_end()
        for kind, line, packet, index in self.pending.get(port_cycle, []):
            if kind != "START" or packet is None:
                continue
            context = self.classify(packet)
            packet.context = context
            if context is None:
                if not packet.refused:
                    self.trace("stale %s" % packet.name())
                    packet.role = "stale"
                    self.count("STALE")
                continue
            if context is self.current:
                self.last_live = self.now
            self.starts.append((port_cycle, packet))

    def drain_end(self):
        old = self.old
        if old is None or old.flushing:
            return
        early = self.drain_early is not None and self.drain_early <= self.cycle
        if not early and age_of(self.now, old.change_now) < self.cfg["drain_to"] * TQ_PER_NS:
            return
        self.drain_early = None
        self.trace("drain of the old session ends%s" % (" early" if early else ""))
        old.flushing = True
        cut_port = self.cycle - SESSION_STAGE
        undecided = [packet for _, packet in self.starts if packet.context is old and not packet.heartbeat
                     and not packet.refused]
        for entry in old.entries + undecided:
            if entry.ended or entry.end_port is not None and entry.end_port <= cut_port:
                continue
            entry.cut = True
            entry.cut_port = cut_port
            entry.cut_time = self.event_time(cut_port)
            self.pending.setdefault(cut_port, []).append(("CUT", entry.line, entry, 0))

    # ENGINE
    def engine(self):
        cycle = self.cycle
        if self.starts and self.starts[0][0] + START_DECISION <= cycle:
            port_cycle, packet = self.starts.popleft()
            decision = Decision(cycle, "start")
            self.decide_start(packet, decision)
        elif self.queue and self.queue[0][0] <= cycle:
            _, packet, valid, trunc, cut = self.queue.popleft()
            decision = Decision(cycle, "end")
            self.decide_end(packet, valid, trunc, cut, decision)
        elif self.step_request is not None and self.step_request[0] + 2 <= cycle:
            _, context, last, reason = self.step_request
            self.step_request = None
            decision = Decision(cycle, "step")
            if context in self.contexts():
                found = self.hole_of(context)
                fallback = found[1] if found else (self.now, 0, 0)
                self.post_loss(decision, context, last, reason, None, fallback)
        else:
            return
        self.decisions.append(decision)
        old = self.old
        if old is not None and not old.flushing and INDEX_SIZE - self.index_used() < FREE_RESERVE \
                and self.drain_early is None:
            self.drain_early = cycle + DRAIN_EARLY_DELAY

    def post_loss(self, decision, context, last, reason, declarer, fallback):
        decision.loss = (context, last)
        self.trace("loss posted to %d reason %d" % (last, reason))
        self.losses.append((self.cycle + 1, (context, last, reason, declarer, fallback)))

    def decide_end(self, packet, valid, trunc, cut, decision):
        if cut:
            if packet.ended or packet.role != "entry" or packet not in packet.context.entries:
                return
            packet.ended = True
            packet.valid = sum(1 for port in packet.message_ports if port <= packet.cut_port)
            packet.trunc = False
            decision.ended = packet
            self.trace("cut %s after %d" % (packet.name(), packet.valid))
            if packet.first_copies == 0:
                self.free_entry(packet, decision)
            if packet.context in self.contexts():
                self.raise_mark(packet.context, packet.first + packet.count, (packet.cut_time, packet.line, packet.tq))
            return
        packet.closed = True
        packet.end_decided = self.cycle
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
        decision.ended = packet
        if packet.role != "entry" or packet.abandoned:
            if packet.role == "entry" and packet.context is not None and packet in packet.context.entries:
                packet.context.entries.remove(packet)
            if packet in self.passing:
                self.passing.remove(packet)
            self.outcome(packet)
            return
        context = packet.context
        if packet.first_copies == 0:
            self.trace("nothing received %s" % packet.name())
            self.free_entry(packet, decision)
        if packet.trunc and context in self.contexts():
            self.raise_mark(context, packet.first + packet.count, (self.nows.get(packet.end_port, self.now),
                                                                    packet.line, packet.tq))

    def free_entry(self, packet, decision):
        context = packet.context
        if packet in context.entries:
            context.entries.remove(packet)
        decision.freed = packet
        if packet.slot:
            heirs = [entry for entry in context.entries if entry.first == packet.first]
            if heirs:
                min(heirs, key=lambda entry: entry.serial).slot = True
        self.outcome(packet)

    def decide_start(self, packet, decision):
        context = packet.context
        if packet.abandoned:
            if not packet.heartbeat and not packet.refused:
                self.trace("start %s after the disable" % packet.name())
                self.insert(context, packet, False, decision)
            return
        if context not in self.contexts():
            packet.role = "stale"
            return
        if packet.refused:
            self.refused(packet, context, decision)
            return
        if packet.heartbeat:
            self.heartbeat(context, packet)
            return
        self.trace("start %s" % packet.name())
        self.skew(packet, context)
        first = packet.first
        run = self.seen_run(context, self.cycle)
        if self.too_far(context, first):
            self.trace("session fault %s" % packet.name())
            packet.role = "fault"
            self.count("STALE")
            return
        if first + packet.count - 1 <= run:
            packet.role = "duplicate"
            if packet.line == LINE_R:
                packet.late = True
                self.count("LATE_RECOV")
            self.trace("duplicate packet %s" % packet.name())
            return
        if self.index_used() >= INDEX_SIZE:
            self.reorder_drop(packet)
            return
        if first <= run + 1:
            self.insert(context, packet, False, decision)
            return
        packet.copy = bool(self.copy_match(context, first, self.cycle))
        if packet.copy:
            self.insert(context, packet, True, decision)
            return
        if self.seen_slots(self.cycle) < self.cfg["window"]:
            self.insert(context, packet, True, decision, slot=True)
            return
        self.window_full(context, packet, decision, run)

    def insert(self, context, packet, early, decision, slot=False):
        packet.role = "entry"
        packet.early = early
        packet.slot = slot
        packet.key = packet.first
        packet.reveal = self.revealing(context, packet, self.cycle)
        context.entries.append(packet)
        decision.inserted = packet
        decision.slot = slot
        if early:
            self.count("HELD")
        self.trace("%s %s" % ("hold" if early else "run", packet.name()))

    def reorder_drop(self, packet):
        self.trace("reorder drop %s" % packet.name())
        packet.role = "reorder"
        self.count("REORDER")
        self.record(RING_OVERFLOW, dict(kind=KIND_REORDER, reason=0, line=packet.line,
                                        port=self.cfg["ports"][packet.line], seq_first=packet.first & MASK64,
                                        seq_last=packet.count, tq=packet.tq))

    def too_far(self, context, number):
        return FAULT_DISTANCE <= (number - self.seen_expected(context, self.cycle)) & MASK64 < 1 << 63

    def window_full(self, context, packet, decision, run):
        first = packet.first
        declarer = (first, packet.start_reveal)
        if self.seen_arriving(context, self.cycle) or context is self.current and self.old is not None:
            self.reorder_drop(packet)
            return
        self.room_reads.append(self.cycle)
        lowest, ended = self.seen_lowest(context, self.cycle)
        if lowest is None or first < lowest.first:
            self.trace("window full below the held entries at %s" % packet.name())
            self.post_loss(decision, context, first - 1, WINDOW, declarer, packet.start_reveal)
            self.insert(context, packet, False, decision)
            return
        if not ended or self.at_run_arriving(context, run + 1, first):
            self.reorder_drop(packet)
            return
        self.trace("window full above %s at %s" % (lowest.name(), packet.name()))
        self.post_loss(decision, context, lowest.first - 1, WINDOW, declarer, packet.start_reveal)
        self.insert(context, packet, True, decision, slot=True)

    def heartbeat(self, context, packet):
        number = packet.first
        self.trace("heartbeat %s%d" % ("ABR"[packet.line], number))
        if self.too_far(context, number):
            self.trace("session fault")
            self.count("STALE")
            return
        if number > self.seen_run(context, self.cycle) + 1:
            self.raise_mark(context, number, packet.start_reveal)

    def refused(self, packet, context, decision):
        if context is not self.current or self.old is not None or self.seen_arriving(context, self.cycle):
            return
        lowest, _ = self.seen_lowest(context, self.cycle)
        if lowest is None:
            return
        self.trace("quota refusal %s" % packet.name())
        self.room_reads.append(self.cycle)
        self.post_loss(decision, context, lowest.first - 1, QUOTA, None, lowest.reveal)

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
        elif self.seen_settled(context, packet.first):
            self.count("SKEW")
            self.trace("lagging copy without a partner")
        self.history.append((packet.line, context.session, packet.first, packet.tq))
        del self.history[:-HISTORY_DEPTH]

    # RELEASE STEP
    def release_step(self):
        if not self.enabled:
            self.pass_disabled()
            return
        context = self.releasing()
        if context is None:
            return
        # The engine reads the slot table in the cycle after every insert, and the release step needs the read
        # port for the row it acts on.
        previous = self.previous_decision(self.cycle)
        if previous is not None and previous.inserted is not None:
            self.release_acted.append(None)
            return
        snapshot = self.snapshot(self.cycle - RELEASE_AGE)
        if snapshot is None:
            return
        masked = set(self.release_acted)
        seen = [(entry, first, last, ended) for entry, owner, first, last, ended, _ in snapshot.entries
                if owner is context and entry not in masked]
        expected = snapshot.expected.get(id(context), context.expected)
        acted = None
        reached = [item for item in seen if item[1] <= expected <= item[2]]
        head = min(reached, key=lambda item: item[0].serial) if reached else None
        if head is not None and head[3] and self.cycle > self.release_blocked_until \
                and head[0] in context.entries and head[0].first <= context.expected <= head[0].last():
            acted = head[0]
            self.release(context, acted)
        else:
            # A cut entry is not passed before its packet's END, because the port's writer owns its cells.
            passed = [item for item in seen if item[3] and item[2] < expected and item[0] in context.entries
                      and not (item[0].cut and not item[0].closed)]
            if passed:
                acted = min(passed, key=lambda item: item[0].serial)[0]
                context.entries.remove(acted)
                self.trace("pass %s" % acted.name())
                self.outcome(acted)
        self.release_acted.append(acted)

    def release(self, context, head):
        context.entries.remove(head)
        start = context.expected
        self.trace("release %s from %d" % (head.name(), start))
        self.outcome(head, start - head.first, head.first + head.valid - start)
        context.expected = head.first + head.valid
        self.release_blocked_until = self.cycle + RELEASE_MASK
        self.skip_lost(context)

    def pass_disabled(self):
        ended = [entry for entry in self.passing if entry.ended]
        if ended:
            entry = min(ended, key=lambda entry: entry.serial)
            self.passing.remove(entry)
            self.trace("pass %s after the disable" % entry.name())
            self.outcome(entry)

    def flush_end(self):
        """The flush ends once the old context has shown no entry, no mark and nothing in flight for
        FLUSH_SETTLE cycles in a row."""
        old = self.old
        if old is None or not old.flushing:
            return
        snapshot = self.snapshot(self.cycle - RELEASE_AGE)
        empty = snapshot is not None and not any(item[1] is old for item in snapshot.entries)
        pending = any(packet.context is old for _, packet in self.starts) or \
            any(loss[1][0] is old for loss in self.losses) or self.step_request is not None
        if not empty or old.entries or old.mark is not None or pending:
            self.flush_quiet = 0
            return
        self.flush_quiet += 1
        if self.flush_quiet < FLUSH_SETTLE:
            return
        self.flush_quiet = 0
        self.trace("flush done, E %d saved" % old.expected)
        self.previous = (old.session, old.expected)
        self.history = [item for item in self.history if item[1] != old.session]
        self.old = None

    # HOLE TIMERS
    def timers(self):
        context = self.releasing()
        if context is None or self.step_request is not None or self.losses:
            return
        if any(decision.loss is not None and decision.cycle >= self.cycle - 1 for decision in self.decisions):
            return
        found = self.hole(context)
        if found is None:
            return
        end, reveal = found
        if context.flushing:
            if not context.reported():
                self.in_timeouts = True
                self.gap_record(context, end - 1, reveal)
                self.in_timeouts = False
            self.step_request = (self.cycle, context, end - 1, SESSION)
            return
        reorder = self.cfg["reorder_to"] * TQ_PER_NS
        lost_at = reorder + self.cfg["recover_to"] * TQ_PER_NS
        age = age_of(self.now, reveal[0])
        if not context.reported() and age >= reorder:
            self.in_timeouts = True
            self.gap_record(context, end - 1, reveal)
            self.in_timeouts = False
        if age >= lost_at:
            self.step_request = (self.cycle, context, end - 1, IMMEDIATE if self.timeouts_zero() else TIMEOUT)

    # FEED ENABLE
    def set_enable(self, enable, cycle=None):
        """ENABLE as it reads from the cycle given on; taken before that cycle's events."""
        enable = bool(enable)
        if enable == self.enabled:
            return
        self.enabled = enable
        self.trace("feed %s" % ("enabled" if enable else "disabled"))
        if enable:
            self.clear_feed()
            return
        at = cycle if cycle is not None else self.cycle + 1
        self.disable_cycle = at
        self.passing = sorted(self.index_order(), key=lambda entry: entry.serial)
        for entry in self.passing:
            entry.abandoned = True
            entry.abandon_cycle = at
        for packet in self.open:
            if packet is not None:
                packet.abandoned = True
                packet.abandon_cycle = at
        for context in self.contexts():
            context.entries = []
        self.step_request = None
        self.losses.clear()
        self.clear_feed()

    # CYCLE
    def take(self, cycle, now, events):
        """Port events of one cycle, tied to their packets in line order."""
        self.nows[cycle] = now
        order = {"MSG": 0, "END": 1, "PKT": 2, "REFUSED": 2}
        rows = []
        for event in sorted(events, key=lambda event: (order[event["kind"]], event["line"], event.get("index", 0))):
            line = event["line"]
            self.serial += 1
            if event["kind"] == "MSG":
                rows.append(("MSG", line, self.open[line], event["index"]))
            elif event["kind"] == "END":
                packet = self.open[line]
                if packet is not None:
                    packet.end_port = cycle
                rows.append(("END", line, packet, (event["index"], event.get("trunc", 0))))
                self.open[line] = None
            else:
                if not self.enabled:
                    continue
                packet = Packet(event, self.serial, cycle, now)
                packet.start_reveal = (now, packet.line, packet.tq)
                if not packet.heartbeat and not packet.refused:
                    self.packets.append(packet)
                    self.open[line] = packet
                rows.append(("START", line, packet, 0))
        self.pending[cycle] = rows

    def step(self, cycle, now, events=()):
        """One clock cycle: the port events of the cycle, then the stages that act in it."""
        for skipped in range(self.cycle + 1, cycle):
            if self.busy():
                self.advance(skipped, self.nows.get(skipped, now))
        self.take(cycle, now, events)
        self.advance(cycle, now)

    def advance(self, cycle, now):
        self.cycle = cycle
        self.now = now
        self.nows.setdefault(cycle, now)
        self.session_stage(cycle - SESSION_STAGE)
        before = {id(context): context.settled.copy() for context in self.contexts()}
        self.run_stage(cycle - VERDICT_STAGE, before)
        self.engine()
        self.release_step()
        if self.enabled:
            self.flush_end()
            self.timers()
        self.close_stage(cycle - CLOSE_STAGE)
        self.snapshots.append((cycle, Snapshot(self)))
        while len(self.snapshots) > SNAPSHOTS:
            self.snapshots.popleft()
        for old in [key for key in self.pending if key < cycle - END_DECISION]:
            del self.pending[old]
        for old in [key for key in self.nows if key < cycle - 16]:
            del self.nows[old]

    def close_stage(self, port_cycle):
        for kind, line, packet, index in self.pending.get(port_cycle, []):
            if packet is None or kind not in ("END", "CUT"):
                continue
            if kind == "END":
                valid, trunc = index
                self.queue.append((self.cycle + END_DECISION - CLOSE_STAGE, packet, valid, trunc, False))
            else:
                self.queue.append((self.cycle + END_DECISION - CLOSE_STAGE, packet, 0, 0, True))
        self.queue_peak = max(self.queue_peak, len(self.queue))
        if len(self.queue) > QUEUE_SIZE:
            raise ValueError("cycle %d: END queue of %d overflows" % (self.cycle, QUEUE_SIZE))

    def busy(self):
        """True when the next cycle can change state without any event."""
        if any(self.pending.values()) or self.starts or self.queue or self.losses or self.step_request:
            return True
        if not self.enabled:
            return any(entry.ended for entry in self.passing)
        if self.drain_early is not None:
            return True
        context = self.releasing()
        if context is None:
            return False
        if self.old is not None and self.old.flushing:
            return True
        return any(entry.ended and (entry.last() < context.expected or entry.first <= context.expected)
                   for entry in context.entries)

    def wakeup(self):
        """Earliest now at which a drain ends or a gap or lost record is due, or None."""
        if not self.enabled:
            return None
        reorder = self.cfg["reorder_to"] * TQ_PER_NS
        lost_at = reorder + self.cfg["recover_to"] * TQ_PER_NS
        times = []
        if self.old is not None and not self.old.flushing:
            times.append(self.old.change_now + self.cfg["drain_to"] * TQ_PER_NS)
        context = self.releasing()
        if context is not None and not context.flushing:
            found = self.hole(context)
            if found is not None:
                times.append(found[1][0] + (lost_at if context.reported() else reorder))
        return min(times) if times else None
