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

    def __init__(self, window=2, reorder_ns=100, recover_ns=100, start_seq=1, silence_ns=0, drain_ns=0):
        self.cfg = dict(window=window, reorder_to=reorder_ns, recover_to=recover_ns, start_seq=start_seq,
                        silence_to=silence_ns, drain_to=drain_ns)
        self.events = {}
        self.controls = {}
        self.tags = []
        self.last = 0

    def add(self, cycle, event):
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
        model = seq.SequencerModel(self.cfg)
        for cycle in range(self.last + after):
            if cycle in self.controls:
                model.set_enable(self.controls[cycle], cycle)
            model.step(cycle, now(cycle), self.events.get(cycle, []))
        return Result(self, model)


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
    # A, B and R start in one cycle with one range; each number arrives on all three in one cycle.
    case = Case()
    case.pkt("A", 10, 2, 0, [2, 3])
    case.pkt("B", 10, 2, 0, [2, 3])
    case.pkt("R", 10, 2, 0, [2, 3])
    result = case.run()
    check(result.verdicts(), ["DD", "UU", "UU"], result)
    check(result.outcomes(), [(0, 2, False), (0, 0, False), (0, 0, False)], result)
    check((result.skews(), result.count("LATE_RECOV")), ([0], 0), result)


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
    check(result.outcome_cycles(), [15, 16, 17], result)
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
    # so B's END frees it and A's copy is released in the same cycle.
    case = Case()
    case.pkt("B", 10, 2, 0, [5, 6])
    case.pkt("A", 10, 2, 1, [2, 3])
    result = case.run()
    check(result.verdicts(), ["UU", "DD"], result)
    check(result.outcomes(), [(0, 0, False), (0, 2, False)], result)
    check(result.outcome_cycles(), [7, 7], result)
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
    check(result.outcome_cycles(), [2, 13, 12], result)
    check((result.records(), result.count("HELD")), ([], 1), result)


def test_timeouts_gap_then_lost():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 2, 10, [11, 12])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 2, 3, None, "A", 1100, 50),
                                        (LOST, 2, 3, TIMEOUT, "A", 1100, 90)], result)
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
                                        (LOST, 3, 3, TIMEOUT, "A", 1100, 90)], result)
    check(result.stream(), [(0, 1, 1, False), (2, 2, 1, False), (1, 4, 2, True)], result)


def test_heartbeat_below_head():
    case = Case()
    case.pkt("A", 100, 1, 0, [1])
    case.hb("B", 153, 10)
    case.pkt("A", 206, 3, 20, [21, 22, 23])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 101, 152, None, "B", 1100, 50),
                                        (LOST, 101, 152, TIMEOUT, "B", 1100, 90),
                                        (GAP, 153, 205, None, "A", 1200, 90),
                                        (LOST, 153, 205, TIMEOUT, "A", 1200, 100)], result)
    check(result.stream(), [(0, 100, 1, False), (1, 206, 3, True)], result)
    check(result.outcome_cycles()[1], 100, result)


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
                                        (LOST, 3, 4, TIMEOUT, "A", 1100, 92)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 2, 1, False), (2, 5, 1, True)], result)


def test_entry_above_earlier_than_truncation():
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 5, 1, 5, [6])
    case.pkt("A", 2, 3, 10, [11])
    result = case.run()
    check(result.records(cycles=True), [(GAP, 3, 4, None, "B", 1050, 45),
                                        (LOST, 3, 4, TIMEOUT, "B", 1050, 85)], result)


def test_hole_age_on_now_not_packet_time():
    # B's packet time lies far in the past; the hole still ages from now at its PKT, and the records
    # carry the packet time.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 4, 1, 10, [11], tq=5)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 2, 3, None, "B", 5, 50),
                                        (LOST, 2, 3, TIMEOUT, "B", 5, 90)], result)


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
    check(result.records(cycles=True), [(GAP, 2, 3, None, "A", 1100, 11),
                                        (LOST, 2, 3, IMMEDIATE, "A", 1100, 11),
                                        (GAP, 5, 6, None, "A", 1200, 21),
                                        (LOST, 5, 6, IMMEDIATE, "A", 1200, 21)], result)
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
    check(result.outcome_cycles(), [2, 21, 33, 32], result)
    check(result.count("HELD"), 2, result)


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
    check(result.outcome_cycles()[2], 22, result)
    check(result.count("REORDER"), 1, result)


def test_window_full_with_carrier_reorder_drop():
    case = Case(window=1)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 103, 1, 10, [11])
    case.pkt("B", 100, 2, 20, [21, 60])
    case.pkt("A", 106, 1, 30, [31])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "X"], result)
    check(result.records(cycles=True), [(REORDER, 106, 1, None, "A", 1300, 30),
                                        (GAP, 102, 102, None, "A", 1100, 61),
                                        (LOST, 102, 102, TIMEOUT, "A", 1100, 90)], result)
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
    check(result.outcome_cycles()[2], 18, result)
    check((result.count("HELD"), result.count("REORDER")), (2, 0), result)


