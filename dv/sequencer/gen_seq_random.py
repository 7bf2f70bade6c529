#!/usr/bin/env python3
"""Random feed traffic for the sequencer testbench, with expected results from the sequencer model."""

import argparse
import os
import random
import sys
from collections import Counter
from types import SimpleNamespace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from atk_seq_model import LINE_A, LINE_B, LINE_R, REASON_LSB, ReorderSequencer, Track  # noqa: E402

FEED = 3
NOW0 = 0x0000_1000_0000_0000
NOW_STEP = 0x0002_9AAB
CYCLE_NS = 2.6042
MASK40 = (1 << 40) - 1
START_SEQ = 1
FIRST_SESSION_BASE = 100000
SILENCE_NS = 0xFFFFFFFF
KIND_PKT, KIND_MSG, KIND_END = 0, 1, 2
VERDICT = {"DELIVER": 0, "DUP": 1, "HELD": 2, "DROP": 3}
MAX_PACKETS = 1000
# A line starts at most one packet or heartbeat every three cycles.
PKT_SPACING = 3


def now_tq(cycle):
    return ((NOW0 + cycle * NOW_STEP) >> 14) & MASK40


def packet_time(packet):
    return (now_tq(packet.events[0][0]) + packet.line - packet.back) & MASK40


def cycles_of(ns):
    return int(ns / CYCLE_NS) + 1


# CASES
# exact: the model's verdicts, outcomes, records, skews and counters are expected. Those cases keep
# every timeout inside an idle time, messages of two lines out of one cycle and the outcome port
# ready, because the model steps messages one at a time and releases a run of heads at once.
CASES = []


def case(name, window, reorder_ns, recover_ns, exact, seeds, **knobs):
    for seed in seeds:
        CASES.append(dict(name=f"{name}_s{seed}", window=window, reorder_ns=reorder_ns,
                          recover_ns=recover_ns, exact=exact, seed=seed, **knobs))


for size in (1, 2, 8, 64):
    case(f"exact_w{size}", size, 1000, 500, True, (1, 2, 3))
# With REORDER_TO zero a gap record follows every hole that the hole timer sees, and it may miss one
# open for up to 8 cycles, so this case is checked by the scoreboard only.
case("recover_only_w8", 8, 0, 500, False, (1,))
case("exact_w8_session", 8, 1000, 500, True, (1, 2), sessions=2)
case("exact_w2_session", 2, 1000, 500, True, (3,), sessions=2)
for size in (1, 2, 8, 64):
    case(f"race_w{size}", size, 40, 40, False, (1, 2))
case("race_w8_session", 8, 60, 30, False, (1,), sessions=2)
# Packet times up to 200 cycles earlier than the PKT, so they fall with arrival order now and then, and
# recovery packets that span up to four of a burst's packets, through several held ranges.
case("exact_w8_fall", 8, 1000, 500, True, (1, 2), fall=2000)
case("exact_w8_span", 8, 1000, 500, True, (1, 2), span=4, recovery=0.8)
# Truncated owners and heads with a copy still arriving that has received expected: takeovers.
case("exact_w8_takeover", 8, 1000, 500, True, (1, 2), pattern="takeover")
case("zero_w8", 8, 0, 0, False, (1, 2))
case("zero_w8_session", 8, 0, 0, False, (3,), sessions=2)
case("nowindow_timeouts", 0, 400, 400, False, (1,))


# DIRECTED CASES
# Short stimuli for rules that random traffic rarely reaches. Lines of the text:
#   p LINE first count valid pkt_cycle msg_cycles [end=cycle] [tq=cycle] [s=session]
#   h LINE number cycle [tq=cycle] [s=session]
#   acct session low high
# Packet time is now_tq of the PKT cycle, or of the tq cycle when given, plus the line. The expected
# verdicts (D, H, U for DUP, X for DROP), outcomes (first, count, held), records (ring, kind, first,
# last, reason and optionally the revealing line) and counters are worked by hand from the rules, and
# the model must agree with them before its results are written.
DIRECTED = {}


def directed(name, window, text, verdicts, outcomes, records, counts, reorder_ns=1000, recover_ns=500,
             silence_ns=SILENCE_NS):
    DIRECTED[name] = dict(name=name, window=window, reorder_ns=reorder_ns, recover_ns=recover_ns, exact=True,
                          directed=True, seed=0, text=text, verdicts=verdicts, outcomes=outcomes,
                          records=records, counts=counts, silence_ns=silence_ns)


