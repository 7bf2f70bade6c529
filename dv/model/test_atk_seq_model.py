"""Sequencer model on hand-worked cases, event by event at its ports."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import atk_seq_model as seq  # noqa: E402

# now_ts[53:14] is 1000 + 10 * cycle, so a nanosecond is 4 tq units and 100 ns is 40 cycles.
NOW0, NOW_STEP = 1000, 10
GAP, LOST, REORDER = "gap", "lost", "reorder"
TIMEOUT, WINDOW, QUOTA, SESSION, IMMEDIATE = seq.TIMEOUT, seq.WINDOW, seq.QUOTA, seq.SESSION, seq.IMMEDIATE
LETTER = {seq.DELIVER: "D", seq.DUP: "U", seq.HELD: "H", seq.DROP: "X"}
LINE = {"A": 0, "B": 1, "R": 2}


def now(cycle):
    return NOW0 + NOW_STEP * cycle


class Case:
    """A feed's events by cycle; packets are numbered in the order they are written."""

    def __init__(self, window=2, reorder_ns=100, recover_ns=100, start_seq=1, silence_ns=0, drain_ns=0,
                 held_now=()):
        self.cfg = dict(window=window, reorder_to=reorder_ns, recover_to=recover_ns, start_seq=start_seq,
                        silence_to=silence_ns, drain_to=drain_ns)
        self.held_now = set(held_now)   # cycles in which now has not moved since the cycle before
        self.events = {}
        self.controls = {}
        self.tags = []
        self.last = 0

    def add(self, cycle, event):
        if "tq" in event and event["tq"] == now(cycle):
            event["tq"] = self.now(cycle)
        self.events.setdefault(cycle, []).append(event)
        self.last = max(self.last, cycle)

    def pkt(self, line, first, count, at, msgs, end=None, session=1, tq=None):
        tag = len(self.tags)
        self.tags.append(tag)
        self.add(at, dict(kind="PKT", line=LINE[line], session=session, seq=first, count=count, cell=tag,
                          tq=now(at) if tq is None else tq, tag=tag))
        for index, cycle in enumerate(msgs):
            self.add(cycle, dict(kind="MSG", line=LINE[line], index=index))
        end = (msgs[-1] if msgs else at) + 1 if end is None else end
        self.add(end, dict(kind="END", line=LINE[line], index=len(msgs), trunc=int(len(msgs) < count)))
        return tag

    def hb(self, line, number, at, session=1):
        self.add(at, dict(kind="PKT", line=LINE[line], session=session, seq=number, count=0, heartbeat=1,
                          tq=now(at)))

    def refused(self, line, first, count, at, session=1):
        self.add(at, dict(kind="REFUSED", line=LINE[line], session=session, seq=first, count=count,
                          tq=now(at)))

    def control(self, at, enable):
        self.controls[at] = enable
        self.last = max(self.last, at)

    def run(self, after=300):
        for cycle, events in self.events.items():
            starts = [event for event in events if event["kind"] in ("PKT", "REFUSED")]
            assert len(starts) <= 1, "%d starts in cycle %d" % (len(starts), cycle)
        model = seq.SequencerModel(self.cfg)
        for cycle in range(self.last + after):
            if cycle in self.controls:
                model.set_enable(self.controls[cycle], cycle)
            model.step(cycle, self.now(cycle), self.events.get(cycle, []))
        return Result(self, model)

    def now(self, cycle):
        return now(cycle) - NOW_STEP * sum(1 for held in self.held_now if held <= cycle)


class Result:
    def __init__(self, case, model):
        self.model = model
        by_tag = {packet.tag: packet for packet in model.packets}
        self.packets = [by_tag.get(tag) for tag in case.tags]

    def verdicts(self):
        found = {tag: ["-"] * (packet.received if packet else 0) for tag, packet in enumerate(self.packets)}
        for _, packet, index, code in self.model.verdicts:
            found[packet.tag][index] = LETTER[code]
        return ["".join(found[tag]) for tag in range(len(self.packets))]

    def outcomes(self):
        """(first, count, held) per packet, held only for a count above 0."""
        result = []
        for packet in self.packets:
            out = packet.outcome if packet else None
            if out is None:
                result.append(None)
            else:
                result.append((out["first"], out["count"], out["held"] if out["count"] else False))
        return result

    def stream(self):
        """Released runs in outcome order as (packet, first number, count, gap)."""
        return [(packet.tag, packet.first + out["first"], out["count"], out["gap"])
                for _, packet, out in self.model.outcomes if out["count"]]

    def outcome_cycles(self):
        return [packet.outcome and next(cycle for cycle, other, _ in self.model.outcomes if other is packet)
                for packet in self.packets]

    def records(self, cycles=False):
        result = []
        for cycle, _, fields in self.model.records:
            kind = {seq.KIND_GAP: GAP, seq.KIND_LOST: LOST, seq.KIND_REORDER: REORDER}[fields["kind"]]
            item = (kind, fields["seq_first"], fields["seq_last"],
                    fields["reason"] if kind == LOST else None, "ABR"[fields["line"]], fields["tq"])
            result.append(item + (cycle,) if cycles else item)
        return result

    def count(self, name):
        return self.model.counts[name]

    def skews(self):
        return [value for _, value in self.model.skews]


def show(result):
    return "\n".join(result.model.trace_lines)


def check(got, want, result):
    assert got == want, "got %s, worked %s\n%s" % (got, want, show(result))


# FIRST ARRIVAL
def test_copies_first_arrival():
    case = Case()
    case.pkt("A", 10, 3, 0, [1, 2, 3])
    case.pkt("B", 10, 3, 1, [5, 6, 7])
    result = case.run()
    check(result.verdicts(), ["DDD", "UUU"], result)
    check(result.outcomes(), [(0, 3, False), (0, 0, False)], result)
    check(result.records(), [], result)
    check((result.count("DELIVERED"), result.count("DUPLICATE"), result.count("SESSIONS")), (3, 3, 1), result)
    check(result.skews(), [10], result)


def test_same_cycle_messages_line_order():
    # A, B and R start one range in three consecutive cycles, and each number arrives on all three in one
    # cycle. B's and R's starts do not see A's messages yet, so both are at the run and take entries.
    case = Case()
    case.pkt("A", 10, 2, 0, [3, 4])
    case.pkt("B", 10, 2, 1, [3, 4])
    case.pkt("R", 10, 2, 2, [3, 4])
    result = case.run()
    check(result.verdicts(), ["DD", "UU", "UU"], result)
    check(result.outcomes(), [(0, 2, False), (0, 0, False), (0, 0, False)], result)
    check((result.skews(), result.count("LATE_RECOV")), ([10], 0), result)