def test_copies_of_held_window2():
    # B's copy overtakes A's and takes no slot, so R's 8 and 9 take the two slots; R's 10 then finds the
    # window full while A's copy, ready since B filled 2-3, still arrives.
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
    check(result.verdicts(), ["D", "HUU", "UHH", "H", "DD", "H", "X", "D"], result)
    check(result.stream(), [(0, 1, 1, False), (4, 2, 2, False), (1, 4, 3, False), (7, 7, 1, False),
                            (3, 8, 1, False), (5, 9, 1, False)], result)
    check(result.outcomes()[2], (0, 0, False), result)
    check(result.outcome_cycles()[2], 33, result)
    check(result.records(), [(REORDER, 10, 1, None, "R", 1290)], result)
    check(result.count("HELD"), 4, result)


def test_quota_refusal_declares_below_held():
    case = Case(window=2)
    case.pkt("A", 99, 1, 0, [1])
    case.pkt("A", 102, 1, 10, [11])
    case.refused("B", 105, 2, 20)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 100, 101, None, "A", 1100, 20),
                                        (LOST, 100, 101, QUOTA, "A", 1100, 20)], result)
    check(result.stream(), [(0, 99, 1, False), (1, 102, 1, True)], result)
    check(result.outcome_cycles()[1], 21, result)



def test_two_window_losses_one_cycle():
    # B's 9 declares 2 lost and takes B's slot at 3, so R's 6 would need a second loss in the same cycle.
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 5, 1, 6, [7])
    case.pkt("B", 9, 1, 10, [11])
    case.pkt("R", 6, 2, 10, [11, 12])
    case.pkt("A", 8, 1, 20, [21])
    case.pkt("B", 6, 2, 30, [31, 32])
    result = case.run()
    check(result.verdicts(), ["D", "H", "H", "H", "XX", "H", "DD"], result)
    check(result.records(cycles=True), [(GAP, 2, 2, None, "B", 1030, 10), (LOST, 2, 2, WINDOW, "B", 1030, 10),
                                        (REORDER, 6, 2, None, "R", 1100, 10),
                                        (GAP, 4, 4, None, "A", 1060, 20), (LOST, 4, 4, WINDOW, "A", 1060, 20)],
          result)
    check(result.stream(), [(0, 1, 1, False), (1, 3, 1, True), (2, 5, 1, True), (6, 6, 2, False),
                            (5, 8, 1, False), (3, 9, 1, False)], result)


def test_refused_after_window_loss_same_cycle():
    # A's window-full loss comes first, so B's REFUSED would need a second loss and leaves the hole at 4.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 5, 1, 10, [11])
    case.refused("B", 7, 1, 10)
    result = case.run()
    check(result.verdicts(), ["D", "H", "H"], result)
    check(result.records(cycles=True), [(GAP, 2, 2, None, "B", 1030, 10), (LOST, 2, 2, WINDOW, "B", 1030, 10),
                                        (GAP, 4, 4, None, "A", 1100, 50), (LOST, 4, 4, TIMEOUT, "A", 1100, 90)],
          result)


def test_window_loss_frees_slot_for_later_line():
    # A's 4 makes B's 3 ready and takes no slot, so B's 7 in the same cycle finds the slot free.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("B", 3, 1, 3, [4])
    case.pkt("A", 4, 2, 10, [11, 12])
    case.pkt("B", 7, 1, 10, [11])
    case.pkt("R", 6, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "H", "D"], result)
    check(result.records(), [(GAP, 2, 2, None, "B", 1030), (LOST, 2, 2, WINDOW, "B", 1030)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 3, 1, True), (2, 4, 2, False), (4, 6, 1, False),
                            (3, 7, 1, False)], result)
    check((result.count("HELD"), result.count("REORDER")), (2, 0), result)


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
    check(result.outcome_cycles()[1:], [46, 47, 48, 49, 45], result)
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
    # 4-7 starts a cycle earlier and is held; the loss at 90 meets its message 4 and takes only 2-3.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.hb("B", 6, 10)
    case.pkt("A", 4, 4, 89, [90, 91, 92, 93])
    result = case.run()
    check(result.verdicts(), ["D", "HHHH"], result)
    check(result.records(cycles=True), [(GAP, 2, 5, None, "B", 1100, 50),
                                        (LOST, 2, 3, TIMEOUT, "B", 1100, 90)], result)
    check(result.stream(), [(0, 1, 1, False), (1, 4, 4, True)], result)