GAP, LOST, REORDER = 4, 5, 7
TIMEOUT, WINDOW, SESSION = 0, 1, 3

# T4 through two held ranges: B owns from 10 and delivers 14-15 and 18-21 of A's entries with DUP; the
# second entry runs past the owner and is released from 22.
directed("t4_two_held_ranges", 8, """
    p A 9 1 1 10 11
    p A 14 2 2 20 21,22
    p A 18 6 6 24 25,26,27,28,29,30
    p B 10 12 12 34 35,36,37,38,39,40,41,42,43,44,45,46
    h A 24 80
    acct 1 9 23
""", verdicts=["D", "HH", "HHHHHH", "DDDDUUDDUUUU"],
    outcomes=[(0, 1, 0), (0, 0, 0), (4, 2, 1), (0, 12, 0)], records=[],
    counts=dict(DELIVERED=15, DUPLICATE=6, HELD=2, REORDER=0))

# Takeover after a truncated owner: A owns 10-13 and ends after 11. B has already received 12 and 13
# (DUP while A was open), so B takes over and delivers them at once.
directed("takeover_truncated_owner", 8, """
    p A 9 1 1 10 11
    p A 10 4 2 18 19,21 end=25
    p B 10 4 4 19 20,22,23,24 end=30
    h A 14 60
    acct 1 9 13
""", verdicts=["D", "DD", "UUUU"], outcomes=[(0, 1, 0), (0, 2, 0), (2, 2, 0)], records=[],
    counts=dict(DELIVERED=3, DUPLICATE=4, HELD=0))

# Takeover after a truncated head: R's held 11-14 carries E and ends after 12, so it is released with two
# messages and B, still arriving with 13 and 14 received, takes over.
directed("takeover_truncated_head", 8, """
    p A 9 1 1 10 11
    p R 11 4 2 20 21,50 end=51
    p A 10 1 1 25 26
    p B 11 4 4 30 31,32,33,34 end=60
    h A 15 80
    acct 1 9 14
""", verdicts=["D", "HH", "D", "UUUU"], outcomes=[(0, 1, 0), (0, 2, 1), (0, 1, 0), (2, 2, 0)], records=[],
    counts=dict(DELIVERED=4, DUPLICATE=4, HELD=1))

# M2 past a head still arriving at E while another entry carries the copy's next numbers: B's 13 and 14
# are DUP (A's entry carries them), and B is held only from 15, covered up to the head's last number.
directed("m2_past_head_entry_carries", 8, """
    p A 9 1 1 10 11
    p R 11 2 2 20 21,70 end=71
    p A 13 2 2 24 25,26
    p B 10 1 1 30 31
    p B 11 5 5 40 41,42,43,44,45
    h A 16 90
    acct 1 9 15
""", verdicts=["D", "HH", "HH", "D", "UUUUH"],
    outcomes=[(0, 1, 0), (0, 2, 1), (0, 0, 0), (0, 1, 0), (2, 3, 1)], records=[],
    counts=dict(DELIVERED=7, DUPLICATE=4, HELD=3))

# A live copy dropped part way: window 1 is full, B owns 10-11 and R's copy runs past it at 12.
directed("copy_dropped_part_way", 1, """
    p A 9 1 1 10 11
    p A 20 1 1 15 16
    p B 10 2 2 30 31,40
    p R 10 4 4 32 33,34,35,36
    h A 21 60
    acct 1 9 20
""", verdicts=["D", "H", "DD", "UUXX"], outcomes=[(0, 1, 0), (0, 1, 1), (0, 2, 0), (0, 0, 0)],
    records=[(3, REORDER, 12, 2, 0), (2, GAP, 12, 19, 0), (2, LOST, 12, 19, TIMEOUT)],
    counts=dict(DELIVERED=4, DUPLICATE=2, HELD=1, REORDER=1))