def test_b_overtakes_a_window0():
    # A's port is slower: B receives 11-13 first. B's next packet starts at 14 while A's copy (the head)
    # still arrives; it is carried on from E without a gap, so it is not early even with window 0.
    case = Case(window=0)
    case.pkt("A", 10, 4, 0, [2, 6, 10, 14])
    case.pkt("B", 10, 4, 1, [2, 3, 4, 5])
    case.pkt("B", 14, 2, 7, [8, 9])
    result = case.run()
    check(result.verdicts(), ["DUUU", "UDDD", "DD"], result)
    check(result.outcomes(), [(0, 4, False), (0, 0, False), (0, 2, False)], result)
    check(result.stream(), [(0, 10, 4, False), (2, 14, 2, False)], result)
    check(result.outcome_cycles(), [24, 28, 27], result)
    check(result.records(), [], result)


def test_a_truncated_b_intact():
    case = Case()
    case.pkt("A", 10, 4, 0, [2, 3])
    case.pkt("B", 10, 4, 1, [5, 6, 7, 8])
    result = case.run()
    check(result.verdicts(), ["DD", "UUDD"], result)
    check(result.stream(), [(0, 10, 2, False), (1, 12, 2, False)], result)
    check(result.records(), [], result)


def test_head_that_received_nothing_is_freed():
    # B started first, so its copy is the head and A's waits behind it. A receives every number first,
    # so B's END makes it void, and the release step passes it and then releases A's copy.
    case = Case()
    case.pkt("B", 10, 2, 0, [5, 6])
    case.pkt("A", 10, 2, 1, [2, 3])
    result = case.run()
    check(result.verdicts(), ["UU", "DD"], result)
    check(result.outcomes(), [(0, 0, False), (0, 2, False)], result)
    check(result.outcome_cycles(), [13, 16], result)
    check(result.skews(), [-10], result)


# HELD PACKETS AND HOLES
def test_held_then_filled():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 3, 1, 5, [6])
    case.pkt("B", 2, 1, 10, [11])
    result = case.run()
    check(result.verdicts(), ["D", "H", "D"], result)
    check(result.outcomes(), [(0, 1, False), (0, 1, True), (0, 1, False)], result)
    check(result.stream(), [(0, 1, 1, False), (2, 2, 1, False), (1, 3, 1, False)], result)
    check(result.outcome_cycles(), [11, 24, 21], result)
    check((result.records(), result.count("HELD")), ([], 1), result)


def test_timeouts_gap_then_lost():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 2, 10, [11, 12])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 2, 3, None, "A", 1100, 50),
                                        (LOST, 2, 3, TIMEOUT, "A", 1100, 93)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 4, 2, True)], result)
    check(result.outcomes()[1], (0, 2, True), result)


def test_fill_between_timeouts_keeps_gap():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 2, 10, [11, 12])
    case.pkt("R", 2, 2, 60, [61, 62])
    result = case.run()
    check(result.verdicts(), ["D", "HH", "DD"], result)
    check(result.records(), [(GAP, 2, 3, None, "A", 1100)], result)
    check(result.stream(), [(0, 1, 1, False), (2, 2, 2, False), (1, 4, 2, False)], result)


def test_partial_fill_keeps_reported_state():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 2, 10, [11, 12])
    case.pkt("R", 2, 1, 60, [61])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 2, 3, None, "A", 1100, 50),
                                        (LOST, 3, 3, TIMEOUT, "A", 1100, 93)], result)
    check(result.stream(), [(0, 1, 1, False), (2, 2, 1, False), (1, 4, 2, True)], result)


def test_heartbeat_below_head():
    case = Case()
    case.pkt("A", 100, 1, 0, [1])
    case.hb("B", 153, 10)
    case.pkt("A", 206, 3, 20, [21, 22, 23])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 101, 152, None, "B", 1100, 50),
                                        (LOST, 101, 152, TIMEOUT, "B", 1100, 93),
                                        (GAP, 153, 205, None, "A", 1200, 94),
                                        (LOST, 153, 205, TIMEOUT, "A", 1200, 103)], result)
    check(result.stream(), [(0, 100, 1, False), (1, 206, 3, True)], result)
    check(result.outcome_cycles()[1], 106, result)


def test_heartbeat_2_30_ahead():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.hb("A", 2 + (1 << 30), 10)
    case.hb("B", 2 + (1 << 31), 20)
    case.pkt("A", 2 + (1 << 30), 1, 100, [101])
    result = case.run()
    check(result.records(), [(GAP, 2, 1 + (1 << 30), None, "A", 1100),
                             (LOST, 2, 1 + (1 << 30), TIMEOUT, "A", 1100)], result)
    check(result.verdicts(), ["D", "D"], result)
    check(result.stream(), [(0, 1, 1, False), (1, 2 + (1 << 30), 1, True)], result)
    check(result.count("STALE"), 1, result)


def test_truncated_head_reveals_at_its_end():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 2, 3, 10, [11])
    case.pkt("B", 5, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "D", "H"], result)
    check(result.records(cycles=True), [(GAP, 3, 4, None, "A", 1100, 52),
                                        (LOST, 3, 4, TIMEOUT, "A", 1100, 95)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 2, 1, False), (2, 5, 1, True)], result)


def test_entry_above_earlier_than_truncation():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 5, 1, 5, [6])
    case.pkt("A", 2, 3, 10, [11])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 3, 4, None, "B", 1050, 45),
                                        (LOST, 3, 4, TIMEOUT, "B", 1050, 88)], result)


def test_hole_age_on_now_not_packet_time():
    # B's packet time lies far in the past; the hole still ages from now at its PKT, and the records
    # carry the packet time.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 4, 1, 10, [11], tq=5)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 2, 3, None, "B", 5, 50),
                                        (LOST, 2, 3, TIMEOUT, "B", 5, 93)], result)


def test_timeouts_zero_declare_at_once():
    # The early packet is held in its start cycle, and its hole is declared in the next cycle's timeout
    # step, after its message got HELD.
    case = Case(reorder_ns=0, recover_ns=0)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.hb("A", 7, 20)
    case.pkt("A", 7, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "D"], result)
    check(result.records(cycles=True), [(GAP, 2, 3, None, "A", 1100, 14),
                                        (LOST, 2, 3, IMMEDIATE, "A", 1100, 17),
                                        (GAP, 5, 6, None, "A", 1200, 24),
                                        (LOST, 5, 6, IMMEDIATE, "A", 1200, 27)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 4, 1, True), (2, 7, 1, True)], result)
    check(result.outcomes()[1], (0, 1, True), result)
    check(result.count("HELD"), 1, result)


# WINDOW
def test_window0_early_packet():
    case = Case(window=0)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    result = case.run()
    check(result.verdicts(), ["D", "D"], result)
    check(result.records(), [(GAP, 2, 3, None, "A", 1100), (LOST, 2, 3, WINDOW, "A", 1100)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 4, 1, True)], result)


