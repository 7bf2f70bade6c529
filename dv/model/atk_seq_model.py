"""Sequencer of a feed with a reorder or recovery timeout: held index, coverage, holes and their ages."""

from atk_config import CELL_BYTES, FIELDS, VALUES

LINE_A, LINE_B, LINE_R = 0, 1, 2
MASK40 = (1 << 40) - 1
TQ_PER_CYCLE = 4 * 2.6042
HISTORY_DEPTH = 4
# Cycles from a cut-off packet's last payload beat until its cells are back and ABANDONING clears:
# its END and outcome, the lane's walk over up to six cells and 4 * NUM_PORTS to the free list.
ABANDON_SETTLE = 400
REASON_LSB = FIELDS["ATK_RF_LOST_REASON"][1] - FIELDS["ATK_REC_FLAGS"][1]


def reorder_feed(feed_cfg):
    """Feeds with window 0 or both timeouts zero keep the sequencer that declares every hole at once."""
    return bool(feed_cfg["window"] and (feed_cfg["reorder_to"] or feed_cfg["recover_to"]))


def name(track):
    return "%s%d+%d" % ("ABR"[track.line], track.first, track.parsed.count)


def signed40(value):
    value &= MASK40
    return value - (1 << 40) if value & (1 << 39) else value


class Track:
    """One admitted packet or heartbeat of the feed, from its PKT event to its END."""

    def __init__(self, parsed):
        self.parsed = parsed
        self.line = parsed.line
        self.first = parsed.seq
        self.announced_end = parsed.seq + parsed.count
        self.valid_end = parsed.seq + len(parsed.msgs)
        self.arrival = parsed.pkt_tq
        self.cells = -(-parsed.payload_len // CELL_BYTES)
        self.received = 0
        self.ended = False
        self.role = None            # duplicate, live, held, reorder, stale, heartbeat
        self.covered = None         # highest number an earlier packet carries (held, reorder)
        self.coverer = None
        self.order = None
        self.stream = None

    def carry_end(self):
        return self.valid_end if self.ended else self.announced_end

    def last(self):
        return self.carry_end() - 1

    def carries(self, number):
        return self.first <= number < self.carry_end()


class ReorderSequencer:
    def __init__(self, model, feed):
        self.model = model
        self.feed = feed
        self.cfg = model.cfg.feeds[feed]
        self.enabled = True
        self.out_en = bool(self.cfg["out_en"])
        self.abandon_end = None     # last payload cycle of the packets cut off by the last disable
        self.reset()

    def reset(self):
        self.session = None
        self.previous = None
        self.previous_expected = 0
        self.expected = None
        self.last_now = 0           # now at the last live packet, for the silence timer
        self.owner = None
        self.entries = []
        self.order = 0
        self.mark = None            # heartbeat mark: (number, time, line)
        self.reported_last = None
        self.history = []           # (first, line, time) of first copies
        self.tracks = []            # admitted packets still arriving or held

    # RECORDS AND COUNTERS
    def trace(self, text):
        self.model.trace_feed(self.feed, "E=%s %s" % (self.expected, text))

    def count(self, name, amount=1):
        self.model.count_feed(self.feed, name, amount)

    def record(self, kind, first, last, line, time, reason=0):
        self.trace("%s %d-%d line %d reason %d" % (kind[7:], first, last, line, reason))
        self.model.record(2, dict(kind=VALUES[kind], flags=reason << REASON_LSB, feed=self.feed,
                                  feed2=line, seq_first=first, seq_last=last,
                                  tq_event=int(time) & MASK40))

    def reported(self):
        return self.reported_last is not None and self.expected <= self.reported_last

    def gap(self, last, line, time):
        self.count("GAPS")
        self.reported_last = last
        self.record("ATK_RK_GAP", self.expected, last, line, time)

    def declare_lost(self, last, reason, line, time):
        if not self.reported():
            self.gap(last, line, time)
        self.count("LOST")
        self.record("ATK_RK_LOST", self.expected, last, line, time, VALUES[reason])
        self.expected = last + 1
        self.model.pending_gap[self.feed] = True
        self.clear_mark()

    def clear_mark(self):
        if self.mark is not None and self.mark[0] <= self.expected:
            self.mark = None

    # STATE QUERIES
    def owner_open(self):
        owner = self.owner
        return owner is not None and not owner.ended and self.expected <= owner.last()

    def head(self):
        if not self.entries:
            return None
        return min(self.entries, key=lambda entry: (entry.first, entry.order))

    def window_full(self):
        return len(self.entries) >= self.cfg["window"]

    def claimed(self, number):
        return any(max(entry.covered, entry.first - 1) < number <= entry.last()
                   for entry in self.entries)

    def entry_carries(self, number):
        return any(entry.carries(number) for entry in self.entries)

    def hole(self, extra=None, forced=False):
        """The hole at E as (last, time, line), or None; extra is a further mark (number, time, line).

        A forced loss (window full, quota) is not held off by a live copy that carries E and has not
        delivered yet."""
        expected = self.expected
        if expected is None or self.owner_open() or self.entry_carries(expected):
            return None
        if not forced and any(track.role == "live" and not track.ended and track.carries(expected)
                              for track in self.tracks):
            return None
        marks = [(entry.first, entry.arrival, entry.line) for entry in self.entries
                 if entry.first > expected]
        if self.mark is not None and self.mark[0] > expected:
            marks.append(self.mark)
        if extra is not None and extra[0] > expected:
            marks.append(extra)
        if not marks:
            return None
        end = min(mark[0] for mark in marks)
        revealing = min(marks, key=lambda mark: mark[1])
        return end - 1, revealing[1], revealing[2]

    def cells_in_use(self):
        return sum(track.cells for track in self.tracks if track.parsed.kind == "packet"
                   and (track.role == "held" and track in self.entries or not track.ended))

    # STREAM
    def run(self, track, number, count):
        """Add count numbers from number to the packet's delivered run."""
        if track.stream is not None:
            track.stream["count"] += count
            return
        parsed = track.parsed
        self.trace("run %s from %d" % (name(track), number))
        track.stream = dict(payload=parsed.payload, first=number - parsed.seq, count=count,
                            gap=self.model.pending_gap.pop(self.feed, False),
                            recovered=parsed.line == LINE_R, truncated=parsed.truncated)
        if self.out_en:
            self.count("OUT_PACKETS")
            self.model.streams[self.feed].append(track.stream)
        else:
            self.count("OUT_DISCARD")

    # VERDICTS
    def join(self, track, msg):
        self.trace("%s %d %s" % (name(track), track.first + msg["index"],
                                 "HELD" if track.role == "held" else "DELIVER"))
        self.count("DELIVERED")
        if track.line != LINE_R:
            self.model.deliver(self.feed, track.parsed, msg)
        if msg["index"] == 0 and track.line in (LINE_A, LINE_B):
            self.history.append((track.first, track.line, track.arrival))
            del self.history[:-HISTORY_DEPTH]

    def duplicate(self, track, msg):
        self.trace("%s %d DUP" % (name(track), track.first + msg["index"]))
        self.count("DUPLICATE")
        if msg["index"] != 0 or track.line not in (LINE_A, LINE_B):
            return
        coverer = track.coverer
        if coverer is not None and coverer in self.entries and coverer.line == LINE_B - track.line \
                and coverer.first == track.first:
            found = (coverer.line, coverer.arrival)
        else:
            found = next(((line, time) for first, line, time in self.history
                          if first == track.first and line != track.line), None)
        if found is None:
            return
        line, time = found
        tq_a, tq_b = (time, track.arrival) if line == LINE_A else (track.arrival, time)
        self.model.skew(self.feed, signed40(tq_b - tq_a))

    # TIMEOUTS
    def advance(self, now):
        if not self.enabled:
            return
        reorder = self.cfg["reorder_to"] * 4
        recover = self.cfg["recover_to"] * 4
        while True:
            hole = self.hole()
            if hole is None:
                return
            last, time, line = hole
            if not self.reported() and now >= time + reorder:
                self.gap(last, line, time)
            if now < time + reorder + recover:
                return
            self.declare_lost(last, "ATK_LR_TIMEOUT", line, time)
            self.settle()

    # RELEASE AND TAKEOVER
    def release_step(self):
        """Pass or release the head; True when something changed. While an owner is open only a
        passed head leaves."""
        head = self.head()
        if head is None or self.owner_open() and head.last() >= self.expected:
            return False
        if head.last() < self.expected:
            self.trace("pass %s" % name(head))
            self.entries.remove(head)
            if head.ended:
                self.tracks.remove(head)
            return True
        if head.first <= self.expected and head.ended:
            self.trace("release %s" % name(head))
            self.run(head, self.expected, head.valid_end - self.expected)
            self.entries.remove(head)
            self.tracks.remove(head)
            self.expected = head.valid_end
            self.clear_mark()
            return True
        return False

    def takeover(self):
        if self.owner_open() or self.entry_carries(self.expected):
            return False
        for track in sorted(self.tracks, key=lambda t: t.line):
            if track.role != "live" or track.ended:
                continue
            received_end = track.first + track.received
            if track.first <= self.expected < received_end:
                self.trace("takeover %s" % name(track))
                self.owner = track
                self.run(track, self.expected, received_end - self.expected)
                self.expected = received_end
                self.clear_mark()
                return True
        return False

    def settle(self):
        while self.release_step() or self.takeover():
            pass

    # WINDOW FULL AND QUOTA
    def declare_below(self, limit, reason, extra=None):
        """Declare holes lost one at a time until E reaches limit."""
        while self.expected < limit:
            hole = self.hole(extra, forced=True)
            if hole is None:
                return
            last, time, line = hole
            self.declare_lost(min(last, limit - 1), reason, line, time)

    def window_full_start(self, track):
        """The four cases of a packet above E that finds the window full."""
        head = self.head()
        self.trace("window full at %s" % name(track))
        mark = (track.first, track.arrival, track.line)
        if track.coverer is not None:
            if track.announced_end - 1 > track.covered:
                self.reorder_drop(track, track.covered + 1 - track.first)
            else:
                track.role = "duplicate"
            return
        if not self.owner_open() and (head is None or track.first < head.first):
            self.declare_below(track.first, "ATK_LR_WINDOW", mark)
            track.role = "live"
            return
        if not self.owner_open() and head is not None and track.first > head.first \
                and head.ended:
            self.declare_below(head.first, "ATK_LR_WINDOW", mark)
            self.release_step()
            self.hold(track)
            self.settle()
            return
        self.reorder_drop(track)

    def refused(self, parsed, quota):
        """A quota refusal on a feed with held packets declares the holes below the head lost."""
        if not quota or not self.entries or self.expected is None or not self.enabled:
            return
        if parsed.session != self.session or self.owner_open():
            return
        head = self.head()
        self.trace("refused %s%d" % ("ABR"[parsed.line], parsed.seq))
        if head.first > self.expected and self.hole() is not None:
            self.declare_below(head.first, "ATK_LR_QUOTA")
            self.settle()

    def reorder_drop(self, track, index=0):
        """A reorder drop from message index on; its record names that number and the rest of the count."""
        self.trace("reorder drop %s" % name(track))
        track.role = "reorder"
        self.count("REORDER")
        parsed = track.parsed
        port = (self.cfg["port_a"], self.cfg["port_b"], self.cfg["port_r"])[parsed.line]
        self.model.record(3, dict(kind=VALUES["ATK_RK_REORDER"], flags=0, feed=self.feed,
                                  feed2=parsed.line, port=port, seq_first=parsed.seq + index,
                                  seq_last=parsed.count - index, tq_event=parsed.pkt_tq))

    def hold(self, track):
        self.trace("hold %s covered %s" % (name(track), track.covered))
        track.role = "held"
        self.entries.append(track)
        self.count("HELD")

    # SESSIONS
    def flush(self):
        """Cut the old session's arriving packets, then release and declare until nothing is left."""
        for track in self.tracks:
            if not track.ended:
                track.ended = True
                track.valid_end = track.first + track.received
                if track.role != "held":
                    track.role = "stale"
        if self.owner is not None:
            self.owner = None
        while True:
            if self.release_step():
                continue
            hole = self.hole()
            if hole is None:
                break
            last, time, line = hole
            self.declare_lost(last, "ATK_LR_SESSION", line, time)
        self.entries = []
        self.tracks = []
        self.mark = None

    def change_session(self, track):
        """Start the packet's session; return None when nothing was flushed, else the number of old
        entries, which the flush still holds when the starting packet is decided."""
        parsed = track.parsed
        busy = None
        marked = self.mark is not None and self.mark[0] > self.expected
        if self.session is not None and (self.entries or marked):
            busy = len(self.entries)
        if self.session is not None:
            self.flush()
        if self.session is None:
            new_expected = parsed.seq
        elif parsed.session == self.previous:
            new_expected = self.previous_expected
        else:
            new_expected = self.cfg["start_seq"]
        self.previous, self.previous_expected = self.session, self.expected
        self.session = parsed.session
        self.expected = new_expected
        self.owner = None
        self.reported_last = None
        self.history = []
        self.trace("session %s" % parsed.session.decode(errors="replace"))
        self.count("SESSIONS")
        return busy

    # EVENTS
    def header(self, track, now):
        parsed = track.parsed
        held_in_flush = None
        if parsed.session != self.session:
            silent_tq = (int(now) - self.last_now) & MASK40
            if parsed.session == self.previous and silent_tq * 0.25 < self.cfg["silence_to"]:
                self.count("STALE")
                track.role = "stale"
                return
            # A packet that opens a session while the old one still flushes waits in the index.
            held_in_flush = self.change_session(track)
        self.last_now = int(now)
        self.order += 1
        track.order = self.order
        if parsed.kind == "heartbeat":
            self.trace("heartbeat %s%d" % ("ABR"[parsed.line], parsed.seq))
            track.role = "heartbeat"
            # A heartbeat that starts a flush only refreshes liveness, and the flush clears the mark.
            if held_in_flush is None and parsed.seq > self.expected:
                if self.mark is None:
                    self.mark = (parsed.seq, track.arrival, parsed.line)
                else:
                    number = max(self.mark[0], parsed.seq)
                    time, line = min((self.mark[1], self.mark[2]), (track.arrival, parsed.line))
                    self.mark = (number, time, line)
            return
        self.tracks.append(track)
        if held_in_flush is not None and track.announced_end > self.expected:
            if held_in_flush + len(self.entries) >= self.cfg["window"]:
                self.reorder_drop(track)
                track.covered = self.expected - 1
                return
            track.covered = self.expected - 1
            self.hold(track)
            self.settle()
            return
        self.start(track)

    def start(self, track):
        self.trace("start %s" % name(track))
        expected = self.expected
        if track.announced_end <= expected:
            track.role = "duplicate"
            if track.line == LINE_R:
                self.count("LATE_RECOV")
            return
        if track.first <= expected:
            track.role = "live"
            return
        track.covered = expected - 1
        owner = self.owner if self.owner_open() else None
        if owner is not None and owner.carries(track.first):
            track.covered, track.coverer = owner.last(), owner
        for entry in self.entries:
            if entry.carries(track.first) and entry.last() > track.covered:
                track.covered, track.coverer = entry.last(), entry
        if self.window_full():
            self.window_full_start(track)
            return
        self.hold(track)

    def message(self, track, msg, now):
        if track not in self.tracks or not self.enabled:
            return
        track.received = msg["index"] + 1
        number = track.first + msg["index"]
        role = track.role

        if role == "stale":
            return
        if role in ("held", "reorder"):
            if number <= track.covered:
                self.duplicate(track, msg)
            elif role == "held":
                self.join(track, msg)
            return
        if role == "duplicate":
            self.duplicate(track, msg)
            return

        expected = self.expected
        owner = self.owner if self.owner_open() else None
        other_owner = owner is not None and owner is not track
        at_expected = [entry for entry in self.entries if entry.carries(expected)]
        if number < expected:
            self.duplicate(track, msg)
        elif other_owner and number <= owner.last():
            self.duplicate(track, msg)
        elif owner is not track and number > expected and self.entry_carries(number):
            self.duplicate(track, msg)
        elif owner is not track and number > expected and (other_owner or at_expected):
            # A live copy that runs past the packet carrying E is held from here.
            if self.window_full():
                self.reorder_drop(track, msg["index"])
                track.covered = number - 1
                return
            coverers = at_expected + ([owner] if other_owner else [])
            track.coverer = max(coverers, key=lambda packet: packet.last())
            track.covered = track.coverer.last()
            self.hold(track)
            self.join(track, msg)
        elif owner is not track and number == expected and at_expected:
            self.duplicate(track, msg)
        elif number == expected:
            if self.claimed(number):
                self.duplicate(track, msg)
            else:
                self.join(track, msg)
            self.owner = track
            self.run(track, number, 1)
            self.expected = number + 1
            self.clear_mark()
            self.settle()
        else:
            self.duplicate(track, msg)

    def end(self, track, now):
        if track not in self.tracks:
            return
        self.trace("end %s valid %d" % (name(track), len(track.parsed.msgs)))
        track.ended = True
        if track.parsed.truncated:
            for entry in self.entries:
                if entry.coverer is track and entry.covered > track.valid_end - 1:
                    entry.covered = track.valid_end - 1
        if track.role != "held" or track not in self.entries:
            self.tracks.remove(track)
        self.settle()

    # ABANDONED PACKETS
    def abandoning(self, cycle):
        """STATUS.ABANDONING in a cycle. The bit clears within ABANDON_SETTLE cycles of the last
        payload beat of a cut-off packet, and a host access inside that span has no single answer."""
        if self.abandon_end is None or cycle > self.abandon_end + ABANDON_SETTLE:
            return False
        if cycle > self.abandon_end:
            raise ValueError("feed %d: access at cycle %d while ABANDONING may be clearing (%d)"
                             % (self.feed, cycle, self.abandon_end))
        return True

    def refuses(self, entry, cycle):
        """A LINES write needs the feed disabled and ABANDONING clear, a CTRL write that sets
        ENABLE only ABANDONING clear."""
        if entry.get("reg") == "lines":
            return self.enabled or self.abandoning(cycle)
        return bool(int(entry["ctrl"]) & 1) and self.abandoning(cycle)

    def control(self, ctrl):
        """A CTRL write: bit 0 enables the feed, bit 1 its output."""
        enable, self.out_en = bool(ctrl & 1), bool(ctrl & 2)
        self.trace("control %d" % ctrl)
        if enable and not self.enabled:
            self.enabled = True
            self.reset()
        elif not enable and self.enabled:
            self.disable()

    def disable(self):
        # The owner's outcome leaves at its END with the run delivered so far, so a write that also
        # clears OUT_EN discards it.
        owner = self.owner
        if owner is not None and not owner.ended and owner.stream is not None and not self.out_en:
            streams = self.model.streams[self.feed]
            if any(packet is owner.stream for packet in streams):
                streams[:] = [packet for packet in streams if packet is not owner.stream]
                self.count("OUT_PACKETS", -1)
                self.count("OUT_DISCARD")
        self.enabled = False
        self.reset()