# Session change while the old session's held packet is still arriving: it is cut after 12-13 and
# released by the flush, and its last message gets DROP. B's new-session packet is held behind it.
directed("flush_held_still_arriving", 8, """
    p A 9 1 1 10 11
    p A 12 3 3 20 21,22,90 end=91
    p B 1 2 2 40 41,42 s=2
    acct 1 9 13
    acct 2 1 2
""", verdicts=["D", "HHX", "HH"], outcomes=[(0, 1, 0), (0, 2, 1), (0, 2, 1)],
    records=[(2, GAP, 10, 11, 0), (2, LOST, 10, 11, SESSION)],
    counts=dict(DELIVERED=5, DUPLICATE=0, HELD=2, SESSIONS=2))

# Packet times that fall with arrival order: B's 15 arrives after A's 20 with an earlier packet time, so
# the hole 10-14 ages from B's time and the rest 16-19 from A's.
directed("hole_age_falling_times", 8, """
    p A 9 1 1 10 11
    p A 20 1 1 100 101
    p B 15 1 1 200 201 tq=50
    h A 21 1200
    acct 1 9 20
""", verdicts=["D", "H", "H"], outcomes=[(0, 1, 0), (0, 1, 1), (0, 1, 1)],
    records=[(2, GAP, 10, 14, 0, LINE_B), (2, LOST, 10, 14, TIMEOUT, LINE_B), (2, GAP, 16, 19, 0, LINE_A),
             (2, LOST, 16, 19, TIMEOUT, LINE_A)],
    counts=dict(DELIVERED=3, DUPLICATE=0, HELD=2))


# Silence runs on now, not on packet times: S1's packet comes 470 cycles (1,224 ns) after S2 started
# but carries a packet time from just after it, and still takes S1 back.
directed("silence_on_now", 8, """
    p A 9 1 1 10 11
    p B 1 1 1 30 31 s=2
    p A 10 1 1 500 501 tq=31
    acct 1 9 10
    acct 2 1 1
""", verdicts=["D", "D", "D"], outcomes=[(0, 1, 0), (0, 1, 0), (0, 1, 0)], records=[],
    counts=dict(SESSIONS=3, STALE=0), silence_ns=1000)

# A covered copy with the window full drops the numbers above its covered number, and its record names
# the first of them (window 1: A's 20-21 held, B's 20-23 covered up to 21).
directed("covered_copy_dropped_record", 1, """
    p A 9 1 1 10 11
    p A 20 2 2 20 21,22
    p B 20 4 4 30 31,32,33,34
    h A 24 60
    acct 1 9 23
""", verdicts=["D", "HH", "UUXX"], outcomes=[(0, 1, 0), (0, 2, 1), (0, 0, 0)],
    records=[(3, REORDER, 22, 2, 0, LINE_B), (2, GAP, 10, 19, 0, LINE_A), (2, LOST, 10, 19, TIMEOUT, LINE_A),
             (2, GAP, 22, 23, 0, LINE_A), (2, LOST, 22, 23, TIMEOUT, LINE_A)],
    counts=dict(REORDER=1, DUPLICATE=2, HELD=1))


# Window 1 holds A's packet that ended before its first message. R's start declares the hole below it lost
# and takes the slot, and the hole between them then times out from R's own packet time.
directed("window_full_empty_head", 1, """
    p A 9 1 1 10 11
    p A 14 1 0 60 - end=61
    p R 18 4 4 78 87,90,91,92 end=99
    h A 22 119
    acct 1 9 21
""", verdicts=["D", "", "HHHH"], outcomes=[(0, 1, 0), (0, 0, 0), (0, 4, 1)],
    records=[(2, GAP, 10, 13, 0, LINE_A), (2, LOST, 10, 13, WINDOW, LINE_A), (2, GAP, 14, 17, 0, LINE_R),
             (2, LOST, 14, 17, TIMEOUT, LINE_R)],
    counts=dict(DELIVERED=5, HELD=2, REORDER=0))


# TRAFFIC
class Packet:
    def __init__(self, pid, line, session, first, count, valid, heartbeat=False):
        self.pid = pid
        self.line = line
        self.session = session
        self.first = first
        self.count = count
        self.valid = valid
        self.heartbeat = heartbeat
        self.back = 0               # tq units the packet time lies before the PKT cycle
        self.events = []            # (cycle, kind, index)