def test_window_full_below_held():
    case = Case(window=1)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 102, 1, 10, [11])
    case.pkt("A", 101, 1, 20, [21])
    case.pkt("B", 100, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "D", "U"], result)
    check(result.records(), [(GAP, 100, 100, None, "A", 1100), (LOST, 100, 100, WINDOW, "A", 1100)], result)
    check(result.stream(), [(0, 99, 1, False), (2, 101, 1, True), (1, 102, 1, False)], result)
    check(result.outcomes()[3], (0, 0, False), result)


def test_window_full_above_ended_head():
    case = Case(window=1)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 102, 1, 10, [11])
    case.pkt("A", 104, 1, 20, [21])
    case.pkt("B", 103, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "D"], result)
    check(result.records(), [(GAP, 100, 101, None, "A", 1100), (LOST, 100, 101, WINDOW, "A", 1100)], result)
    check(result.stream(), [(0, 99, 1, False), (1, 102, 1, True), (3, 103, 1, False), (2, 104, 1, False)],
          result)
    check(result.outcome_cycles(), [11, 28, 44, 41], result)
    check(result.count("HELD"), 2, result)


def test_loss_dropped_for_packet_at_run():
    # A's 5-7 takes a ready entry in 14, two cycles before R's window-full start, which therefore does not see
    # it arriving and posts the loss 6-7 below B's held 10. At its R stage in 17 A's END is not decided, so the
    # loss is dropped, R's 8-9 stays at the run and A delivers 6-7 itself.
    case = Case(window=1)
    case.pkt("A", 4, 1, 0, [1])
    case.pkt("B", 10, 1, 3, [4])
    case.pkt("A", 5, 3, 10, [12, 20, 22])
    case.pkt("R", 8, 2, 12, [14, 15])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DDD", "DD"], result)
    check(result.records(), [], result)
    check(result.stream(), [(0, 4, 1, False), (2, 5, 3, False), (3, 8, 2, False), (1, 10, 1, False)], result)


def test_loss_held_by_ready_early_entry():
    # R's 7 reveals the hole 2-6, whose loss is posted to 6 in 86. A's 3-6 took an early entry in 84 and B's 2
    # makes it ready, so at the R stage in 87 R + 1 is 3, A starts there and its END is not decided. The loss is
    # dropped, A's 5-6 still arrive and its release streams 3-6 with no lost record over them.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("R", 7, 1, 3, [4])
    case.pkt("A", 3, 4, 80, [81, 82, 84, 85])
    case.pkt("B", 2, 1, 81, [82])
    result = case.run()
    check(result.verdicts(), ["D", "H", "HHHH", "D"], result)
    check(result.records(), [(GAP, 2, 6, None, "R", 1030)], result)
    check(result.stream(), [(0, 1, 1, False), (3, 2, 1, False), (2, 3, 4, False), (1, 7, 1, False)], result)
    check(result.count("LOST"), 0, result)


def test_window_full_above_ended_l_with_packet_at_run():
    # As above with B's 8 held and ended: R's 12 lies above L, and A's 5-7 at the run announces numbers above R,
    # so R's packet is a reorder drop and nothing is declared.
    case = Case(window=1)
    case.pkt("A", 4, 1, 0, [1])
    case.pkt("B", 8, 1, 3, [4])
    case.pkt("A", 5, 3, 10, [12, 20, 22])
    case.pkt("R", 12, 1, 12, [14])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DDD", "X"], result)
    check(result.records(), [(REORDER, 12, 1, None, "R", 1120)], result)
    check(result.stream(), [(0, 4, 1, False), (2, 5, 3, False), (1, 8, 1, False)], result)
    check(result.count("REORDER"), 1, result)


def test_window_full_head_arriving_reorder_drop():
    case = Case(window=1)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 102, 2, 10, [11, 40])
    case.pkt("B", 104, 1, 20, [21])
    case.pkt("R", 100, 2, 45, [46, 47])
    result = case.run()
    check(result.verdicts(), ["D", "HH", "X", "DD"], result)
    check(result.records(), [(REORDER, 104, 1, None, "B", 1200)], result)
    check(result.model.records[0][2]["port"], 1, result)
    check(result.outcomes(), [(0, 1, False), (0, 2, True), (0, 0, False), (0, 2, False)], result)
    check(result.outcome_cycles()[2], 28, result)
    check(result.count("REORDER"), 1, result)


def test_window_full_with_carrier_reorder_drop():
    case = Case(window=1)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 103, 1, 10, [11])
    case.pkt("B", 100, 2, 20, [21, 60])
    case.pkt("A", 106, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "X"], result)
    check(result.records(cycles=True), [(REORDER, 106, 1, None, "A", 1300, 34),
                                        (GAP, 102, 102, None, "A", 1100, 67),
                                        (LOST, 102, 102, TIMEOUT, "A", 1100, 93)], result)
    check(result.stream(), [(0, 99, 1, False), (2, 100, 2, False), (1, 103, 1, True)], result)


def test_copies_of_held_window1():
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 3, 10, [11, 12, 13])
    case.pkt("B", 4, 3, 12, [15, 16, 17])
    case.pkt("R", 2, 2, 20, [21, 22])
    result = case.run()
    check(result.verdicts(), ["D", "HHH", "UUU", "DD"], result)
    check(result.outcomes(), [(0, 1, False), (0, 3, True), (0, 0, False), (0, 2, False)], result)
    check(result.outcome_cycles()[2], 25, result)
    check((result.count("HELD"), result.count("REORDER")), (2, 0), result)


def test_copies_of_held_window2():
    # B's copy overtakes A's and takes no slot, so A's 4 and R's 8 take the two slots. R's 9 is decided
    # while the slots still count 4, which B's 2-3 has just made ready, and finds the window full while A's
    # copy still arrives. R's 10 comes late enough to see the slot free, and 9 is lost.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 3, 10, [11, 30, 31])
    case.pkt("B", 4, 3, 12, [13, 14, 15])
    case.pkt("R", 8, 1, 14, [15])
    case.pkt("B", 2, 2, 20, [21, 22])
    case.pkt("R", 9, 1, 24, [25])
    case.pkt("R", 10, 1, 29, [30])
    case.pkt("B", 7, 1, 35, [36])
    result = case.run()
    check(result.verdicts(), ["D", "HUU", "UHH", "H", "DD", "X", "H", "D"], result)
    check(result.stream(), [(0, 1, 1, False), (4, 2, 2, False), (1, 4, 3, False), (7, 7, 1, False),
                            (3, 8, 1, False), (6, 10, 1, True)], result)
    check(result.outcomes()[2], (0, 0, False), result)
    check(result.outcome_cycles()[2], 44, result)
    check(result.records(cycles=True), [(REORDER, 9, 1, None, "R", 1240, 28), (GAP, 9, 9, None, "R", 1290, 69),
                                        (LOST, 9, 9, TIMEOUT, "R", 1290, 112)], result)
    check(result.count("HELD"), 4, result)