def test_three_starts_one_cycle():
    case = Case(window=2)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 2, 2, 10, [11, 12])
    case.pkt("B", 2, 2, 10, [11, 12])
    case.pkt("R", 5, 1, 10, [11])
    case.pkt("B", 4, 1, 20, [21])
    result = case.run()
    check(result.verdicts(), ["D", "DD", "UU", "H", "D"], result)
    check(result.stream(), [(0, 1, 1, False), (1, 2, 2, False), (4, 4, 1, False), (3, 5, 1, False)], result)
    check(result.outcomes()[2], (0, 0, False), result)
    check((result.skews(), result.count("HELD")), ([0], 1), result)


def test_release_and_start_one_cycle():
    # B's END releases 2-3 in cycle 23. R's start in that cycle does not depend on the release: 4 became
    # ready when B received 3, so the only slot is free.
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 2, 2, 20, [21, 22])
    case.pkt("R", 7, 1, 23, [24])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "H"], result)
    check(result.records(cycles=True), [(GAP, 5, 6, None, "R", 1230, 63),
                                        (LOST, 5, 6, TIMEOUT, "R", 1230, 103)], result)
    check(result.outcome_cycles(), [2, 24, 23, 103], result)


def test_start_after_release():
    case = Case(window=1)
    case.pkt("A", 1, 1, 0, [1])
    case.pkt("A", 4, 1, 10, [11])
    case.pkt("B", 2, 2, 20, [21, 22])
    case.pkt("R", 7, 1, 24, [25])
    result = case.run()
    check(result.verdicts(), ["D", "H", "DD", "H"], result)
    check(result.records(cycles=True), [(GAP, 5, 6, None, "R", 1240, 64),
                                        (LOST, 5, 6, TIMEOUT, "R", 1240, 104)], result)
    check(result.outcome_cycles(), [2, 24, 23, 104], result)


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
    check(result.outcome_cycles(), [3, 8, 31, 15, 19, 25, 42], result)
    check((result.records(), result.count("SESSIONS"), result.count("STALE")), ([], 2, 1), result)


def test_flush_declares_heartbeat_hole():
    case = Case()
    case.pkt("A", 999, 1, 0, [1], session=1)
    case.hb("A", 1053, 10, session=1)
    case.pkt("A", 1, 1, 60, [61], session=2)
    result = case.run()
    check(result.records(cycles=True), [(GAP, 1000, 1052, None, "A", 1100, 50),
                                        (LOST, 1000, 1052, SESSION, "A", 1100, 61)], result)
    check(result.stream(), [(0, 999, 1, False), (1, 1, 1, True)], result)
    check(result.outcome_cycles()[1], 63, result)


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
    check(result.stream(), [(0, 1, 1, False), (2, 2, 1, False), (1, 1, 1, False)], result)
    check(result.outcome_cycles(), [2, 32, 30], result)


def test_cut_outcome_waits_for_end():
    # S2 opens first and S1 changes the session in the same cycle. The drain ends in cycle 2, before A's
    # first message, so A's packet is cut with nothing received and passed by the flush. Its outcome of
    # count 0 waits for A's END in cycle 12, and the flush and B's release do not wait for it.
    case = Case(window=1, drain_ns=2)
    case.pkt("A", 1, 1, 1, [3], end=12, session=2)
    case.pkt("B", 1, 1, 1, [2], session=1)
    result = case.run()
    check(result.verdicts(), ["X", "D"], result)
    check(result.outcomes(), [(0, 0, False), (0, 1, False)], result)
    check(result.outcome_cycles(), [12, 4], result)
    check(result.stream(), [(1, 1, 1, False)], result)
    check(result.packets[0].outcome["trunc"], False, result)
    check((result.records(), result.count("SESSIONS"), result.count("STALE")), ([], 2, 0), result)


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
    check(result.outcome_cycles(), [2, 24, 30, 47], result)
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
    # A's heartbeat and B's early packet in one cycle reveal the hole at one time: the entry gives it.
    case = Case()
    case.pkt("A", 1, 1, 0, [1])
    case.hb("A", 5, 10)
    case.pkt("B", 7, 1, 10, [11])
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
    check(result.records(cycles=True), [(GAP, 1, 1, None, "B", 1600, 101),
                                        (LOST, 1, 1, TIMEOUT, "B", 1600, 140)], result)


def test_refused_starts_first_session():
    # A REFUSED event is the feed's first: the session starts at its number 5, so A's 7 is early.
    case = Case()
    case.refused("B", 5, 2, 0)
    case.pkt("A", 7, 1, 10, [11])
    result = case.run()
    check(result.verdicts(), ["H"], result)
    check(result.records(), [(GAP, 5, 6, None, "A", 1100), (LOST, 5, 6, TIMEOUT, "A", 1100)], result)
    check((result.count("SESSIONS"), result.count("STALE")), (1, 0), result)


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