class Traffic:
    def __init__(self, spec):
        self.spec = spec
        self.rng = random.Random(spec["seed"] * 7919 + spec["window"])
        self.packets = []
        self.busy = {line: set() for line in range(3)}
        self.msg_cycles = set()
        self.free = [0, 0, 0]
        self.last_start = [-PKT_SPACING] * 3
        self.acct = []              # (session, low, high or 0)

    def place(self, line, cycle, kind):
        """First cycle at or after cycle that the line has free, and no other line's message in exact cases."""
        if kind == KIND_PKT:
            cycle = max(cycle, self.last_start[line] + PKT_SPACING)
        while cycle in self.busy[line] or (kind == KIND_MSG and self.spec["exact"]
                                           and cycle in self.msg_cycles):
            cycle += 1
        self.busy[line].add(cycle)
        if kind == KIND_MSG:
            self.msg_cycles.add(cycle)
        if kind == KIND_PKT:
            self.last_start[line] = cycle
        return cycle

    def send(self, line, session, first, count, start, valid=None, msg_gap=2):
        if len(self.packets) >= MAX_PACKETS:
            return None
        valid = count if valid is None else valid
        packet = Packet(len(self.packets), line, session, first, count, valid)
        if self.spec.get("fall"):
            packet.back = self.rng.randint(0, self.spec["fall"])
        cycle = self.place(line, max(start, self.free[line]), KIND_PKT)
        packet.events.append((cycle, KIND_PKT, 0))
        for index in range(valid):
            cycle = self.place(line, cycle + 1 + self.rng.randint(0, msg_gap), KIND_MSG)
            packet.events.append((cycle, KIND_MSG, index))
        cycle = self.place(line, cycle + 1, KIND_END)
        packet.events.append((cycle, KIND_END, valid))
        self.free[line] = cycle + 1
        self.packets.append(packet)
        return packet

    def heartbeat(self, line, session, number, start):
        packet = Packet(len(self.packets), line, session, number, 0, 0, heartbeat=True)
        cycle = self.place(line, max(start, self.free[line]), KIND_PKT)
        packet.events.append((cycle, KIND_PKT, 0))
        self.free[line] = cycle + 1
        self.packets.append(packet)

    def send_at(self, line, session, first, count, valid, start, msg_cycles, end=0):
        """A packet whose PKT, messages and END go at or after the given cycles."""
        packet = Packet(len(self.packets), line, session, first, count, valid)
        cycle = self.place(line, max(start, self.free[line]), KIND_PKT)
        packet.events.append((cycle, KIND_PKT, 0))
        for index, want in enumerate(msg_cycles[:valid]):
            cycle = self.place(line, max(want, cycle + 1), KIND_MSG)
            packet.events.append((cycle, KIND_MSG, index))
        cycle = self.place(line, max(end, cycle + 1), KIND_END)
        packet.events.append((cycle, KIND_END, valid))
        self.free[line] = cycle + 1
        self.packets.append(packet)

    def generate_takeovers(self):
        """Bursts where A's packet is slow and truncated and B's copy overtakes it and is still arriving at
        A's END: A owns (truncated owner) or is held and carries E when R fills the hole below it
        (truncated head)."""
        spec, rng = self.spec, self.rng
        timeout_cycles = cycles_of(spec["reorder_ns"] + spec["recover_ns"])
        session = 1
        first = FIRST_SESSION_BASE + rng.randint(0, 500)
        low = first
        self.send(LINE_A, session, first, 1, 10)
        first += 1
        cycle = self.free[LINE_A] + 5
        for _ in range(spec.get("bursts", 40)):
            count = rng.randint(2, 6)
            valid = rng.randint(0, count - 1)
            fast = [2 * index for index in range(count)]
            if rng.random() < 0.5:
                self.send_at(LINE_A, session, first, count, valid, cycle,
                             [cycle + 1 + 6 * index for index in range(count)])
                self.send_at(LINE_B, session, first, count, count, cycle, [cycle + 2 + at for at in fast],
                             end=cycle + 60)
                if rng.random() < 0.4:
                    self.send_at(LINE_R, session, first, count, count, cycle,
                                 [cycle + 3 + 3 * index for index in range(count)])
                first += count
            else:
                self.send_at(LINE_A, session, first + 1, count, valid, cycle,
                             [cycle + 1 + 12 * index for index in range(count)])
                # Now and then R leaves the hole below A's packet to time out.
                if rng.random() < 0.8:
                    self.send_at(LINE_R, session, first, 1, 1, cycle + 10, [cycle + 11])
                self.send_at(LINE_B, session, first + 1, count, count, cycle + 13,
                             [cycle + 14 + at for at in fast], end=cycle + 90)
                first += count + 1
            cycle = max(self.free) + 3 * timeout_cycles + 50
        for line in (LINE_A, LINE_B):
            self.heartbeat(line, session, first, cycle)
        self.acct.append((session, low, first - 1))
        self.cycles = max(self.free) + 3 * timeout_cycles + 400

    def generate(self):
        spec, rng = self.spec, self.rng
        if spec.get("pattern") == "takeover":
            self.generate_takeovers()
            return
        exact = spec["exact"]
        bursts = spec.get("bursts", 40 if exact else 60)
        max_count = spec.get("max_count", 4)
        timeout_cycles = cycles_of(spec["reorder_ns"] + spec["recover_ns"])
        session = 1
        first = FIRST_SESSION_BASE + rng.randint(0, 500)
        low = first
        change_at = bursts // 2 if spec.get("sessions", 1) > 1 else -1
        previous_burst = []
        cycle = 10

        # The first packet opens the session on A alone, so the session starts at its number.
        count = rng.randint(1, max_count)
        self.send(LINE_A, session, first, count, cycle)
        first += count
        cycle = self.free[LINE_A] + 5

        for burst in range(bursts):
            if len(self.packets) > MAX_PACKETS - 40:
                break
            if burst == change_at:
                # Line A opens the new session alone. Line B still sends the old session's last
                # packets, which are stale, and the other lines wait until the flush is over.
                self.acct.append((session, low, 0))
                old_burst = previous_burst
                session = 2
                first = START_SEQ
                low = first
                count = rng.randint(1, max_count)
                start = max(self.free) + 5
                self.send(LINE_A, session, first, count, start)
                for old_first, old_count in old_burst[-2:]:
                    self.send(LINE_B, 1, old_first, old_count, start + 3)
                first += count
                cycle = max(self.free) + (200 if exact else rng.randint(0, 20))
            venue = []
            for _ in range(rng.randint(1, 8)):
                if rng.random() < 0.05:
                    first += rng.randint(1, 3)   # numbers that no line sends
                count = rng.randint(1, max_count)
                venue.append((first, count))
                first += count
            previous_burst = venue

            together = rng.random() < 0.4
            sent = {}
            for line in (LINE_A, LINE_B):
                keep = [item for item in venue if rng.random() >= spec.get("loss", 0.12)]
                if rng.random() < spec.get("reorder", 0.4):
                    for _ in range(rng.randint(1, 3)):
                        if len(keep) > 1:
                            at = rng.randint(0, len(keep) - 2)
                            keep[at], keep[at + 1] = keep[at + 1], keep[at]
                sent[line] = keep
                start = cycle if together else cycle + rng.randint(0, spec.get("skew", 30))
                for position, (number, count) in enumerate(keep):
                    valid = count
                    if rng.random() < spec.get("trunc", 0.08):
                        valid = rng.randint(0, count - 1)
                    delay = 0 if together and position == 0 else rng.randint(0, 3)
                    self.send(line, session, number, count, start + delay, valid)
                    start = self.free[line]

            # Recovery: a range that a line lost, cut as one packet, or a late copy.
            if rng.random() < spec.get("recovery", 0.5) or together:
                lost = [item for item in venue if item not in sent[LINE_A] or item not in sent[LINE_B]]
                pool = lost if lost and rng.random() < 0.8 else venue
                at = rng.randrange(len(pool))
                number, count = pool[at]
                if at + 1 < len(pool) and rng.random() < 0.4:
                    last = min(len(pool) - 1, at + (rng.randint(1, spec["span"]) if "span" in spec else 1))
                    count = pool[last][0] + pool[last][1] - number
                start = cycle if together else cycle + rng.randint(0, 2 * spec.get("skew", 30))
                self.send(LINE_R, session, number, count, start)

            end = max(self.free)
            if rng.random() < spec.get("heartbeat", 0.4):
                if rng.random() < 0.3:
                    first += rng.randint(1, 3)
                for line in (LINE_A, LINE_B):
                    if rng.random() < 0.8:
                        self.heartbeat(line, session, first, end + rng.randint(0, 5))
            if rng.random() < 0.1:
                self.heartbeat(LINE_B, session, venue[0][0], end + rng.randint(0, 5))
            end = max(self.free)
            if exact:
                cycle = end + 3 * timeout_cycles + 50
            else:
                cycle = end + rng.randint(0, 2 * timeout_cycles + 4)

        # A last heartbeat shows the final number, so every hole is declared by the end.
        if rng.random() < 0.5:
            first += rng.randint(1, 3)
        end = max(max(self.free), cycle)
        for line in (LINE_A, LINE_B):
            self.heartbeat(line, session, first, end + 1)
        self.acct.append((session, low, first - 1))
        self.cycles = max(self.free) + 3 * timeout_cycles + 400

    def events(self):
        rows = []
        for packet in self.packets:
            for cycle, kind, index in packet.events:
                rows.append((cycle, packet.line, kind, index, packet))
        rows.sort(key=lambda row: (row[0], row[1]))
        return rows