def test_quota_refusal_declares_below_held():
    case = Case(window=2)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 102, 1, 10, [11])
    case.refused("B", 105, 2, 20)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 100, 101, None, "A", 1100, 25),
                                        (LOST, 100, 101, QUOTA, "A", 1100, 25)], result)
    check(result.stream(), [(0, 99, 1, False), (1, 102, 1, True)], result)
    check(result.outcome_cycles()[1], 28, result)



def test_two_window_losses_one_cycle():
    # B's 9 and R's 6 find the window full in consecutive cycles. B's 9 declares 2 lost and takes a slot.
    # R's 6 still sees 3 as L and posts a loss up to 2, which is empty when applied, and is held. A's 8 later
    # declares 4 lost, and B's copy of 6-7 is then a duplicate packet.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 5, 1, 6, [7])
    case.pkt("B", 9, 1, 20, [21])
    case.pkt("R", 6, 2, 21, [22, 23])
    case.pkt("A", 8, 1, 30, [31])
    case.pkt("B", 6, 2, 40, [41, 42])
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "H", "HH", "H", "UU"], result)
    check(result.records(), [(GAP, 2, 2, None, "B", 1030), (LOST, 2, 2, WINDOW, "B", 1030),
                             (GAP, 4, 4, None, "A", 1060), (LOST, 4, 4, WINDOW, "A", 1060)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 3, 1, True), (2, 5, 1, True), (4, 6, 2, False),
                            (5, 8, 1, False), (3, 9, 1, False)], result)

def test_refused_after_window_loss_same_cycle():
    # A's window-full loss declares 2, and B's REFUSED in the next cycle still sees L at 3. Its loss is
    # applied after R has moved over 3, so it is empty and the hole at 4 times out.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 5, 1, 20, [21])
    case.refused("B", 7, 1, 21)
    result = case.run()
    check(result.verdicts(), ["D", "H", "H"], result)
    check(result.records(cycles=True), [(GAP, 2, 2, None, "B", 1030, 25), (LOST, 2, 2, WINDOW, "B", 1030, 25),
                                        (GAP, 4, 4, None, "A", 1200, 60), (LOST, 4, 4, TIMEOUT, "A", 1200, 103)],
          result)

def test_window_loss_frees_slot_for_later_line():
    # A's 4 declares 2 lost above B's ended 3 and is held in 3's slot, though its numbers follow 3, because
    # the decision does not see R move. B's 7 in the next cycle still counts 3's slot, finds the window full
    # above 3 and is held as well, with an empty loss.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 4, 2, 20, [21, 22])
    case.pkt("B", 7, 1, 21, [22])
    case.pkt("R", 6, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "HH", "H", "D"], result)
    check(result.records(), [(GAP, 2, 2, None, "B", 1030), (LOST, 2, 2, WINDOW, "B", 1030)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 3, 1, True), (2, 4, 2, False), (4, 6, 1, False),
                            (3, 7, 1, False)], result)
    check((result.count("HELD"), result.count("REORDER")), (3, 0), result)


# RECOVERY LINE

def test_late_recovery():
    case = Case()
    case.pkt("A", 1, 3, 0, [1, 2, 3])
    case.pkt("R", 1, 2, 10, [11, 12])
    case.pkt("R", 3, 2, 20, [21, 22])
    result = case.run()
    check(result.verdicts(), ["DDD", "UU", "UD"], result)
    check(result.outcomes(), [(0, 3, False), (0, 0, False), (1, 1, False)], result)
    check(result.count("LATE_RECOV"), 1, result)


def test_recovery_across_four_held():
    case = Case(window=4)
    case.pkt("A", 1, 1, 0, [1])
    for position, first in enumerate((5, 8, 11, 14)):
        case.pkt("A", first, 1, 10 + 5 * position, [11 + 5 * position])
    case.pkt("R", 2, 14, 30, list(range(31, 45)))
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "H", "H", "DDDUDDUDDUDDUD"], result)
    check(result.outcomes(), [(0, 1, False)] + [(0, 0, False)] * 4 + [(0, 14, False)], result)
    check(result.outcome_cycles()[1:], [57, 58, 59, 60, 54], result)
    check((result.records(), result.count("HELD")), ([], 4), result)


def test_recovery_across_alternate_held():
    case = Case(window=4)
    case.pkt("A", 1, 1, 0, [1])
    for position, first in enumerate((3, 5, 7, 9)):
        case.pkt("A", first, 1, 10 + 5 * position, [11 + 5 * position])
    case.pkt("R", 2, 9, 30, list(range(31, 40)))
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "H", "H", "DUDUDUDUD"], result)
    check(result.stream(), [(0, 1, 1, False), (5, 2, 9, False)], result)


# MEETING REQUESTS
def test_loss_and_start_in_one_cycle():
    # The lost timeout of 2-5 and the start of 4-7 fall in cycle 90: the timeout goes first.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.hb("B", 6, 10)
    case.pkt("A", 4, 4, 90, [91, 92, 93, 94])
    result = case.run()
    check(result.verdicts(), ["D", "UUDD"], result)
    check(result.records(), [(GAP, 2, 5, None, "B", 1100), (LOST, 2, 5, TIMEOUT, "B", 1100)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 6, 2, True)], result)


def test_loss_in_cycle_of_first_message():
    # The lost timeout of 2-5 asks for its loss in cycle 90. A's start of port cycle 88 takes the engine in
    # 92, so the loss is decided in 93 and applied in 94, after A's message 4 of port cycle 89: it stops
    # below 4 and takes only 2-3.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.hb("B", 6, 10)
    case.pkt("A", 4, 4, 88, [89, 90, 91, 92])
    result = case.run()
    check(result.verdicts(), ["D", "HHHH"], result)
    check(result.records(cycles=True), [(GAP, 2, 5, None, "B", 1100, 50),
                                        (LOST, 2, 3, TIMEOUT, "B", 1100, 94)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 4, 4, True)], result)


def test_three_starts_one_cycle():
    # The three starts come in consecutive cycles. R's 5 is decided before any message of 2-3 has reached
    # R, so it is early and held; B's 4 starts after 3 is in R and is at the run.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 2, 2, 10, [12, 13])
    case.pkt("B", 2, 2, 11, [12, 13])
    case.pkt("R", 5, 1, 12, [13])
    case.pkt("B", 4, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "DD", "UU", "H", "D"], result)
    check(result.stream(), [(0, 1, 1, False), (1, 2, 2, False), (4, 4, 1, False), (3, 5, 1, False)], result)
    check(result.outcomes()[2], (0, 0, False), result)
    check((result.skews(), result.count("HELD")), ([10], 1), result)

