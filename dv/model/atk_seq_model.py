"""Sequencer of a feed with a reorder window or timeouts: held packets, holes and their ages."""

from atk_config import CELL_BYTES, FIELDS, VALUES

LINE_A, LINE_B, LINE_R = 0, 1, 2
MASK40 = (1 << 40) - 1
TQ_PER_CYCLE = 4 * 2.6042
HISTORY_DEPTH = 4
REASON_LSB = FIELDS["ATK_RF_LOST_REASON"][1] - FIELDS["ATK_REC_FLAGS"][1]


def reorder_feed(feed_cfg):
    """Feeds with both timeouts at zero keep the sequencer that declares every hole at once."""
    return bool(feed_cfg["reorder_to"] or feed_cfg["recover_to"])


def signed40(value):
    value &= MASK40
    return value - (1 << 40) if value & (1 << 39) else value


class Track:
    """One admitted packet or heartbeat of the feed as the sequencer follows it."""

    def __init__(self, parsed):
        self.parsed = parsed
        self.line = parsed.line
        self.first = parsed.seq
        self.announced_end = parsed.seq + parsed.count
        self.valid_end = parsed.seq + len(parsed.msgs)
        self.arrival = parsed.pkt_tq
        self.cells = -(-parsed.payload_len // CELL_BYTES)
        self.ended = False
        self.state = "new"          # new, live, held, dead
        self.held_from = None       # first number of the index entry
        self.order = None
        self.stream = None

    def carry_end(self):
        return self.valid_end if self.ended else self.announced_end


class ReorderSequencer:
    def __init__(self, model, feed):
        self.model = model
        self.feed = feed
        self.cfg = model.cfg.feeds[feed]
        self.enabled = True
        self.reset()

    def reset(self):
        self.session = None
        self.previous = None
        self.previous_expected = 0
        self.expected = None
        self.last_tq = 0
        self.owner = None
        self.entries = []
        self.order = 0
        self.heartbeat = None       # (number, earliest arrival)
        self.heartbeat_line = LINE_A
        self.reported = []
        self.lost_ranges = []
        self.history = []           # (first, line, tq) of recent first copies
        self.joined = set()
        self.tracks = []

    # RECORDS AND COUNTERS
    def count(self, name, amount=1):
        self.model.count_feed(self.feed, name, amount)

    def is_reported(self, number):
        return any(first <= number <= last for first, last in self.reported)

    def gap(self, first, last, line):
        self.count("GAPS")
        self.reported.append((first, last))
        self.model.record(2, dict(kind=VALUES["ATK_RK_GAP"], flags=0, feed=self.feed, feed2=line,
                                  seq_first=first, seq_last=last, tq_event=0))

    def declare_lost(self, first, last, reason, line):
        if not self.is_reported(first):
            self.gap(first, last, line)
        self.count("LOST")
        self.lost_ranges.append((first, last))
        self.model.record(2, dict(kind=VALUES["ATK_RK_LOST"],
                                  flags=VALUES[reason] << REASON_LSB, feed=self.feed,
                                  feed2=line, seq_first=first, seq_last=last, tq_event=0))
        self.expected = last + 1
        self.model.pending_gap[self.feed] = True
        self.drop_heartbeat()

    def drop_heartbeat(self):
        if self.heartbeat is not None and self.heartbeat[0] <= self.expected:
            self.heartbeat = None

    # STATE QUERIES
    def owner_open(self):
        owner = self.owner
        return owner is not None and not owner.ended and self.expected < owner.announced_end

    def head(self):
        if not self.entries:
            return None
        return min(self.entries, key=lambda entry: (entry.held_from, entry.order))

    def covered(self, number, track):
        limit = track.order if track.order is not None else self.order + 1
        return any(entry is not track and entry.order < limit
                   and entry.held_from <= number < entry.carry_end() for entry in self.entries)

    def hole(self):
        """The hole at expected as (first, last, age, line), or None."""
        if self.expected is None or self.owner_open():
            return None
        expected = self.expected
        marks = []
        for entry in self.entries:
            if entry.held_from <= expected < entry.carry_end():
                return None
            if entry.held_from > expected:
                marks.append((entry.held_from, entry.arrival, entry.line))
        if self.heartbeat is not None and self.heartbeat[0] > expected:
            marks.append(self.heartbeat + (self.heartbeat_line,))
        if not marks:
            return None
        end = min(mark[0] for mark in marks)
        age = min(mark[1] for mark in marks)
        line = min(marks)[2]
        return expected, end - 1, age, line

    def cells_in_use(self):
        return sum(track.cells for track in self.tracks
                   if track.parsed.kind == "packet" and track.state != "dead"
                   and (track.state == "held" or not track.ended))

    # TIMEOUTS
    def advance(self, now):
        reorder = self.cfg["reorder_to"] * 4
        recover = self.cfg["recover_to"] * 4
        while True:
            hole = self.hole()
            if hole is None:
                return
            first, last, age, line = hole
            if not self.is_reported(first) and now >= age + reorder:
                self.gap(first, last, line)
            if now < age + reorder + recover:
                return
            self.declare_lost(first, last, "ATK_LR_TIMEOUT", line)
            self.release()

    # RELEASE
    def emit(self, track, first_number, count, released):
        model = self.model
        self.count("DELIVERED", count)
        if released:
            self.entries.remove(track)
        if track.stream is not None:
            track.stream["count"] += count
            return
        self.count("OUT_PACKETS")
        parsed = track.parsed
        stream = dict(payload=parsed.payload, first=first_number - parsed.seq, count=count,
                      gap=model.pending_gap.pop(self.feed, False), recovered=parsed.line == LINE_R,
                      truncated=parsed.truncated)
        track.stream = stream
        if self.cfg["out_en"]:
            model.streams[self.feed].append(stream)

    def free_passed(self):
        for entry in list(self.entries):
            if entry.ended and entry.valid_end <= self.expected:
                self.entries.remove(entry)
                entry.state = "dead"

    def release(self):
        while self.expected is not None and not self.owner_open():
            self.free_passed()
            expected = self.expected
            at = [entry for entry in self.entries
                  if entry.held_from <= expected < entry.carry_end()]
            if not at:
                return
            head = min(at, key=lambda entry: (entry.held_from, entry.order))
            if not head.ended:
                return
            self.emit(head, expected, head.valid_end - expected, True)
            head.state = "dead"
            self.expected = head.valid_end
            self.drop_heartbeat()

    def force_head(self, reason, line):
        """Declare the holes below the head lost and release it; False when the head is arriving."""
        head = self.head()
        if head is None or not head.ended or self.owner_open():
            return False
        while self.expected < head.held_from:
            hole = self.hole()
            last = head.held_from - 1 if hole is None else min(hole[1], head.held_from - 1)
            self.declare_lost(self.expected, last, reason, line)
        self.release()
        return True

    # SESSIONS
    def flush(self, line):
        """Release every held packet of the old session and declare the holes between them lost."""
        while True:
            self.free_passed()
            expected = self.expected
            at = [entry for entry in self.entries
                  if entry.held_from <= expected < entry.carry_end()]
            if at:
                head = min(at, key=lambda entry: (entry.held_from, entry.order))
                self.emit(head, expected, head.valid_end - expected, True)
                head.state = "dead"
                self.expected = head.valid_end
                continue
            marks = [entry.held_from for entry in self.entries if entry.held_from > expected]
            if self.heartbeat is not None and self.heartbeat[0] > expected:
                marks.append(self.heartbeat[0])
            if not marks:
                break
            self.declare_lost(expected, min(marks) - 1, "ATK_LR_SESSION", line)
        self.entries = []
        self.heartbeat = None

    def change_session(self, parsed):
        if self.session is not None:
            self.flush(parsed.line)
        if self.session is None:
            new_expected = parsed.seq
        elif parsed.session == self.previous:
            new_expected = self.previous_expected
        else:
            new_expected = self.cfg["start_seq"]
        self.previous, self.previous_expected = self.session, self.expected
        self.session = parsed.session
        self.expected = new_expected
        for track in self.tracks:
            track.state = "dead"
        self.tracks = []
        self.owner = None
        self.reported = []
        self.lost_ranges = []
        self.history = []
        self.joined = set()
        self.count("SESSIONS")

    # EVENTS
    def header(self, track, now):
        parsed = track.parsed
        if parsed.session != self.session:
            silent_tq = (parsed.pkt_tq - self.last_tq) & MASK40
            if parsed.session == self.previous and silent_tq * 0.25 < self.cfg["silence_to"]:
                self.count("STALE")
                track.state = "dead"
                return
            self.change_session(parsed)
        self.last_tq = parsed.pkt_tq
        if parsed.kind == "heartbeat":
            track.state = "dead"
            if parsed.seq > self.expected:
                if self.heartbeat is None:
                    self.heartbeat = (parsed.seq, track.arrival)
                    self.heartbeat_line = parsed.line
                elif parsed.seq > self.heartbeat[0]:
                    self.heartbeat = (parsed.seq, min(self.heartbeat[1], track.arrival))
            return
        self.tracks.append(track)

    def join(self, track, msg, number):
        if number in self.joined:
            return
        self.joined.add(number)
        if track.line != LINE_R:
            self.model.deliver(self.feed, track.parsed, msg)

    def remember(self, track, msg):
        if msg["index"] == 0 and track.line in (LINE_A, LINE_B):
            self.history.append((track.first, track.line, track.arrival))
            del self.history[:-HISTORY_DEPTH]

    def duplicate(self, track, msg):
        self.count("DUPLICATE")
        if msg["index"] != 0 or track.line not in (LINE_A, LINE_B):
            return
        for first, line, arrival in self.history:
            if first == track.first and line != track.line:
                tq_a, tq_b = (arrival, track.arrival) if line == LINE_A \
                    else (track.arrival, arrival)
                self.model.skew(self.feed, signed40(tq_b - tq_a))
                return

    def deliver(self, track, msg, number):
        self.count("DELIVERED")
        self.owner = track
        track.state = "live"
        if track.stream is None:
            self.count("OUT_PACKETS")
            parsed = track.parsed
            track.stream = dict(payload=parsed.payload, first=msg["index"], count=1,
                                gap=self.model.pending_gap.pop(self.feed, False),
                                recovered=parsed.line == LINE_R, truncated=parsed.truncated)
            if self.cfg["out_en"]:
                self.model.streams[self.feed].append(track.stream)
        else:
            track.stream["count"] += 1
        self.expected = number + 1
        self.drop_heartbeat()
        self.join(track, msg, number)
        self.remember(track, msg)
        if not self.owner_open():
            self.release()

    def hold(self, track, number):
        track.state = "held"
        track.held_from = number
        self.order += 1
        track.order = self.order
        self.entries.append(track)
        self.count("HELD")

    def late_recovery(self, track):
        if track.line != LINE_R or track.valid_end > self.expected:
            return False
        return any(first <= track.first <= last for first, last in self.lost_ranges)

    def message(self, track, msg, now):
        if track.state == "dead" or not self.enabled:
            return
        number = track.first + msg["index"]
        expected = self.expected

        if track.state == "held":
            if number < expected or self.covered(number, track):
                self.duplicate(track, msg)
            else:
                self.join(track, msg, number)
                self.remember(track, msg)
            return

        if track.state == "new" and msg["index"] == 0 and self.late_recovery(track):
            self.count("LATE_RECOV")
            track.state = "dead"
            return

        owner = self.owner if self.owner_open() else None
        if owner is not None and owner is not track \
                and owner.first <= number < owner.announced_end:
            self.duplicate(track, msg)
        elif number < expected:
            self.duplicate(track, msg)
        elif number == expected:
            if owner is track or (owner is None and not self.covered(number, track)):
                self.deliver(track, msg, number)
            else:
                self.duplicate(track, msg)
        else:
            self.early(track, msg, number)

    def early(self, track, msg, number):
        if self.covered(number, track):
            self.hold(track, number)
            self.duplicate(track, msg)
            return
        if len(self.entries) < self.cfg["window"]:
            self.hold(track, number)
            self.join(track, msg, number)
            self.remember(track, msg)
            return

        # WINDOW FULL
        head = self.head()
        if head is None or number < head.held_from:
            self.declare_lost(self.expected, number - 1, "ATK_LR_WINDOW", track.line)
            self.deliver(track, msg, number)
            return
        if not self.force_head("ATK_LR_WINDOW", track.line):
            self.reorder_drop(track)
            return
        if number == self.expected and not self.owner_open():
            self.deliver(track, msg, number)
        elif number < self.expected:
            self.duplicate(track, msg)
        elif len(self.entries) < self.cfg["window"]:
            self.hold(track, number)
            self.join(track, msg, number)
            self.remember(track, msg)
        else:
            self.reorder_drop(track)

    def reorder_drop(self, track):
        self.count("REORDER")
        track.state = "dead"
        parsed = track.parsed
        self.model.record(3, dict(kind=VALUES["ATK_RK_REORDER"], flags=0, feed=self.feed,
                                  feed2=parsed.line, port=parsed.port, seq_first=parsed.seq,
                                  seq_last=parsed.count, tq_event=0))

    def end(self, track, now):
        track.ended = True
        if track in self.tracks and track.state != "held":
            self.tracks.remove(track)
        if track.state == "held":
            for entry in list(self.entries):
                if entry is track or not entry.ended:
                    continue
                for copy, cover in ((entry, track), (track, entry)):
                    if copy.order > cover.order and cover.held_from <= copy.held_from \
                            and cover.valid_end >= copy.valid_end and copy in self.entries:
                        self.entries.remove(copy)
                        copy.state = "dead"
        if track.state == "dead" and track in self.tracks:
            self.tracks.remove(track)
        self.release()

    def refused(self, parsed, quota):
        """A quota refusal on a feed with held packets declares the lowest hole lost."""
        if quota and self.entries and self.expected is not None:
            self.force_head("ATK_LR_QUOTA", parsed.line)

    def disable(self):
        self.enabled = False
        self.reset()

    def enable(self):
        self.enabled = True
        self.reset()