def directed_traffic(spec):
    traffic = Traffic(dict(spec, window=1))
    traffic.acct = []
    tq_cycle = {}
    last = 0
    for raw in spec["text"].strip().splitlines():
        words = raw.split()
        options = dict(word.split("=") for word in words if "=" in word)
        words = [word for word in words if "=" not in word]
        session = int(options.get("s", 1))
        if words[0] == "acct":
            traffic.acct.append(tuple(int(word) for word in words[1:]))
            continue
        line = "ABR".index(words[1])
        if words[0] == "h":
            packet = Packet(len(traffic.packets), line, session, int(words[2]), 0, 0, heartbeat=True)
            packet.events = [(int(words[3]), KIND_PKT, 0)]
        else:
            first, count, valid, start = (int(word) for word in words[2:6])
            msgs = [int(word) for word in words[6].split(",")] if valid else []
            end = int(options.get("end", (msgs or [start])[-1] + 1))
            packet = Packet(len(traffic.packets), line, session, first, count, valid)
            packet.events = ([(start, KIND_PKT, 0)] + [(at, KIND_MSG, index) for index, at in enumerate(msgs)]
                             + [(end, KIND_END, valid)])
        tq_cycle[packet.pid] = int(options.get("tq", packet.events[0][0]))
        traffic.packets.append(packet)
        last = max(last, packet.events[-1][0])
    for packet in traffic.packets:
        packet.tq = (now_tq(tq_cycle[packet.pid]) + packet.line) & MASK40
    traffic.cycles = last + 3 * cycles_of(spec["reorder_ns"] + spec["recover_ns"]) + 400
    return traffic