def test_release_and_start_one_cycle():
    # B's END of port cycle 23 is decided in 29, and the release step releases 2-3 in 32. R's start is
    # decided in that cycle and does not depend on the release: 4 became ready when B received 3, so the
    # only slot is free.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 2, 2, 20, [21, 22])
    case.pkt("R", 7, 1, 28, [29])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "H"], result)
    check(result.records(cycles=True), [(GAP, 5, 6, None, "R", 1280, 68),
                                        (LOST, 5, 6, TIMEOUT, "R", 1280, 111)], result)
    check(result.outcome_cycles(), [11, 35, 32, 114], result)


def test_start_after_release():
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 2, 2, 20, [21, 22])
    case.pkt("R", 7, 1, 29, [30])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "H"], result)
    check(result.records(cycles=True), [(GAP, 5, 6, None, "R", 1290, 69),
                                        (LOST, 5, 6, TIMEOUT, "R", 1290, 112)], result)
    check(result.outcome_cycles(), [11, 35, 32, 115], result)


def test_session_past_2_32():
    base = (1 << 32) - 2
    case = Case()
    case.pkt("A", base, 1, 0, [1])
    case.pkt("A", base + 3, 2, 10, [11, 12])
    case.pkt("B", base + 1, 2, 20, [21, 22])
    result = case.run()
    check(result.verdicts(), ["D", "HH", "DD"], result)
    check(result.stream(), [(0, base, 1, False), (2, base + 1, 2, False), (1, base + 3, 2, False)], result)
    check(result.records(), [], result)


# SESSIONS
def test_session_drain_then_flush():
    # A moves to S2 while B still carries S1 and brings 14-15, which A lost; the drain keeps S1 open.
    case = Case(drain_ns=50, silence_ns=10000)
    case.pkt("A", 10, 2, 0, [1, 2], session=1)
    case.pkt("A", 12, 2, 5, [6, 7], session=1)
    case.pkt("A", 1, 2, 10, [11, 12], session=2)
    case.pkt("B", 12, 2, 12, [13, 14], session=1)
    case.pkt("B", 14, 2, 16, [17, 18], session=1)
    case.pkt("B", 1, 2, 22, [23, 24], session=2)
    case.pkt("B", 16, 1, 40, [41], session=1)
    result = case.run()
    check(result.verdicts(), ["DD", "DD", "DD", "UU", "DD", "UU", "X"], result)
    check(result.skews(), [70, 120], result)
    check(result.stream(), [(0, 10, 2, False), (1, 12, 2, False), (4, 14, 2, False), (2, 1, 2, False)], result)
    check(result.outcome_cycles(), [13, 18, 38, 21, 28, 31, 48], result)
    check((result.records(), result.count("SESSIONS"), result.count("STALE")), ([], 2, 1), result)


def test_flush_declares_heartbeat_hole():
    case = Case()
    case.pkt("A", 999, 1, 0, [1], session=1)
    case.hb("A", 1053, 10, session=1)
    case.pkt("A", 1, 1, 60, [61], session=2)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 1000, 1052, None, "A", 1100, 50),
                                        (LOST, 1000, 1052, SESSION, "A", 1100, 66)], result)
    check(result.stream(), [(0, 999, 1, False), (1, 1, 1, True)], result)
    check(result.outcome_cycles()[1], 72, result)


def test_takeback_restores_e_above_2_31():
    first = 3000000000
    case = Case(silence_ns=100)
    case.pkt("A", first, 2, 0, [1, 2], session=1)
    case.pkt("B", 1, 1, 10, [11], session=2)
    case.pkt("A", first + 2, 1, 20, [21], session=1)
    case.pkt("A", first + 3, 2, 60, [61, 62], session=1)
    result = case.run()
    check(result.verdicts(), ["DD", "D", "X", "HH"], result)
    check(result.records(), [(GAP, first + 2, first + 2, None, "A", 1600),
                             (LOST, first + 2, first + 2, TIMEOUT, "A", 1600)], result)
    check(result.stream(), [(0, first, 2, False), (1, 1, 1, False), (3, first + 3, 2, True)], result)
    check((result.count("SESSIONS"), result.count("STALE")), (3, 1), result)


def test_drain_end_meets_old_session_start():
    case = Case(drain_ns=50, silence_ns=10000)
    case.pkt("A", 1, 1, 0, [1], session=1)
    case.pkt("A", 1, 1, 10, [11], session=2)
    case.pkt("B", 2, 1, 30, [31], session=1)
    result = case.run()
    check(result.verdicts(), ["D", "D", "X"], result)
    check((result.outcomes()[2], result.count("STALE")), ((0, 0, False), 1), result)


def test_drain_end_cuts_arriving_packet():
    case = Case(drain_ns=50, silence_ns=10000)
    case.pkt("A", 1, 1, 0, [1], session=1)
    case.pkt("A", 1, 1, 10, [11], session=2)
    case.pkt("B", 2, 2, 29, [30, 31])
    result = case.run()
    check(result.verdicts(), ["D", "D", "DX"], result)
    check(result.records(cycles=True), [(GAP, 3, 3, None, "B", 1290, 36), (LOST, 3, 3, SESSION, "B", 1290, 40)],
          result)
    check(result.stream(), [(0, 1, 1, False), (2, 2, 1, False), (1, 1, 1, True)], result)
    check(result.outcome_cycles(), [11, 48, 39], result)


def test_drain_cut_announced_end():
    # A and B carry S1 and A moves to S2 in 12, so the drain of 50 ns ends in 32 and B's 3-10 is cut after the
    # messages of port cycle 30 (3-7). Its cut is decided in 36 and raises S1's mark to 11 with the time of port
    # cycle 30 and B's packet time. The flush sends the gap 8-10 at once, releases 3-7 in 39 and declares
    # 8-10 lost, so E skips to 11 and S2's first release carries the gap marker.
    case = Case(drain_ns=50, silence_ns=10000)
    case.pkt("A", 1, 2, 0, [1, 2], session=1)
    case.pkt("B", 1, 2, 1, [3, 4], session=1)
    case.pkt("A", 1, 1, 10, [11], session=2)
    case.pkt("B", 3, 8, 20, [21, 23, 25, 27, 29, 31, 33, 35], session=1)
    result = case.run()
    check(result.verdicts(), ["DD", "UU", "D", "DDDDDXXX"], result)
    check(result.records(cycles=True), [(GAP, 8, 10, None, "B", 1200, 36), (LOST, 8, 10, SESSION, "B", 1200, 39)],
          result)
    check(result.stream(), [(0, 1, 2, False), (3, 3, 5, False), (2, 1, 1, True)], result)
    check(result.outcomes(), [(0, 2, False), (0, 0, False), (0, 1, False), (0, 5, False)], result)
    check(result.outcome_cycles(), [12, 11, 48, 39], result)
    check(result.packets[3].outcome["trunc"], False, result)
    check((result.count("SESSIONS"), result.count("GAPS"), result.count("LOST"), result.count("STALE")),
          (2, 1, 1, 0), result)
    streamed = [number for tag, first, count, _ in result.stream() if tag != 2 for number in range(first, first + count)]
    lost = [number for kind, first, last, *_ in result.records() if kind == LOST for number in range(first, last + 1)]
    check(sorted(streamed + lost), list(range(1, 11)), result)