def check_directed(spec, traffic, result):
    """The model's results against the hand-worked ones; any difference stops the generator."""
    block, sequencer, tracks, _ = result
    packets = [packet for packet in traffic.packets if not packet.heartbeat]
    letter = {"DELIVER": "D", "HELD": "H", "DUP": "U", "DROP": "X"}
    wrong = []
    for packet, want, outcome in zip(packets, spec["verdicts"], spec["outcomes"]):
        got = "".join(letter[sequencer.verdicts.get((packet.pid, index), "DROP")]
                      for index in range(packet.valid))
        track = tracks.get(packet.pid)
        stream = track.stream if track is not None else None
        got_outcome = (0, 0, 0) if stream is None else (stream["first"], stream["count"], int(track.released))
        if got != want or got_outcome != outcome:
            wrong.append(f"packet {packet.pid}: verdicts {got} outcome {got_outcome}, "
                         f"worked {want} {outcome}")
    got_records = [(ring, fields["kind"], fields["seq_first"], fields["seq_last"],
                    fields["flags"] >> REASON_LSB, fields["feed2"]) for ring, fields in block.records]
    trimmed = [got[:len(want)] for got, want in zip(sorted(got_records), sorted(spec["records"]))]
    if len(got_records) != len(spec["records"]) or trimmed != sorted(spec["records"]):
        wrong.append(f"records {got_records}, worked {spec['records']}")
    for name, value in spec["counts"].items():
        if block.counts[name] != value:
            wrong.append(f"{name} {block.counts[name]}, worked {value}")
    if wrong:
        sys.exit(f"{spec['name']}: the model differs from the worked case: " + "; ".join(wrong))