def test_cut_end_gives_nothing_else():
    # B's 3-10 is cut after 3-7 as above, and its truncated END of port cycle 40 (seven messages) changes
    # neither its count nor its TRUNC flag and makes no second outcome. R's held 8-9 has received nothing by
    # the cut, so its cut in 37 frees it, and its count-0 outcome leaves at the decision of its END of port
    # cycle 50, in 56. The hole opens only when R's entry leaves, and its reveal is B's cut.
    case = Case(drain_ns=50, silence_ns=10000)
    case.pkt("A", 1, 2, 0, [1, 2], session=1)
    case.pkt("A", 1, 1, 10, [11], session=2)
    case.pkt("B", 3, 8, 20, [21, 23, 25, 27, 29, 31, 33], end=40, session=1)
    case.pkt("R", 8, 2, 26, [31, 32], end=50, session=1)
    result = case.run()
    check(result.verdicts(), ["DD", "D", "DDDDDXX", "XX"], result)
    check(result.outcomes(), [(0, 2, False), (0, 1, False), (0, 5, False), (0, 0, False)], result)
    check(result.outcome_cycles(), [12, 48, 39, 56], result)
    check([packet.end_decided for packet in result.packets[2:]], [46, 56], result)
    check([packet.outcome["trunc"] for packet in result.packets], [False] * 4, result)
    check(sorted(packet.tag for _, packet, _ in result.model.outcomes), [0, 1, 2, 3], result)
    check(result.records(cycles=True), [(GAP, 8, 10, None, "B", 1200, 37), (LOST, 8, 10, SESSION, "B", 1200, 40)],
          result)
    check((result.count("HELD"), result.count("GAPS"), result.count("LOST")), (1, 1, 1), result)


def test_cut_outcome_waits_for_end():
    # S2 opens on A and S1 changes the session a cycle later. The drain ends at B's session stage plus one,
    # in cycle 5, before A's first message of port cycle 4, so A's packet is cut with nothing received and
    # freed by its cut in 9. Its outcome of count 0 waits for A's END of port cycle 12, decided in 18. The
    # flush ends six cycles after the index shows the old context empty, and B's release does not wait for
    # A's END.
    case = Case(window=1, drain_ns=2)
    case.pkt("A", 1, 1, 1, [4], end=12, session=2)
    case.pkt("B", 1, 1, 2, [3], session=1)
    result = case.run()
    # A's cut raises S2's mark to 2, so the flush declares 1 lost and B's release carries the gap marker.
    check(result.verdicts(), ["X", "D"], result)
    check(result.outcomes(), [(0, 0, False), (0, 1, False)], result)
    check(result.outcome_cycles(), [18, 18], result)
    check(result.packets[0].end_decided, 18, result)
    check(result.stream(), [(1, 1, 1, True)], result)
    check(result.packets[0].outcome["trunc"], False, result)
    check(result.records(cycles=True), [(GAP, 1, 1, None, "A", 1010, 9), (LOST, 1, 1, SESSION, "A", 1010, 12)],
          result)
    check((result.count("SESSIONS"), result.count("STALE")), (2, 0), result)


# FEED DISABLE

def test_disable_and_enable():
    # The disable frees A's ended entry at once and abandons B's arriving one, which sends its outcome of
    # count 0 at its END; B's later messages get DROP.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 2, 3, 20, [21, 25, 29])
    case.control(24, False)
    case.control(40, True)
    case.pkt("A", 7, 1, 45, [46])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DXX", "D"], result)
    check(result.outcomes(), [(0, 1, False), (0, 0, False), (0, 0, False), (0, 1, False)], result)
    check(result.outcome_cycles(), [11, 24, 36, 56], result)
    check((result.records(), result.count("SESSIONS")), ([], 2), result)


# A/B SKEW
def skew_case(lead):
    case = Case(window=0)
    for number in range(1, 21):
        case.pkt("A", number, 1, 10 * number, [10 * number + 1])
        case.pkt("B", number, 1, 10 * number + 10 * lead + 5, [10 * number + 10 * lead + 6])
    return case.run()


def test_skew_history_depth():
    result = skew_case(7)
    check(result.skews(), [750] * 20, result)
    check(result.count("SKEW"), 20, result)
    # B's copies 9 to 12 find 16 newer starts ahead of A's: lagging copies without a sample, counted.
    result = skew_case(8)
    check(result.skews(), [850] * 16, result)
    check(result.count("SKEW"), 20, result)


def test_mark_and_entry_tie():
    # A's heartbeat and B's early packet start in consecutive cycles with now held, so they reveal the hole
    # at one time: the entry gives it.
    case = Case(held_now=(11,))
    case.pkt("A", 1, 1, 0, [1])
    case.hb("A", 5, 10)
    case.pkt("B", 7, 1, 11, [12])
    result = case.run()
    check(result.records(), [(GAP, 2, 4, None, "B", 1100), (LOST, 2, 4, TIMEOUT, "B", 1100),
                             (GAP, 5, 6, None, "B", 1100), (LOST, 5, 6, TIMEOUT, "B", 1100)], result)

def test_session_fault():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 2 + (1 << 31), 2, 10, [11, 12])
    case.pkt("A", 2, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "XX", "D"], result)
    check(result.outcomes()[1], (0, 0, False), result)
    check((result.count("STALE"), result.records()), (1, []), result)


def test_third_session_during_drain_is_stale():
    case = Case(drain_ns=100)
    case.pkt("A", 1, 1, 0, [1], session=1)
    case.pkt("A", 1, 1, 10, [11], session=2)
    case.pkt("B", 1, 1, 20, [21], session=3)
    case.pkt("B", 2, 1, 60, [61], session=3)
    result = case.run()
    # S3's second packet comes after S2's flush, so it changes the session again (E = START_SEQ = 1) and
    # is early. Its hole ages from cycle 60, but S3's timeouts wait for S2's drain to end at cycle 100.
    check(result.verdicts(), ["D", "D", "X", "H"], result)
    check((result.count("SESSIONS"), result.count("STALE")), (3, 1), result)
    check(result.stream(), [(0, 1, 1, False), (1, 1, 1, False), (3, 2, 1, True)], result)
    check(result.records(cycles=True), [(GAP, 1, 1, None, "B", 1600, 107),
                                        (LOST, 1, 1, TIMEOUT, "B", 1600, 143)], result)


def test_refused_starts_first_session():
    # A REFUSED event is the feed's first: the session starts at its number 5, so A's 7 is early.
    case = Case()
    case.refused("B", 5, 2, 0)
    case.pkt("A", 7, 1, 10, [11])
    result = case.run()
    check(result.verdicts(), ["H"], result)
    check(result.records(), [(GAP, 5, 6, None, "A", 1100), (LOST, 5, 6, TIMEOUT, "A", 1100)], result)
    check((result.count("SESSIONS"), result.count("STALE")), (1, 0), result)


# SEQUENCER STRUCTURE
def window64_case(recovery=True):
    # A's 3 to 66 are held behind the lost 2, each with B's copy three cycles later, which receives nothing
    # and is freed at its END. R's 2 comes after the 64th held packet.
    case = Case(window=64, reorder_ns=4000, recover_ns=4000)
    case.pkt("A", 1, 1, 0, [1])
    for number in range(64):
        start = 3 + 6 * number
        case.pkt("A", 3 + number, 1, start, [start + 1])
        case.pkt("B", 3 + number, 1, start + 3, [start + 4])
    if recovery:
        case.pkt("R", 2, 1, 404, [405])
    return case.run()


def test_v1_window64_full_with_copies():
    result = window64_case()
    check(result.verdicts(), ["D"] + ["H", "U"] * 64 + ["D"], result)
    check(result.outcomes(), [(0, 1, False)] + [(0, 1, True), (0, 0, False)] * 64 + [(0, 1, False)], result)
    check(result.stream(), [(0, 1, 1, False), (129, 2, 1, False)] + [(1 + 2 * number, 3 + number, 1, False)
                                                                    for number in range(64)], result)
    check((result.records(), result.count("HELD"), result.count("REORDER")), ([], 128, 0), result)
    # R's END of port cycle 406 is decided in 412, and the releases that follow each other come every
    # third cycle from 415.
    check([result.outcome_cycles()[129], result.outcome_cycles()[1], result.outcome_cycles()[127]],
          [415, 418, 607], result)


def test_v1_window64_full_without_recovery():
    result = window64_case(recovery=False)
    check(result.model.window_used(), 64, result)
    check((result.model.index_used(), result.count("REORDER")), (64, 0), result)


def test_index80_full():
    # 64 held packets at every third number and 16 recovery copies of the lowest that receive their second
    # number fill all 80 entries, and A's 2 at R + 1 is then a reorder drop.
    case = Case(window=64, reorder_ns=4000, recover_ns=4000)
    case.pkt("A", 1, 1, 0, [1])
    for number in range(64):
        start = 3 + 3 * number
        case.pkt("AB"[number % 2], 3 * (number + 1), 1, start, [start + 1])
    for number in range(16):
        start = 200 + 4 * number
        case.pkt("R", 3 * (number + 1), 2, start, [start + 1, start + 2])
    case.pkt("A", 2, 1, 300, [301])
    result = case.run()
    check(result.verdicts(), ["D"] + ["H"] * 64 + ["UH"] * 16 + ["X"], result)
    check(result.outcomes()[-1], (0, 0, False), result)
    check((result.model.index_used(), result.count("HELD"), result.count("REORDER")), (80, 80, 1), result)
    check(result.records(), [(REORDER, 2, 1, None, "A", 4000)], result)


def list_apart_case(recovery):
    # 64 held one-number packets at every second number from 3, each with B's copy, keep 64 intervals of
    # received numbers apart. R's 2 to 129 then receives the even numbers and streams the whole range.
    case = Case(window=64, reorder_ns=4000, recover_ns=4000)
    case.pkt("A", 1, 1, 0, [1])
    for number in range(64):
        start = 3 + 6 * number
        case.pkt("A", 3 + 2 * number, 1, start, [start + 1])
        case.pkt("B", 3 + 2 * number, 1, start + 3, [start + 4])
    if recovery:
        case.pkt("R", 2, 128, 404, list(range(405, 533)))
    return case.run()


def test_list_intervals_apart():
    result = list_apart_case(False)
    check(len(result.model.current.settled.spans), 65, result)
    result = list_apart_case(True)
    check(result.verdicts(), ["D"] + ["H", "U"] * 64 + ["DU" * 64], result)
    check(result.outcomes(), [(0, 1, False)] + [(0, 0, False)] * 128 + [(0, 128, False)], result)
    check(result.stream(), [(0, 1, 1, False), (129, 2, 128, False)], result)
    check(len(result.model.current.settled.spans), 1, result)


def test_v2_fill_releases_three():
    # R's 2 makes A's 3, B's 4 and A's 5 ready at once. R's END is decided in 28 and released in 31, and
    # the three held entries follow every third cycle.
    case = Case(window=4)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 3, 1, 3, [4])
    case.pkt("B", 4, 1, 6, [7])
    case.pkt("A", 5, 1, 9, [10])
    case.pkt("R", 2, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "H", "D"], result)
    check(result.outcome_cycles(), [11, 34, 37, 40, 31], result)
    check(result.stream(), [(0, 1, 1, False), (4, 2, 1, False), (1, 3, 1, False), (2, 4, 1, False),
                            (3, 5, 1, False)], result)


def test_start_and_three_ends():
    # A, B and R end copies of 2-3 in port cycle 9, so three ENDs are ready in 15. B's 5 of port cycle 11
    # is decided first in 15, and the ENDs follow in line order in 16, 17 and 18. A's 4 is at the run. A's 1
    # ends in port cycle 2, but the starts of B and R take the engine in 8 and 9, so its END is decided in 10.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 2, 2, 3, [4, 5], end=9)
    case.pkt("B", 2, 2, 4, [6, 7], end=9)
    case.pkt("R", 2, 2, 5, [7, 8], end=9)
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 5, 1, 11, [12])
    result = case.run()
    check(result.verdicts(), ["D", "DD", "UU", "UU", "D", "H"], result)
    check(result.outcome_cycles(), [13, 19, 17, 18, 22, 25], result)
    check(result.model.queue_peak, 3, result)