# MODEL HARNESS
class Block:
    """What the sequencer model needs of the block model around it."""

    def __init__(self, feed_cfg):
        self.cfg = SimpleNamespace(feeds={FEED: feed_cfg})
        self.pending_gap = {}
        self.streams = {FEED: []}
        self.records = []
        self.skews = []
        self.counts = Counter()
        self.event_time = 0         # packet time of the item that revealed the hole or was dropped

    def count_feed(self, feed, name, amount=1):
        self.counts[name] += amount

    def record(self, ring, fields):
        fields = dict(fields, tq_event=self.event_time)
        self.records.append((ring, fields))

    def deliver(self, feed, parsed, msg):
        pass

    def trace_feed(self, feed, text):
        pass

    def skew(self, feed, value):
        self.counts["SKEW"] += 1
        self.skews.append(value & 0xFFFFFFFF)


class Sequencer(ReorderSequencer):
    """The model with each message's verdict and each run's kind written down."""

    def __init__(self, block, feed):
        super().__init__(block, feed)
        self.verdicts = {}
        self.steps = 0

    def join(self, track, msg):
        self.verdicts[(track.parsed.pid, msg["index"])] = "HELD" if track.role == "held" else "DELIVER"
        super().join(track, msg)

    def duplicate(self, track, msg):
        self.verdicts[(track.parsed.pid, msg["index"])] = "DUP"
        super().duplicate(track, msg)

    def run(self, track, number, count):
        if track.stream is None:
            track.released = track.role == "held"
        super().run(track, number, count)

    # The model leaves a record's packet time at zero: it is taken from the hole that the record
    # declares, or from the dropped packet.
    def hole(self, *args, **kwargs):
        found = super().hole(*args, **kwargs)
        if found is not None:
            self.model.event_time = found[1]
        return found

    def reorder_drop(self, track, index=0):
        self.model.event_time = track.arrival
        super().reorder_drop(track, index)

    def release_step(self):
        changed = super().release_step()
        self.steps += changed
        return changed


def parsed_of(packet):
    return SimpleNamespace(
        pid=packet.pid, line=packet.line, session=b"S%09d" % packet.session, seq=packet.first,
        count=packet.count, kind="heartbeat" if packet.heartbeat else "packet",
        msgs=[dict(index=index) for index in range(packet.valid)],
        truncated=packet.valid < packet.count, payload=b"", payload_len=20 + 10 * packet.count,
        pkt_tq=packet.tq)


PHASE = {KIND_MSG: 0, KIND_END: 1, KIND_PKT: 2}
RELEASE_MARGIN = 4


def event_key(cycle, kind, index, packet):
    return (cycle, PHASE[kind], packet.first + index if kind == KIND_MSG else 0, packet.line)


def run_model(spec, traffic):
    """Run the model over the traffic; also return the first event after which the model released or
    passed heads that the sequencer may not have released before the next event, as (sort key, steps)."""
    feed_cfg = dict(window=spec["window"], reorder_to=spec["reorder_ns"], recover_to=spec["recover_ns"],
                    start_seq=START_SEQ, silence_to=spec.get("silence_ns", SILENCE_NS), out_en=1, port_a=0,
                    port_b=1, port_r=2)
    block = Block(feed_cfg)
    sequencer = Sequencer(block, FEED)
    tracks = {}
    order = []
    for cycle, line, kind, index, packet in traffic.events():
        order.append((event_key(cycle, kind, index, packet), kind, index, packet))
    order.sort(key=lambda item: item[0])
    conflict = None
    for position, (key, kind, index, packet) in enumerate(order):
        cycle = key[0]
        steps = sequencer.steps
        sequencer.advance(now_tq(cycle - 1))
        if kind == KIND_PKT:
            track = Track(parsed_of(packet))
            tracks[packet.pid] = track
            sequencer.header(track, now_tq(cycle))
        elif kind == KIND_MSG:
            sequencer.message(tracks[packet.pid], dict(index=index), now_tq(cycle))
        else:
            sequencer.end(tracks[packet.pid], now_tq(cycle))
        steps = sequencer.steps - steps
        if conflict is None and steps > 0 and position + 1 < len(order) \
                and order[position + 1][0][0] <= cycle + steps + RELEASE_MARGIN:
            conflict = (key, steps)
    sequencer.advance(float("inf"))
    return block, sequencer, tracks, conflict