def line_rate_case():
    # Three lines of 69-byte frames at line rate on one feed, one frame every 10.9 cycles a line, for 10,000
    # cycles. A loses every 37th packet from the 5th and B delivers it; A and B lose every 101st from the
    # 50th and R delivers it.
    case = Case(window=64, reorder_ns=4000, recover_ns=4000)
    deliverers = []
    number = 0
    while 20 + (109 * number) // 10 + 6 < 10000:
        start = 20 + (109 * number) // 10
        lines = "R" if number % 101 == 50 else "BR" if number % 37 == 5 else "ABR"
        for offset, line in enumerate("ABR"):
            if line in lines:
                case.pkt(line, number + 1, 1, start + offset, [start + 3 + offset])
        deliverers.append(lines)
        number += 1
    return case.run(after=100), deliverers


def test_line_rate_three_lines():
    result, deliverers = line_rate_case()
    verdicts = [verdict for lines in deliverers for verdict in ["D"] + ["U"] * (len(lines) - 1)]
    check(result.verdicts(), verdicts, result)
    check((result.records(), result.count("REORDER"), result.count("HELD")), ([], 0, 0), result)
    check(all(packet.outcome is not None for packet in result.packets), True, result)
    check(result.model.queue_peak <= 5, True, result)
    check(all(cycle == msg_cycle + seq.LAT for cycle, msg_cycle in verdict_cycles(result)), True, result)


def verdict_cycles(result):
    """Each verdict's cycle with the port cycle of its MSG."""
    return [(cycle, packet.message_ports[index]) for cycle, packet, index, _ in result.model.verdicts]


def v3_case(offset, zero):
    # The hole 100-101 lies below A's held 102. Recovery W (100, count 2) sends its first message offset
    # cycles after the port cycle whose messages come just before the loss of the lost timeout.
    case = Case(reorder_ns=0 if zero else 100, recover_ns=0 if zero else 100)
    case.pkt("A", 99, 1, 0, [1])
    held = 30 if zero else 10
    case.pkt("A", 102, 1, held, [held + 1])
    first = (33 if zero else 89) + offset
    start = first - 1 if first - 1 != held else first - 2
    case.pkt("R", 100, 2, start, [first, first + 1])
    return case.run()


def test_v3_fill_at_loss():
    # Non-zero timeouts: the loss is asked for in 90, decided in 92 and applied in 93 after the messages of
    # port cycle 89, or a cycle later when W's start takes the engine in 92. Zero timeouts: the hole opens
    # at A's decision in 34 and its loss is applied in 37.
    for zero in (False, True):
        for offset in range(-6, 7):
            result = v3_case(offset, zero)
            filled = offset <= 0
            check(result.verdicts()[2], "DD" if filled else "UU", result)
            check(result.count("LATE_RECOV"), 0 if filled else 1, result)
            gap = [(GAP, 100, 101, None, "A", 1300 if zero else 1100)]
            if zero and offset <= -2:
                gap = []
            lost = [] if filled else [(LOST, 100, 101, IMMEDIATE if zero else TIMEOUT, "A", 1300 if zero else 1100)]
            check(result.records(), gap + lost, result)
            streamed = [number for packet, first, count, _ in result.stream() for number in range(first, first + count)]
            check(streamed, [99, 100, 101, 102] if filled else [99, 102], result)


def test_v4_drain_ends_early():
    # S1 is stuck at 2 with 3 to 6 held, and S2 runs on A at one packet every 11 cycles inside a drain of
    # 50 us. S2's 69th entry, decided in 783, leaves 7 of 80 free, so the drain ends in 785: 2 is lost with
    # reason session and no S2 packet is a reorder drop.
    case = Case(window=8, reorder_ns=20000, recover_ns=20000, drain_ns=50000, silence_ns=100000)
    case.pkt("A", 1, 1, 0, [1], session=1)
    for number in range(3, 7):
        case.pkt("A", number, 1, 3 * number - 6, [3 * number - 5], session=1)
    for number in range(1, 91):
        start = 20 + 11 * number
        case.pkt("A", number, 1, start, [start + 3], session=2)
    result = case.run()
    check(result.verdicts(), ["D"] + ["H"] * 4 + ["D"] * 90, result)
    check(result.records(cycles=True), [(GAP, 2, 2, None, "A", 1030, 785), (LOST, 2, 2, SESSION, "A", 1030, 788)],
          result)
    check((result.count("REORDER"), result.count("SESSIONS"), result.count("STALE")), (0, 2, 0), result)
    check([first for _, first, _, _ in result.stream()], [1, 3, 4, 5, 6] + list(range(1, 91)), result)


def test_v5_reveal_after_loss():
    # 10-12 is held at cycle 10 above the lost 6-9, and B's 20 at 210. 13-19 ages from B's start, so R's copy
    # at 400 fills it after its gap record and before its lost timeout.
    case = Case(reorder_ns=400, recover_ns=400)
    case.pkt("A", 5, 1, 0, [1])
    case.pkt("A", 10, 3, 10, [11, 12, 13])
    case.pkt("B", 20, 1, 210, [211])
    case.pkt("R", 13, 7, 400, list(range(401, 408)))
    result = case.run()
    check(result.verdicts(), ["D", "HHH", "H", "DDDDDDD"], result)
    check(result.records(cycles=True), [(GAP, 6, 9, None, "A", 1100, 170), (LOST, 6, 9, TIMEOUT, "A", 1100, 333),
                                        (GAP, 13, 19, None, "B", 3100, 370)], result)
    check(result.stream(), [(0, 5, 1, False), (1, 10, 3, True), (3, 13, 7, False), (2, 20, 1, False)], result)


def test_v5_straggler_below_mark():
    # B's heartbeat 120 at cycle 10 reveals 101-119, and the straggler 105-107 held at 100 cuts the hole to
    # 101-104, which still ages from the heartbeat. 108-119 is due at once when 101-104 is lost.
    case = Case(reorder_ns=400, recover_ns=400)
    case.pkt("A", 100, 1, 0, [1])
    case.hb("B", 120, 10)
    case.pkt("A", 105, 3, 100, [101, 102, 103])
    case.pkt("A", 120, 1, 400, [401])
    result = case.run()
    check(result.verdicts(), ["D", "HHH", "D"], result)
    check(result.records(cycles=True), [(GAP, 101, 104, None, "B", 1100, 170),
                                        (LOST, 101, 104, TIMEOUT, "B", 1100, 333),
                                        (GAP, 108, 119, None, "B", 1100, 334),
                                        (LOST, 108, 119, TIMEOUT, "B", 1100, 337)], result)
    check(result.stream(), [(0, 100, 1, False), (1, 105, 3, True), (2, 120, 1, True)], result)


def main():
    tests = [(name, test) for name, test in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, test in tests:
        try:
            test()
        except AssertionError as error:
            failed += 1
            print("FAIL %s: %s" % (name, str(error).splitlines()[0]))
    print("sequencer model: %d passed, %d failed" % (len(tests) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