def settle_traffic(spec, traffic):
    """Delay the traffic after every point where the model releases or passes heads.

    The sequencer releases one head a cycle, and the cycle of the first release after a fill is not
    fixed, so an event in the cycles after such a point can be decided against a different expected
    number than in the model."""
    for _ in range(500):
        result = run_model(spec, traffic)
        conflict = result[3]
        if conflict is None:
            return result
        key, steps = conflict
        for packet in traffic.packets:
            packet.events = [(at + steps + RELEASE_MARGIN + 1 if event_key(at, kind, index, packet) > key else at, kind, index)
                             for at, kind, index in packet.events]
        traffic.cycles += steps + RELEASE_MARGIN + 1
        for packet in traffic.packets:
            packet.tq = packet_time(packet)
    sys.exit(f"{spec['name']}: traffic does not settle")


# OUTPUT
def write_case(spec, out):
    if spec.get("directed"):
        traffic = directed_traffic(spec)
        result = run_model(spec, traffic)
        check_directed(spec, traffic, result)
    else:
        traffic = Traffic(spec)
        traffic.generate()
        for packet in traffic.packets:
            packet.tq = packet_time(packet)
        result = settle_traffic(spec, traffic) if spec["exact"] else None
    name = spec["name"]
    path = os.path.join(out, name + ".txt")
    with open(path, "w") as handle:
        handle.write(f"case {name} {spec['window']} {spec['reorder_ns']} {spec['recover_ns']} {START_SEQ} "
                     f"{spec.get('silence_ns', SILENCE_NS)} {2 if spec.get('directed') else int(spec['exact'])} "
                     f"{traffic.cycles}\n")
        for session, low, high in traffic.acct:
            handle.write(f"acct {session} {low} {high}\n")
        for cycle, line, kind, index, packet in traffic.events():
            handle.write(f"ev {cycle} {line} {kind} {int(packet.heartbeat)} "
                         f"{int(packet.valid < packet.count)} {packet.session} {packet.first} "
                         f"{packet.count} {index} {packet.pid} {packet.tq}\n")
        if spec["exact"]:
            block, sequencer, tracks, _ = result
            for packet in traffic.packets:
                if packet.heartbeat:
                    continue
                for index in range(packet.valid):
                    verdict = sequencer.verdicts.get((packet.pid, index), "DROP")
                    handle.write(f"vd {packet.pid} {index} {VERDICT[verdict]}\n")
                track = tracks.get(packet.pid)
                stream = track.stream if track is not None else None
                if stream is None:
                    handle.write(f"po {packet.pid} 0 0 0\n")
                else:
                    handle.write(f"po {packet.pid} {stream['first']} {stream['count']} "
                                 f"{int(track.released)}\n")
            for ring, fields in block.records:
                handle.write(f"rec {ring} {fields['kind']} {fields['seq_first']} {fields['seq_last']} "
                             f"{fields['flags']} {fields['feed2']} {fields['tq_event']}\n")
            for value in block.skews:
                handle.write(f"sk {value}\n")
            counts = block.counts
            handle.write("cnt " + " ".join(str(counts[name]) for name in (
                "DELIVERED", "DUPLICATE", "HELD", "GAPS", "LOST", "STALE", "SESSIONS", "REORDER",
                "LATE_RECOV", "SKEW")) + "\n")
        handle.write("done\n")
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", nargs="*", help="case names to write (all when left out)")
    parser.add_argument("--skip", nargs="*", default=[], help="case names to leave out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    names = []
    for spec in CASES + list(DIRECTED.values()):
        if args.only and spec["name"] not in args.only:
            continue
        if spec["name"] in args.skip:
            continue
        names.append(write_case(spec, args.out))
    if args.only and len(names) != len(args.only):
        sys.exit(f"unknown case among {args.only}")
    with open(os.path.join(args.out, "cases.lst"), "w") as handle:
        for name in names:
            handle.write(os.path.join(args.out, name + ".txt") + "\n")
    print(f"{len(names)} cases in {args.out}")


if __name__ == "__main__":
    main()
