#!/usr/bin/env python3
"""Sequencer traffic for the sequencer testbench, with expected results from the sequencer model."""

import argparse
import os
import random
import sys
from collections import Counter

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import atk_seq_model as seq  # noqa: E402
from atk_seq_model import LINE_A, LINE_B, LINE_R  # noqa: E402

FEED = 3
NOW0 = 0x0000_1000_0000_0000
NOW_STEP = 0x0002_9AAB
CYCLE_NS = 2.6042
MASK40 = (1 << 40) - 1
START_SEQ = 1
FIRST_SESSION_BASE = 100000
SILENCE_NS = 0xFFFFFFFF
KIND_PKT, KIND_MSG, KIND_END, KIND_REFUSED = 0, 1, 2, 3
KIND_NAMES = {KIND_PKT: "PKT", KIND_MSG: "MSG", KIND_END: "END", KIND_REFUSED: "REFUSED"}
MAX_PACKETS = 1000
# A line starts at most one packet or heartbeat every three cycles, and the feed one a cycle.
PKT_SPACING = 3
# A due record may leave up to this many cycles late, so no start, end or heartbeat may fall there.
RECORD_SLACK = 24
# The hole queue may lack room for a window-full or quota loss this many cycles after a loss that declared numbers.
LOSS_ROOM_CYCLES = 8
GAP, LOST, REORDER = 4, 5, 7
TIMEOUT, WINDOW, QUOTA, SESSION, IMMEDIATE = 0, 1, 2, 3, 4


def now_tq(cycle):
    return ((NOW0 + cycle * NOW_STEP) >> 14) & MASK40


def packet_time(packet):
    return (now_tq(packet.events[0][0]) + packet.line - packet.back) & MASK40


def cycles_of(ns):
    return int(ns / CYCLE_NS) + 1


def due(at, ns):
    """First cycle whose now_tq is 4 * ns past that of cycle at."""
    cycle = at
    while now_tq(cycle) - now_tq(at) < 4 * ns:
        cycle += 1
    return cycle


# CASES
# exact: the model's verdicts, outcomes, records, skews and counters are expected. Those cases keep their
# timeouts away from starts, ends and heartbeats (RECORD_SLACK), and the outcome port ready. The others
# are checked by the testbench's own rules only.
CASES = []
KINDS = []


def case_spec(name, window, reorder_ns, recover_ns, exact, seed, knobs):
    return dict(name=f"{name}_s{seed}", window=window, reorder_ns=reorder_ns, recover_ns=recover_ns, exact=exact,
                seed=seed, **knobs)


def case(name, window, reorder_ns, recover_ns, exact, seeds, **knobs):
    KINDS.append((name, window, reorder_ns, recover_ns, exact, knobs))
    for seed in seeds:
        CASES.append(case_spec(name, window, reorder_ns, recover_ns, exact, seed, knobs))


for size in (1, 2, 8, 64):
    case(f"exact_w{size}", size, 1000, 500, True, (1, 2, 3))
case("recover_only_w8", 8, 0, 500, False, (1,))
# B's copies of the old session's last packets arrive inside the drain.
case("exact_w8_session", 8, 1000, 500, True, (1, 2), sessions=2, drain_ns=300)
case("exact_w2_session", 2, 1000, 500, True, (3,), sessions=2, drain_ns=300)
# B sends the whole last burst of the old session inside the drain, after A's holes and held packets.
case("exact_w1_session_lag", 1, 1000, 500, True, (1, 2, 3), sessions=2, drain_ns=600, lag=True)
case("exact_w2_session_lag", 2, 1000, 500, True, (1, 2), sessions=2, drain_ns=600, lag=True)
# Two sessions taken back in turn, in short visits whose early packet sits at the distance from its session's
# first number of the other session's last L.
case("exact_w1_session_reuse", 1, 1000, 500, True, (1, 2, 3), pattern="reuse", drain_ns=200, silence_ns=100)
case("exact_w2_session_reuse", 2, 1000, 500, True, (1, 2), pattern="reuse", drain_ns=200, silence_ns=100)
for size in (1, 2, 8, 64):
    case(f"race_w{size}", size, 40, 40, False, (1, 2))
case("race_w8_session", 8, 60, 30, False, (1,), sessions=2, drain_ns=100)
# Packet times up to 200 cycles earlier than the PKT, so they fall with arrival order now and then, and
# recovery packets that span up to four of a burst's packets, over several held ones.
case("exact_w8_fall", 8, 1000, 500, True, (1, 2), fall=2000)
case("exact_w8_span", 8, 1000, 500, True, (1, 2), span=4, recovery=0.8)
# A's copy slow and truncated while B's overtakes it, and a recovery packet below A's held one.
case("exact_w8_takeover", 8, 1000, 500, True, (1, 2), pattern="takeover")
case("zero_w8", 8, 0, 0, False, (1, 2))
case("zero_w8_session", 8, 0, 0, False, (3,), sessions=2)
case("nowindow_timeouts", 0, 400, 400, False, (1,))
# Kinds that run at probe seeds only.
for size in (1, 2, 64):
    case(f"zero_w{size}", size, 0, 0, False, ())
case("exact_w64_session", 64, 1000, 500, True, (), sessions=2, drain_ns=300)
case("race_w2_session", 2, 60, 30, False, (), sessions=2, drain_ns=100)


def probe_cases(seeds):
    """Every random kind at the given seeds, in place of the suite's own seeds."""
    return [case_spec(name, window, reorder_ns, recover_ns, exact, seed, knobs)
            for seed in seeds for name, window, reorder_ns, recover_ns, exact, knobs in KINDS]


def seed_list(text):
    """Seeds as 101..120 or 101,105,107."""
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("..")
        seeds += range(int(low), int(high or low) + 1)
    return seeds


# DIRECTED CASES
# Short stimuli, one for each rule, meeting request and review row that random traffic seldom reaches.
# Lines of the text:
#   p LINE first count pkt_cycle msg_cycles|- [end=cycle] [tq=cycle] [s=session]
#   h LINE number cycle [s=session]
#   r LINE first count cycle [s=session]      (REFUSED)
#   c cycle enable                            (the feed's ENABLE from that cycle on)
#   acct session low high
# Cycles count from DIRECTED_START cycles after reset. The packet time is now_tq of the PKT cycle (or of the
# tq cycle) plus the line. The verdicts (D, H, U for
# DUP, X for DROP) and outcomes (first, count, held) of the packets in text order, the records as a set
# (ring, kind, first, last or count, reason, line) and the counters given are worked by hand from the
# specification, and the model must agree with them before its results are written. at_end lists the packets
# (by text position) whose outcome must leave in the cycle of their END, and truncs, when given, the
# ATK_PO_TRUNC flag of every packet's outcome. named, when given, is the packet (by text position) whose packet
# time every gap and lost record carries. starts_near_records lets starts follow a due record, for a case
# whose starts give the same results whenever that record leaves. The testbench accepts an outcome with a
# count above 0 of a cut packet before its END, and no outcome of count 0 before the END, so the cycle itself
# is checked on the model only.
DIRECTED = {}
DIRECTED_START = 10


def directed(name, window, text, verdicts, outcomes, records, counts, reorder_ns=1000, recover_ns=500,
             silence_ns=SILENCE_NS, drain_ns=0, skews=None, at_end=(), truncs=None, starts_near_records=False,
             exact=True, scoreboard=False, named=None):
    DIRECTED[name] = dict(name=name, window=window, reorder_ns=reorder_ns, recover_ns=recover_ns, exact=exact,
                          directed=True, seed=0, text=text, verdicts=verdicts, outcomes=outcomes,
                          records=records, counts=counts, silence_ns=silence_ns, drain_ns=drain_ns, skews=skews,
                          at_end=at_end, truncs=truncs, starts_near_records=starts_near_records,
                          scoreboard=scoreboard, named=named)


def gap(first, last, line):
    return (2, GAP, first, last, 0, "ABR".index(line))


def lost(first, last, reason, line):
    return (2, LOST, first, last, reason, "ABR".index(line))


def reorder(first, count, line):
    return (3, REORDER, first, count, 0, "ABR".index(line))


# FIRST ARRIVAL
# The three lines start in consecutive cycles, and each number arrives on all three in one cycle.
directed("same_cycle_messages", 2, """
    p A 10 2 0 3,4
    p B 10 2 1 3,4
    p R 10 2 2 3,4
    acct 1 10 11
""", ["DD", "UU", "UU"], [(0, 2, 0), (0, 0, 0), (0, 0, 0)], [],
    dict(DELIVERED=2, DUPLICATE=4, SKEW=1, LATE_RECOV=0, HELD=0))

directed("first_arrival_copies", 2, """
    p A 10 3 0 1,2,3
    p B 10 3 1 5,6,7
    acct 1 10 12
""", ["DDD", "UUU"], [(0, 3, 0), (0, 0, 0)], [], dict(DELIVERED=3, DUPLICATE=3, SESSIONS=1, SKEW=1))

# A's port is slower: B overtakes it inside the packet, and B's next packet starts right after the numbers B
# received while A's copy is still the head. With window 0 it is not early.
directed("b_overtakes_a_window0", 0, """
    p A 10 4 0 2,6,10,14
    p B 10 4 1 2,3,4,5
    p B 14 2 7 8,9
    acct 1 10 15
""", ["DUUU", "UDDD", "DD"], [(0, 4, 0), (0, 0, 0), (0, 2, 0)], [],
    dict(DELIVERED=6, DUPLICATE=4, HELD=0, REORDER=0))

directed("a_truncated_b_intact", 2, """
    p A 10 4 0 2,3
    p B 10 4 1 5,6,7,8
    acct 1 10 13
""", ["DD", "UUDD"], [(0, 2, 0), (2, 2, 0)], [], dict(DELIVERED=4, DUPLICATE=2, GAPS=0, LOST=0))

directed("head_received_nothing", 2, """
    p B 10 2 0 5,6
    p A 10 2 1 2,3
    acct 1 10 11
""", ["UU", "DD"], [(0, 0, 0), (0, 2, 0)], [], dict(DELIVERED=2, DUPLICATE=2))

# HELD PACKETS, HOLES AND TIMEOUTS
directed("held_then_filled", 2, """
    p A 1 1 0 1
    p A 3 1 5 6
    p B 2 1 10 11
    acct 1 1 3
""", ["D", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 0)], [], dict(HELD=1, GAPS=0))

directed("timeouts_gap_then_lost", 2, """
    p A 1 1 0 1
    p A 4 2 10 11,12
    acct 1 1 5
""", ["D", "HH"], [(0, 1, 0), (0, 2, 1)], [gap(2, 3, "A"), lost(2, 3, TIMEOUT, "A")], dict(GAPS=1, LOST=1))

directed("fill_between_timeouts", 2, """
    p A 1 1 0 1
    p A 4 2 10 11,12
    p R 2 2 460 461,462
    acct 1 1 5
""", ["D", "HH", "DD"], [(0, 1, 0), (0, 2, 1), (0, 2, 0)], [gap(2, 3, "A")], dict(GAPS=1, LOST=0))

directed("partial_fill_reported", 2, """
    p A 1 1 0 1
    p A 4 2 10 11,12
    p R 2 1 460 461
    acct 1 1 5
""", ["D", "HH", "D"], [(0, 1, 0), (0, 2, 1), (0, 1, 0)], [gap(2, 3, "A"), lost(3, 3, TIMEOUT, "A")],
    dict(GAPS=1, LOST=1))

# R's 7 reveals the hole 2-6, and its timeout loss to 6 reaches the R stage just after B's 2 has made A's early
# entry ready. A starts at R + 1 and still receives 5-6, so the loss is dropped and nothing over A is lost.
directed("loss_held_by_ready_early_entry", 2, """
    p A 1 1 0 1
    p R 7 1 3 4
    p A 3 4 77 78,79,81,82
    p B 2 1 78 79
    acct 1 1 7
""", ["D", "H", "HHHH", "D"], [(0, 1, 0), (0, 1, 1), (0, 4, 1), (0, 1, 0)], [gap(2, 6, "R")],
    dict(DELIVERED=7, GAPS=1, LOST=0), reorder_ns=100, recover_ns=100)

directed("heartbeat_below_head", 2, """
    p A 100 1 0 1
    h B 153 10
    p A 206 3 20 21,22,23
    acct 1 100 208
""", ["D", "HHH"], [(0, 1, 0), (0, 3, 1)],
    [gap(101, 152, "B"), lost(101, 152, TIMEOUT, "B"), gap(153, 205, "A"), lost(153, 205, TIMEOUT, "A")],
    dict(GAPS=2, LOST=2))

directed("heartbeat_2_30_ahead", 2, f"""
    p A 1 1 0 1
    h A {2 + (1 << 30)} 10
    h B {2 + (1 << 31)} 20
    p A {2 + (1 << 30)} 1 700 701
    acct 1 1 {2 + (1 << 30)}
""", ["D", "D"], [(0, 1, 0), (0, 1, 0)], [gap(2, 1 + (1 << 30), "A"), lost(2, 1 + (1 << 30), TIMEOUT, "A")],
    dict(STALE=1, GAPS=1, LOST=1))

# A's truncated head raises the mark to 5 at its END, earlier than B's 5.
directed("truncated_head_reveals", 2, """
    p A 1 1 0 1
    p A 2 3 10 11
    p B 5 1 20 21
    acct 1 1 5
""", ["D", "D", "H"], [(0, 1, 0), (0, 1, 0), (0, 1, 1)], [gap(3, 4, "A"), lost(3, 4, TIMEOUT, "A")],
    dict(HELD=1))

directed("entry_earlier_than_truncation", 2, """
    p A 1 1 0 1
    p B 5 1 5 6
    p A 2 3 10 11
    acct 1 1 5
""", ["D", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 0)], [gap(3, 4, "B"), lost(3, 4, TIMEOUT, "B")],
    dict(HELD=1))

directed("timeouts_zero", 2, """
    p A 1 1 0 1
    p A 4 1 10 11
    h A 7 100
    p A 7 1 200 201
    acct 1 1 7
""", ["D", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 0)],
    [gap(2, 3, "A"), lost(2, 3, IMMEDIATE, "A"), gap(5, 6, "A"), lost(5, 6, IMMEDIATE, "A")], dict(HELD=1),
    reorder_ns=0, recover_ns=0)

# A's heartbeat starts a cycle before B's early packet, so the mark reveals 2-4 first and B's packet 5-6.
directed("mark_entry_tie", 2, """
    p A 1 1 0 1
    h A 5 10
    p B 7 1 11 12
    acct 1 1 7
""", ["D", "H"], [(0, 1, 0), (0, 1, 1)],
    [gap(2, 4, "A"), lost(2, 4, TIMEOUT, "A"), gap(5, 6, "B"), lost(5, 6, TIMEOUT, "B")], dict(GAPS=2, LOST=2))

# The hole 2-5 is due while 4-7 arrives. A's start takes the engine two cycles after the due cycle, so the
# loss is applied after A's message 4 and stops below it.
LOSS_AT = due(10 + DIRECTED_START, 1500) - DIRECTED_START
directed("loss_at_first_message", 2, f"""
    p A 1 1 0 1
    h B 6 10
    p A 4 4 {LOSS_AT - 2} {LOSS_AT - 1},{LOSS_AT},{LOSS_AT + 1},{LOSS_AT + 2}
    acct 1 1 7
""", ["D", "HHHH"], [(0, 1, 0), (0, 4, 1)], [gap(2, 5, "B"), lost(2, 3, TIMEOUT, "B")], dict(GAPS=1, LOST=1))

# WINDOW
directed("window0_early", 0, """
    p A 1 1 0 1
    p A 4 1 10 11
    acct 1 1 4
""", ["D", "D"], [(0, 1, 0), (0, 1, 0)], [gap(2, 3, "A"), lost(2, 3, WINDOW, "A")], dict(HELD=0))

# A's 5-7 takes a ready entry two cycles before R's window-full start, which does not see it arriving and
# posts the loss 6-7 below B's held 10. A's END is not decided at the loss's R stage, so the loss is dropped.
directed("loss_dropped_for_run_packet", 1, """
    p A 4 1 0 1
    p B 10 1 3 4
    p A 5 3 10 12,20,22
    p R 8 2 12 14,15
    acct 1 4 10
""", ["D", "H", "DDD", "DD"], [(0, 1, 0), (0, 1, 1), (0, 3, 0), (0, 2, 0)], [],
    dict(HELD=1, GAPS=0, LOST=0, REORDER=0))

# As above with B's 8 held and ended: R's 12 lies above L while A's 5-7 at the run still announces numbers
# above R, so R's packet is a reorder drop.
directed("window_full_run_packet_arriving", 1, """
    p A 4 1 0 1
    p B 8 1 3 4
    p A 5 3 10 12,20,22
    p R 12 1 12 14
    acct 1 4 8
""", ["D", "H", "DDD", "X"], [(0, 1, 0), (0, 1, 1), (0, 3, 0), (0, 0, 0)], [reorder(12, 1, "R")],
    dict(HELD=1, GAPS=0, LOST=0, REORDER=1))

directed("window_full_below_held", 1, """
    p A 99 1 0 1
    p A 102 1 10 11
    p A 101 1 20 21
    p B 100 1 30 31
    acct 1 99 102
""", ["D", "H", "D", "U"], [(0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 0, 0)],
    [gap(100, 100, "A"), lost(100, 100, WINDOW, "A")], dict(HELD=1))

directed("window_full_above_ended", 1, """
    p A 99 1 0 1
    p A 102 1 10 11
    p A 104 1 20 21
    p B 103 1 30 31
    acct 1 99 104
""", ["D", "H", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 1, 0)],
    [gap(100, 101, "A"), lost(100, 101, WINDOW, "A")], dict(HELD=2))

directed("window_full_head_arriving", 1, """
    p A 99 1 0 1
    p A 102 2 10 11,40
    p B 104 1 20 21
    p R 100 2 45 46,47
    acct 1 99 103
""", ["D", "HH", "X", "DD"], [(0, 1, 0), (0, 2, 1), (0, 0, 0), (0, 2, 0)], [reorder(104, 1, "B")],
    dict(REORDER=1))

directed("window_full_ready_arriving", 1, """
    p A 99 1 0 1
    p A 103 1 10 11
    p B 100 2 20 21,60
    p A 106 1 30 31
    acct 1 99 103
""", ["D", "H", "DD", "X"], [(0, 1, 0), (0, 1, 1), (0, 2, 0), (0, 0, 0)],
    [reorder(106, 1, "A"), gap(102, 102, "A"), lost(102, 102, TIMEOUT, "A")], dict(REORDER=1))

directed("held_copies_window1", 1, """
    p A 1 1 0 1
    p A 4 3 10 11,12,13
    p B 4 3 12 15,16,17
    p R 2 2 20 21,22
    acct 1 1 6
""", ["D", "HHH", "UUU", "DD"], [(0, 1, 0), (0, 3, 1), (0, 0, 1), (0, 2, 0)], [], dict(HELD=2, REORDER=0))

directed("held_copies_window2", 2, """
    p A 1 1 0 1
    p A 4 3 10 11,30,31
    p B 4 3 12 13,14,15
    p R 8 1 14 15
    p B 2 2 20 21,22
    p R 9 1 24 25
    p R 10 1 29 30
    p B 7 1 35 36
    acct 1 1 9
""", ["D", "HUU", "UHH", "H", "DD", "X", "H", "D"],
    [(0, 1, 0), (0, 3, 1), (0, 0, 1), (0, 1, 1), (0, 2, 0), (0, 0, 0), (0, 1, 1), (0, 1, 0)],
    [reorder(9, 1, "R"), gap(9, 9, "R"), lost(9, 9, TIMEOUT, "R")], dict(HELD=4, REORDER=1))

directed("quota_refusal", 2, """
    p A 99 1 0 1
    p A 102 1 10 11
    r B 105 2 20
    acct 1 99 102
""", ["D", "H"], [(0, 1, 0), (0, 1, 1)], [gap(100, 101, "A"), lost(100, 101, QUOTA, "A")], dict(HELD=1))

# RECOVERY LINE
directed("late_recovery", 2, """
    p A 1 3 0 1,2,3
    p R 1 2 10 11,12
    p R 3 2 20 21,22
    acct 1 1 4
""", ["DDD", "UU", "UD"], [(0, 3, 0), (0, 0, 0), (1, 1, 0)], [], dict(LATE_RECOV=1))

directed("recovery_across_four_held", 4, """
    p A 1 1 0 1
    p A 5 1 10 11
    p A 8 1 15 16
    p A 11 1 20 21
    p A 14 1 25 26
    p R 2 14 30 31,32,33,34,35,36,37,38,39,40,41,42,43,44
    acct 1 1 15
""", ["D", "H", "H", "H", "H", "DDDUDDUDDUDDUD"], [(0, 1, 0)] + [(0, 0, 1)] * 4 + [(0, 14, 0)], [],
    dict(HELD=4, DELIVERED=15, DUPLICATE=4))

directed("recovery_across_alternate_held", 4, """
    p A 1 1 0 1
    p A 3 1 10 11
    p A 5 1 15 16
    p A 7 1 20 21
    p A 9 1 25 26
    p R 2 9 30 31,32,33,34,35,36,37,38,39
    acct 1 1 10
""", ["D", "H", "H", "H", "H", "DUDUDUDUD"], [(0, 1, 0)] + [(0, 0, 1)] * 4 + [(0, 9, 0)], [], dict(HELD=4))

# MEETING REQUESTS
# The three starts come in consecutive cycles. R's 5 is decided before 2-3 has reached R and is held.
directed("three_starts_one_cycle", 2, """
    p A 1 1 0 1
    p A 2 2 10 12,13
    p B 2 2 11 12,13
    p R 5 1 12 13
    p B 4 1 20 21
    acct 1 1 5
""", ["D", "DD", "UU", "H", "D"], [(0, 1, 0), (0, 2, 0), (0, 0, 0), (0, 1, 1), (0, 1, 0)], [],
    dict(HELD=1, SKEW=1))

# R's start is decided in the cycle of B's release and does not depend on it: 4 became ready when B
# received 3.
directed("release_and_start_one_cycle", 1, """
    p A 1 1 0 1
    p A 4 1 10 11
    p B 2 2 20 21,22
    p R 7 1 28 29
    acct 1 1 7
""", ["D", "H", "DD", "H"], [(0, 1, 0), (0, 1, 1), (0, 2, 0), (0, 1, 1)],
    [gap(5, 6, "R"), lost(5, 6, TIMEOUT, "R")], dict(HELD=2))

BASE_2_32 = (1 << 32) - 2
directed("session_past_2_32", 2, f"""
    p A {BASE_2_32} 1 0 1
    p A {BASE_2_32 + 3} 2 10 11,12
    p B {BASE_2_32 + 1} 2 20 21,22
    acct 1 {BASE_2_32} {BASE_2_32 + 4}
""", ["D", "HH", "DD"], [(0, 1, 0), (0, 2, 1), (0, 2, 0)], [], dict(HELD=1))

directed("session_fault", 2, f"""
    p A 1 1 0 1
    p B {2 + (1 << 31)} 2 10 11,12
    p A 2 1 20 21
    acct 1 1 2
""", ["D", "XX", "D"], [(0, 1, 0), (0, 0, 0), (0, 1, 0)], [], dict(STALE=1))

directed("refused_first_session", 2, """
    r B 5 2 0
    p A 7 1 10 11
    acct 1 5 7
""", ["H"], [(0, 1, 1)], [gap(5, 6, "A"), lost(5, 6, TIMEOUT, "A")], dict(SESSIONS=1, STALE=0))

# SESSIONS (S1 TO S3)
# S1: A moves to S2 while B still carries S1 and brings 14-15, which A lost; the drain keeps S1 open.
directed("s1_session_drain", 2, """
    p A 10 2 0 1,2 s=1
    p A 12 2 5 6,7 s=1
    p A 1 2 10 11,12 s=2
    p B 12 2 12 13,14 s=1
    p B 14 2 16 17,18 s=1
    p B 1 2 22 23,24 s=2
    p B 16 1 40 41 s=1
    acct 1 10 15
    acct 2 1 2
""", ["DD", "DD", "DD", "UU", "DD", "UU", "X"],
    [(0, 2, 0), (0, 2, 0), (0, 2, 0), (0, 0, 0), (0, 2, 0), (0, 0, 0), (0, 0, 0)], [],
    dict(SESSIONS=2, STALE=1, SKEW=2), drain_ns=50, silence_ns=10000)

# S2: the gap record of 1000-1052 is out when S2 starts, and the flush declares it lost.
directed("s2_flush_heartbeat_hole", 2, """
    p A 999 1 0 1 s=1
    h A 1053 10 s=1
    p A 1 1 460 461 s=2
    acct 1 999 1052
    acct 2 1 1
""", ["D", "D"], [(0, 1, 0), (0, 1, 0)], [gap(1000, 1052, "A"), lost(1000, 1052, SESSION, "A")],
    dict(SESSIONS=2, GAPS=1, LOST=1))

# S3: one stray S2 packet, then S1 is taken back at its saved E above and below 2^31.
for label, first in (("above", 3000000000), ("below", 1000)):
    directed(f"s3_takeback_{label}_2_31", 2, f"""
        p A {first} 2 0 1,2 s=1
        p B 1 1 10 11 s=2
        p A {first + 2} 1 20 21 s=1
        p A {first + 3} 2 60 61,62 s=1
        acct 1 {first} {first + 4}
        acct 2 1 1
    """, ["DD", "D", "X", "HH"], [(0, 2, 0), (0, 1, 0), (0, 0, 0), (0, 2, 1)],
        [gap(first + 2, first + 2, "A"), lost(first + 2, first + 2, TIMEOUT, "A")],
        dict(SESSIONS=3, STALE=1), silence_ns=100)

directed("third_session_stale", 2, """
    p A 100 1 0 1 s=1
    p A 1 1 10 11 s=2
    p B 1 1 20 21 s=3
    p B 2 1 60 61 s=3
    acct 1 100 100
    acct 3 1 2
""", ["D", "D", "X", "H"], [(0, 1, 0), (0, 1, 0), (0, 0, 0), (0, 1, 1)],
    [gap(1, 1, "B"), lost(1, 1, TIMEOUT, "B")], dict(SESSIONS=3, STALE=1), drain_ns=100)

directed("drain_end_meets_old_start", 2, """
    p A 1 1 0 1 s=1
    p A 1 1 10 11 s=2
    p B 2 1 30 31 s=1
    acct 1 1 1
""", ["D", "D", "X"], [(0, 1, 0), (0, 1, 0), (0, 0, 0)], [], dict(STALE=1), drain_ns=50, silence_ns=10000)

# B's 2-3 is cut after 2, so 3 is a hole of session 1 that the flush declares lost.
directed("drain_end_cuts_packet", 2, """
    p A 1 1 0 1 s=1
    p A 1 1 10 11 s=2
    p B 2 2 29 30,31 s=1
    acct 1 1 3
""", ["D", "D", "DX"], [(0, 1, 0), (0, 1, 0), (0, 1, 0)], [gap(3, 3, "B"), lost(3, 3, SESSION, "B")],
    dict(STALE=0, GAPS=1, LOST=1), drain_ns=50, silence_ns=10000)

# A and B carry session 1, and A moves to session 2. B's 3-10 is still arriving when the drain ends, so it is
# cut after 3-7 and its cut raises the old mark to 11. The flush releases 3-7 and declares 8-10 lost.
directed("drain_cut_announced_end", 2, """
    p A 1 2 0 1,2 s=1
    p B 1 2 1 3,4 s=1
    p A 1 1 10 11 s=2
    p B 3 8 20 21,23,25,27,29,31,33,35 s=1
    acct 1 1 10
""", ["DD", "UU", "D", "DDDDDXXX"], [(0, 2, 0), (0, 0, 0), (0, 1, 0), (0, 5, 0)],
    [gap(8, 10, "B"), lost(8, 10, SESSION, "B")],
    dict(SESSIONS=2, STALE=0, DELIVERED=8, DUPLICATE=2, HELD=0, GAPS=1, LOST=1, REORDER=0, SKEW=1),
    drain_ns=50, silence_ns=10000, truncs=[0, 0, 0, 0])

# R's 3-4 of S2 is held and heartbeat 6 raises S2's mark while S1 drains. With both timeouts zero the holes
# 2-2 and 5-5 are declared when the flush ends, and 3-4 is released between them.
directed("flush_end_entry_and_mark_zero", 2, """
    p A 1 1 0 1 s=1
    p A 1 1 10 11 s=2
    p R 3 2 13 14,15 s=2
    h A 6 20 s=2
    acct 1 1 1
    acct 2 1 5
""", ["D", "D", "HH"], [(0, 1, 0), (0, 1, 0), (0, 2, 1)],
    [gap(2, 2, "R"), lost(2, 2, IMMEDIATE, "R"), gap(5, 5, "A"), lost(5, 5, IMMEDIATE, "A")],
    dict(SESSIONS=2, HELD=1, GAPS=2, LOST=2), reorder_ns=0, recover_ns=0, drain_ns=50, silence_ns=10000)

# With window 1 and 14 of session 1 held when session 2 starts, starts of the old session in the drain find the
# window full and are sequenced as usual. B's 16 above the ended 14 declares 11-13 lost and takes 14's slot, and the
# flush declares 15.
directed("drain_old_start_above_ended", 1, """
    p A 10 1 0 1 s=1
    p A 14 1 200 201 s=1
    p A 1 1 400 401 s=2
    p B 16 1 600 601 s=1
    acct 1 10 16
    acct 2 1 1
""", ["D", "H", "D", "H"], [(0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 1, 1)],
    [gap(11, 13, "A"), lost(11, 13, WINDOW, "A"), gap(15, 15, "B"), lost(15, 15, SESSION, "B")],
    dict(SESSIONS=2, DELIVERED=4, HELD=2, GAPS=2, LOST=2, REORDER=0, STALE=0),
    reorder_ns=2000, recover_ns=2000, drain_ns=1500, silence_ns=100000)

# B's 12 below 14 declares 11 lost and is at the run. The flush declares 13.
directed("drain_old_start_below_held", 1, """
    p A 10 1 0 1 s=1
    p A 14 1 200 201 s=1
    p A 1 1 400 401 s=2
    p B 12 1 600 601 s=1
    acct 1 10 14
    acct 2 1 1
""", ["D", "H", "D", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 1, 0)],
    [gap(11, 11, "A"), lost(11, 11, WINDOW, "A"), gap(13, 13, "A"), lost(13, 13, SESSION, "A")],
    dict(SESSIONS=2, DELIVERED=4, HELD=1, GAPS=2, LOST=2, REORDER=0, STALE=0),
    reorder_ns=4000, recover_ns=2000, drain_ns=1500, silence_ns=100000)

# B's 14-15 still arrives when R's 16 starts, so R's packet is a reorder drop. The flush declares 11-13.
directed("drain_old_start_above_arriving", 1, """
    p A 10 1 0 1 s=1
    p B 14 2 200 201,700 s=1
    p A 1 1 400 401 s=2
    p R 16 1 600 601 s=1
    acct 1 10 15
    acct 2 1 1
""", ["D", "HH", "D", "X"], [(0, 1, 0), (0, 2, 1), (0, 1, 0), (0, 0, 0)],
    [reorder(16, 1, "R"), gap(11, 13, "B"), lost(11, 13, SESSION, "B")],
    dict(SESSIONS=2, DELIVERED=4, HELD=1, GAPS=1, LOST=1, REORDER=1, STALE=0),
    reorder_ns=4000, recover_ns=2000, drain_ns=1500, silence_ns=100000)

# B's early 3 of session 2 finds the window full in the drain and is a reorder drop.
directed("drain_new_start_window_full", 1, """
    p A 10 1 0 1 s=1
    p A 14 1 200 201 s=1
    p A 1 1 400 401 s=2
    p B 3 1 500 501 s=2
    acct 1 10 14
    acct 2 1 1
""", ["D", "H", "D", "X"], [(0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 0, 0)],
    [reorder(3, 1, "B"), gap(11, 13, "A"), lost(11, 13, SESSION, "A")],
    dict(SESSIONS=2, DELIVERED=3, HELD=1, GAPS=1, LOST=1, REORDER=1, STALE=0),
    reorder_ns=4000, recover_ns=2000, drain_ns=1500, silence_ns=100000)

# The one slot is held by session 2's 3, so the old context has no L and B's 12 declares 11 lost on its own.
# R's 2 fills session 2's hole after the flush.
directed("drain_old_start_no_old_entry", 1, """
    p A 10 1 0 1 s=1
    p A 1 1 400 401 s=2
    p A 3 1 450 451 s=2
    p B 12 1 600 601 s=1
    p R 2 1 1100 1101 s=2
    acct 1 10 12
    acct 2 1 3
""", ["D", "D", "H", "D", "D"], [(0, 1, 0), (0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 1, 0)],
    [gap(11, 11, "B"), lost(11, 11, WINDOW, "B")],
    dict(SESSIONS=2, STALE=0, DELIVERED=5, HELD=1, REORDER=0, GAPS=1, LOST=1),
    reorder_ns=4000, recover_ns=2000, drain_ns=1500)

# Session 1's 14 and session 2's 3 take both slots, and session 2's 6 is a reorder drop although its own L
# has ended.
directed("drain_new_start_above_ended", 2, """
    p A 10 1 0 1 s=1
    p A 14 1 200 201 s=1
    p A 1 1 400 401 s=2
    p A 3 1 450 451 s=2
    p A 6 1 500 501 s=2
    p R 2 1 1100 1101 s=2
    acct 1 10 14
    acct 2 1 3
""", ["D", "H", "D", "H", "X", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 0), (0, 1, 1), (0, 0, 0), (0, 1, 0)],
    [reorder(6, 1, "A"), gap(11, 13, "A"), lost(11, 13, SESSION, "A")],
    dict(SESSIONS=2, STALE=0, DELIVERED=5, HELD=2, REORDER=1, GAPS=1, LOST=1),
    reorder_ns=4000, recover_ns=2000, drain_ns=1500)

# A REUSED ENTRY AND DISTANCE
def message_cycles(start, count):
    return ",".join(str(start + 1 + index) for index in range(count))


# S1's 111 on B is L until A fills 101-110. Much later S2's 12 is early in an empty index, at the same distance
# from its session's first number as 111 (11). Its hole 2-11 ages from its own start, so A's 2-11 at c5300
# come in time, and nothing is lost.
REUSE_S1 = f"""
    p A 100 1 0 1 s=1
    p B 111 1 300 301 s=1
    p A 101 10 600 {message_cycles(600, 10)} s=1
    p A 1 1 1000 1001 s=2"""

directed("session_reuse_entry", 8, REUSE_S1 + f"""
    p A 12 1 5000 5001 s=2
    p A 2 10 5300 {message_cycles(5300, 10)} s=2
    acct 1 100 111
    acct 2 1 12
""", ["D", "H", "D" * 10, "D", "H", "D" * 10], [(0, 1, 0), (0, 1, 1), (0, 10, 0), (0, 1, 0), (0, 1, 1), (0, 10, 0)],
    [], dict(SESSIONS=2, DELIVERED=24, HELD=2, GAPS=0, LOST=0, REORDER=0, STALE=0),
    reorder_ns=2000, recover_ns=2000, drain_ns=1000, silence_ns=100000)

# Without the fill, 2-11 get their gap record 4 * REORDER_TO after 12's start and their lost record
# 4 * (REORDER_TO + RECOVER_TO) after it, both naming A and 12's packet time.
directed("session_reuse_entry_timeout", 8, REUSE_S1 + """
    p A 12 1 5000 5001 s=2
    acct 1 100 111
    acct 2 1 12
""", ["D", "H", "D" * 10, "D", "H"], [(0, 1, 0), (0, 1, 1), (0, 10, 0), (0, 1, 0), (0, 1, 1)],
    [gap(2, 11, "A"), lost(2, 11, TIMEOUT, "A")], dict(SESSIONS=2, DELIVERED=14, HELD=2, GAPS=1, LOST=1),
    reorder_ns=2000, recover_ns=2000, drain_ns=1000, silence_ns=100000, named=4)

# S2 sends only 1, so S3 opens in S1's context, and its 12 meets 111's entry and distance as above.
directed("session_reuse_entry_third", 8, REUSE_S1 + f"""
    p A 1 1 3000 3001 s=3
    p A 12 1 7000 7001 s=3
    p A 2 10 7300 {message_cycles(7300, 10)} s=3
    acct 1 100 111
    acct 2 1 1
    acct 3 1 12
""", ["D", "H", "D" * 10, "D", "D", "H", "D" * 10],
    [(0, 1, 0), (0, 1, 1), (0, 10, 0), (0, 1, 0), (0, 1, 0), (0, 1, 1), (0, 10, 0)],
    [], dict(SESSIONS=3, DELIVERED=25, HELD=2, GAPS=0, LOST=0, REORDER=0, STALE=0),
    reorder_ns=2000, recover_ns=2000, drain_ns=1000, silence_ns=100000)


# FEED DISABLE (S4, the sequencer's side)
directed("s4_disable_enable", 2, """
    p A 1 1 0 1
    p A 4 1 10 11
    p B 2 3 20 21,25,29
    c 24 0
    c 40 1
    p A 7 1 45 46
    acct 1 1 1
    acct 1 7 7
""", ["D", "H", "DXX", "D"], [(0, 1, 0), (0, 0, 1), (0, 0, 0), (0, 1, 0)], [], dict(SESSIONS=2))


# A/B SKEW (S5)
def skew_text(lead, packets):
    lines = []
    for number in range(1, packets + 1):
        lines.append(f"p A {number} 1 {10 * number} {10 * number + 1}")
        lines.append(f"p B {number} 1 {10 * number + 10 * lead + 5} {10 * number + 10 * lead + 6}")
    return "\n".join(lines + [f"acct 1 1 {packets}"])


def skew_samples(lead, packets):
    """A's copy is found when fewer than 16 starts lie between it and B's."""
    samples = []
    for number in range(1, packets + 1):
        between = min(lead, packets - number) + min(lead, number - 1)
        if between < 16:
            b_cycle, a_cycle = DIRECTED_START + 10 * number + 10 * lead + 5, DIRECTED_START + 10 * number
            samples.append(now_tq(b_cycle) + LINE_B - now_tq(a_cycle))
    return samples


for lead in (1, 4, 8, 20):
    directed(f"s5_skew_lead{lead}", 0, skew_text(lead, 24), ["D", "U"] * 24, [(0, 1, 0), (0, 0, 0)] * 24, [],
             dict(SKEW=24, DELIVERED=24, DUPLICATE=24), skews=skew_samples(lead, 24))


# MODEL COUNTEREXAMPLES
# The cases of the counterexample table, by its names. The table's cycles are c1 on; the ends and the later
# messages that complete each packet are added here.
directed("seq_window_copy_counts", 1, """
    p B 1 1 1 6
    p A 2 1 2 5
    p R 2 1 3 4
    acct 1 1 2
""", ["D", "U", "H"], [(0, 1, 0), (0, 0, 1), (0, 1, 1)], [],
    dict(DELIVERED=2, DUPLICATE=1, HELD=2, REORDER=0, GAPS=0, LOST=0))

directed("seq_window0_contiguous_start", 0, """
    p B 1 2 1 2,3
    p A 3 1 3 4
    acct 1 1 3
""", ["DD", "D"], [(0, 2, 0), (0, 1, 0)], [], dict(DELIVERED=3, HELD=0, REORDER=0, GAPS=0, LOST=0))


# The table's model has a four-entry index. With 80 entries A's slow head holds B's 1 to 78 and R's copy of
# 2, and B's 79 at R + 1 finds the index full. A's message and R's come after that start.
def slow_head_text(packets):
    lines = [f"p A 1 1 0 {3 * packets + 7}"]
    for number in range(1, packets + 2):
        lines.append(f"p B {number} 1 {3 * number - 2} {3 * number - 1}")
    lines.append(f"p R 2 1 5 {3 * packets + 4}")
    return "\n".join(lines + [f"acct 1 1 {packets}"])


SLOW_HEAD_PACKETS = seq.INDEX_SIZE - 2
directed("seq_slow_head_stack", 1, slow_head_text(SLOW_HEAD_PACKETS),
         ["U"] + ["D"] * SLOW_HEAD_PACKETS + ["X", "U"],
         [(0, 0, 0)] + [(0, 1, 0)] * SLOW_HEAD_PACKETS + [(0, 0, 0), (0, 0, 0)],
         [reorder(SLOW_HEAD_PACKETS + 1, 1, "B")],
         dict(DELIVERED=SLOW_HEAD_PACKETS, DUPLICATE=2, REORDER=1, HELD=0, SKEW=1))

directed("seq_first_session_line_order", 2, """
    p A 2 2 1 2,3
    p B 1 1 2 3
    acct 1 2 3
""", ["DD", "U"], [(0, 2, 0), (0, 0, 0)], [], dict(DELIVERED=2, DUPLICATE=1, SESSIONS=1, SKEW=1))

# A's 3 starts in c5, not c4, to keep A's starts three cycles apart.
directed("seq_window_copy_keeps_slot", 1, """
    p B 1 1 1 8
    p A 2 1 2 - end=3
    p R 2 1 3 6
    p A 3 1 5 6
    acct 1 1 2
""", ["D", "", "H", "X"], [(0, 1, 0), (0, 0, 1), (0, 1, 1), (0, 0, 0)], [reorder(3, 1, "A")],
    dict(DELIVERED=2, HELD=2, REORDER=1, GAPS=0, LOST=0))

# B's start a cycle after A's changes the session, and the drain ends in the cycle after that session stage,
# before A's first message. A's END comes late, after B's release. A's cut leaves 100 of session 2 a hole,
# which lies apart from session 1 so that the testbench tells the sessions' records apart.
directed("seq_cut_outcome_at_end", 1, """
    p A 100 1 1 4 end=12 s=2
    p B 1 1 2 3 s=1
    acct 1 1 1
    acct 2 100 100
""", ["X", "D"], [(0, 0, 0), (0, 1, 0)], [gap(100, 100, "A"), lost(100, 100, SESSION, "A")],
    dict(SESSIONS=2, STALE=0, DELIVERED=1, GAPS=1, LOST=1), at_end=[0])

# B's copy receives 2 before A's, A is released with 1-2, and B is cut at the drain end in c11 and passed in
# the flush. Its count-0 outcome waits for its END in c40.
directed("seq_cut_pass_at_end", 2, """
    p A 1 2 0 1,5 s=1
    p B 1 2 1 2,3 end=40 s=1
    p A 1 1 10 11 s=2
    acct 1 1 2
    acct 2 1 1
""", ["DU", "UD", "D"], [(0, 2, 0), (0, 0, 0), (0, 1, 0)], [],
    dict(SESSIONS=2, STALE=0, DELIVERED=3, DUPLICATE=2, SKEW=1), at_end=[1])

# A's start opens session 2 and B's, in the next cycle, changes to session 1, so two changes are counted. The
# two packets of number 1 lie in different sessions and make no skew sample.
directed("seq_two_sessions_one_cycle", 1, """
    p A 1 1 1 3 s=2
    p B 1 1 2 3 s=1
    acct 1 1 1
    acct 2 1 1
""", ["D", "D"], [(0, 1, 0), (0, 1, 0)], [], dict(SESSIONS=2, STALE=0, DELIVERED=2, DUPLICATE=0, SKEW=0),
    drain_ns=50, silence_ns=10000, skews=[])

# A heartbeat in c1 opens the session at 1, so the table's cycles move on by two.
directed("cov_insert_below_cursors", 2, """
    h A 1 1
    p B 3 1 3 11
    p R 4 1 4 12
    p A 1 2 5 7,8
    acct 1 1 4
""", ["H", "H", "DD"], [(0, 1, 1), (0, 1, 1), (0, 2, 0)], [], dict(DELIVERED=4, HELD=2, DUPLICATE=0))

directed("cov_same_cycle_number", 2, """
    p A 1 1 0 1
    p B 1 2 1 2,5
    p R 2 1 3 5
    acct 1 1 2
""", ["D", "UD", "U"], [(0, 1, 0), (1, 1, 0), (0, 0, 0)], [], dict(DELIVERED=2, DUPLICATE=2, SKEW=1))

# Both timeouts are zero, so the hole below R's 4 is declared as soon as it is open. It opens only when A's
# and B's copies of 1 have ended, and what is lost is 2-3.
directed("cov_loss_same_cycle", 2, """
    p A 1 1 1 3
    p R 4 1 2 4
    p B 1 1 3 5
    acct 1 1 4
""", ["D", "H", "U"], [(0, 1, 0), (0, 1, 1), (0, 0, 0)], [gap(2, 3, "R"), lost(2, 3, IMMEDIATE, "R")],
    dict(DELIVERED=2, DUPLICATE=1, HELD=1, GAPS=1, LOST=1, SKEW=1), reorder_ns=0, recover_ns=0)


# WINDOW SLOTS AND L
# A's 3 receives nothing and is freed at its END of port cycle 9 while R's copy keeps the slot. B's 6 starts
# once that free shows in L and finds the window full with R's copy as L, once ended and once still arriving.
directed("window_full_copy_ended", 1, """
    p B 1 1 0 1
    p A 3 1 3 8
    p R 3 1 4 5
    p B 6 1 20 21
    p A 4 2 25 26,27
    acct 1 1 6
""", ["D", "U", "H", "H", "DD"], [(0, 1, 0), (0, 0, 1), (0, 1, 1), (0, 1, 1), (0, 2, 0)],
    [gap(2, 2, "R"), lost(2, 2, WINDOW, "R")], dict(DELIVERED=5, DUPLICATE=1, HELD=3, REORDER=0, GAPS=1, LOST=1))

directed("window_full_copy_arriving", 1, """
    p B 1 1 0 1
    p A 3 1 3 8
    p R 3 2 4 5,13
    p B 6 1 10 11
    p A 2 1 15 16
    acct 1 1 4
""", ["D", "U", "HH", "X", "D"], [(0, 1, 0), (0, 0, 1), (0, 2, 1), (0, 0, 0), (0, 1, 0)],
    [reorder(6, 1, "B")], dict(DELIVERED=4, DUPLICATE=1, HELD=2, REORDER=1, GAPS=0, LOST=0))

# R's 7 declares 2 lost and makes A's 3 ready. A's 9 one and two cycles later still sees A's 3 as L, so its
# loss up to 2 is empty, and B's 6 declares 4 lost and is held. Once L shows B's 5, A's 9 declares 4 lost
# and B's 6 is at the run.
for label, at, later in (("next_cycle", 19, 30), ("two_cycles", 20, 30), ("after_summary", 28, 35)):
    six = "D" if label == "after_summary" else "H"
    directed(f"window_full_after_loss_{label}", 2, f"""
        p B 1 1 0 1
        p A 3 1 3 4
        p B 5 1 4 5
        p R 7 1 18 19
        p A 9 1 {at} {at + 1}
        p B 6 1 {later} {later + 1}
        p B 8 1 {later + 5} {later + 6}
        acct 1 1 9
    """, ["D", "H", "H", "H", "H", six, "D"],
        [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 1, 1), (0, 1, 1), (0, 1, int(six == "H")), (0, 1, 0)],
        [gap(2, 2, "A"), lost(2, 2, WINDOW, "A"), gap(4, 4, "B"), lost(4, 4, WINDOW, "B")],
        dict(DELIVERED=7, HELD=4 + (six == "H"), REORDER=0, GAPS=2, LOST=2))

# A's 4 finds the window full above B's ended 3: 2 is lost and 3 becomes ready, and A's 4 takes 3's slot as an
# early packet, because the decision does not see R reach 4. B's 7 in the next cycle still counts 3's slot,
# finds the window full above 3 and is held with an empty loss. The second case moves the lines.
directed("window_full_frees_slot_same_cycle", 1, """
    p A 1 1 0 1
    p B 3 1 3 4
    p A 4 2 20 21,22
    p B 7 1 21 22
    p R 6 1 30 31
    acct 1 1 7
""", ["D", "H", "HH", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 2, 1), (0, 1, 1), (0, 1, 0)],
    [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")], dict(DELIVERED=6, HELD=3, REORDER=0, GAPS=1, LOST=1))

directed("window_full_frees_slot_b_then_r", 1, """
    p A 1 1 0 1
    p A 3 1 3 4
    p B 4 2 20 21,22
    p R 7 1 21 22
    p A 6 1 30 31
    acct 1 1 7
""", ["D", "H", "HH", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 2, 1), (0, 1, 1), (0, 1, 0)],
    [gap(2, 2, "A"), lost(2, 2, WINDOW, "A")], dict(DELIVERED=6, HELD=3, REORDER=0, GAPS=1, LOST=1))

# B's 3 receives 3-4 and A's 4 receives 5, so L's settled run 3-5 holds the first number of A's 4. A's 8
# declares 2 lost, which makes both ready, and A's 8 takes a slot as an early packet. B's 11 in the next cycle
# still counts both slots, finds the window full above B's 3 and is held with an empty loss.
directed("window_full_frees_two_slots", 2, """
    p A 1 1 0 1
    p B 3 2 3 4,5
    p A 4 2 6 7,8
    p A 8 2 20 21,22
    p B 11 1 21 22
    p R 6 2 30 31,32
    p B 10 1 35 36
    acct 1 1 11
""", ["D", "HH", "UH", "HH", "H", "DD", "D"],
    [(0, 1, 0), (0, 2, 1), (1, 1, 1), (0, 2, 1), (0, 1, 1), (0, 2, 0), (0, 1, 0)],
    [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")], dict(DELIVERED=10, DUPLICATE=1, HELD=4, REORDER=0, GAPS=1, LOST=1))

# A's 5 starts inside B's settled run 3-5 and takes the second slot. B's 9 then declares 2 lost, which makes
# B's 3 and A's 5 ready, and R's 12 in the next cycle finds the window full above B's 3 and is held with an
# empty loss.
directed("window_full_frees_earlier_line_slot", 2, """
    p A 1 1 0 1
    p B 3 3 3 4,5,6
    p A 5 2 10 11,12
    p B 9 1 20 21
    p R 12 1 21 22
    p R 7 2 30 31,32
    p A 10 2 35 36,37
    acct 1 1 12
""", ["D", "HHH", "UH", "H", "H", "DD", "DD"],
    [(0, 1, 0), (0, 3, 1), (1, 1, 1), (0, 1, 1), (0, 1, 1), (0, 2, 0), (0, 2, 0)],
    [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")], dict(DELIVERED=11, DUPLICATE=1, HELD=4, REORDER=0, GAPS=1, LOST=1))

# A quota loss makes L ready in the same way, and the start in the next cycle, B's 7 after A's REFUSED or R's
# 8 after B's, still counts L's slot and is held with an empty loss of its own.
directed("quota_loss_frees_slot_same_cycle", 1, """
    p A 1 1 0 1
    p B 3 1 3 4
    r A 20 1 20
    p B 7 1 21 22
    p R 4 3 30 31,32,33
    acct 1 1 7
""", ["D", "H", "H", "DDD"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 3, 0)],
    [gap(2, 2, "B"), lost(2, 2, QUOTA, "B")], dict(DELIVERED=6, HELD=2, REORDER=0, GAPS=1, LOST=1))

directed("quota_loss_frees_new_slot", 1, """
    p A 1 1 0 1
    p A 5 1 10 11
    r B 20 1 20
    p R 8 1 21 22
    p B 6 2 30 31,32
    acct 1 1 8
""", ["D", "H", "H", "DD"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 2, 0)],
    [gap(2, 4, "A"), lost(2, 4, QUOTA, "A")], dict(DELIVERED=5, HELD=2, REORDER=0, GAPS=1, LOST=1))

# B's 3 has received nothing when A's REFUSED declares 2 lost, so its first number alone leaves the window,
# and R's 7 takes the slot once the window slots show it free.
directed("quota_loss_frees_arriving_slot", 1, """
    p A 1 1 0 1
    p B 3 2 3 15,16
    r A 20 1 10
    p R 7 1 15 16
    p A 5 2 20 21,22
    acct 1 1 7
""", ["D", "HH", "H", "DD"], [(0, 1, 0), (0, 2, 1), (0, 1, 1), (0, 2, 0)],
    [gap(2, 2, "B"), lost(2, 2, QUOTA, "B")], dict(DELIVERED=6, HELD=2, REORDER=0, GAPS=1, LOST=1))

# R's message 2 in port cycle 9 makes A's 3 ready. The REFUSED event comes once R's END shows, so nothing
# ready arrives and B's 5 is L.
directed("refused_after_fill", 2, """
    p B 1 1 0 1
    p A 3 1 3 4
    p B 5 1 4 5
    p R 2 1 8 9
    r A 20 1 20
    acct 1 1 5
""", ["D", "H", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 1, 0)],
    [gap(4, 4, "B"), lost(4, 4, QUOTA, "B")], dict(DELIVERED=4, HELD=2, GAPS=1, LOST=1))

directed("refused_after_window_loss", 2, """
    p B 1 1 0 1
    p A 3 1 3 4
    p B 5 1 4 5
    p R 7 1 18 19
    r A 20 1 25
    p B 6 1 35 36
    acct 1 1 7
""", ["D", "H", "H", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 1, 1), (0, 1, 0)],
    [gap(2, 2, "A"), lost(2, 2, WINDOW, "A"), gap(4, 4, "B"), lost(4, 4, QUOTA, "B")],
    dict(DELIVERED=5, HELD=3, GAPS=2, LOST=2))

# B and R copy A's held 3. B receives 3-4 and R receives 5, so A's copy gets DUP only and is freed at its END
# of port cycle 13. B's copy, started before R's, is L for the new number once that free shows in L.
directed("held_copies_freed_original_window1", 1, """
    p B 1 1 0 1
    p A 3 2 3 11,12
    p B 3 2 4 5,6
    p R 3 3 5 8,9,10
    p A 7 1 30 31
    p B 6 1 35 36
    acct 1 1 7
""", ["D", "UU", "HH", "UUH", "H", "D"],
    [(0, 1, 0), (0, 0, 1), (0, 2, 1), (2, 1, 1), (0, 1, 1), (0, 1, 0)],
    [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")], dict(DELIVERED=6, DUPLICATE=4, HELD=4, REORDER=0, GAPS=1, LOST=1))

directed("held_copies_freed_original_window2", 2, """
    p B 1 1 0 1
    p A 3 2 3 11,12
    p B 3 2 4 5,6
    p R 3 3 5 8,9,10
    p A 7 1 30 31
    p B 9 1 35 36
    p R 6 1 40 41
    p A 8 1 45 46
    acct 1 1 9
""", ["D", "UU", "HH", "UUH", "H", "H", "D", "D"],
    [(0, 1, 0), (0, 0, 1), (0, 2, 1), (2, 1, 1), (0, 1, 1), (0, 1, 1), (0, 1, 0), (0, 1, 0)],
    [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")], dict(DELIVERED=8, DUPLICATE=4, HELD=5, REORDER=0, GAPS=1, LOST=1))

# A FREED L TAKEN AGAIN
# A's held 4 receives nothing, because B's copy brings 4 first, and is freed at its END decision in c19 with B's
# copy as heir of the slot. The REFUSED decision in c23 still sees A's entry as L and names it on the loss bus.
# R's 5 takes the freed entry, the lowest one, with its decision from two cycles before the refusal's to four
# after it, and the last case has no R packet. B's copy is L when the loss is applied and reveals 2-3, so both
# records carry B's packet time.
for label, start in (("before2", 17), ("before1", 18), ("after1", 20), ("after2", 21), ("after3", 22),
                     ("after4", 23), ("none", None)):
    lines = ["h A 2 0", "p A 4 1 3 12", "p B 4 1 4 5", "r B 20 1 19"]
    verdicts, outcomes = ["U", "H"], [(0, 0, 1), (0, 1, 1)]
    if start is not None:
        five = "D" if start >= 23 else "H"
        lines.append(f"p R 5 1 {start} {start + 1}")
        verdicts.append(five)
        outcomes.append((0, 1, int(five == "H")))
    lines.append(f"acct 1 2 {4 if start is None else 5}")
    directed(f"named_loss_reused_quota_{label}", 2, "\n".join(lines), verdicts, outcomes,
             [gap(2, 3, "B"), lost(2, 3, QUOTA, "B")],
             dict(DELIVERED=len(verdicts) - 1, DUPLICATE=1, HELD=verdicts.count("H") + 1, REORDER=0, GAPS=1,
                  LOST=1), named=1)

# The same with a window-full loss. B's 4 and B's 5 take both slots, and A's 3 in c23 finds the window full
# below L, which it still sees as A's freed 4, and declares 2 lost. R's copy of 5 takes the freed entry two
# cycles before that decision, or, without it, A's 3 takes the entry itself. B's copy of 4 reveals the hole.
for label, copy in (("before2", True), ("self", False)):
    lines = ["h A 2 0", "p A 4 1 3 12", "p B 4 1 4 5", "p B 5 1 7 8"]
    verdicts, outcomes = ["U", "H", "H"], [(0, 0, 1), (0, 1, 1), (0, 1, 1)]
    if copy:
        lines.append("p R 5 1 17 27")
        verdicts.append("U")
        outcomes.append((0, 0, 1))
    lines += ["p A 3 1 19 20", "acct 1 2 5"]
    directed(f"named_loss_reused_window_{label}", 2, "\n".join(lines), verdicts + ["D"], outcomes + [(0, 1, 0)],
             [gap(2, 2, "B"), lost(2, 2, WINDOW, "B")],
             dict(DELIVERED=3, DUPLICATE=1 + copy, HELD=3 + copy, REORDER=0, GAPS=1, LOST=1), named=1)

# A's packet of session 2 is cut at the drain end with nothing received. Its END of port cycle 12 is truncated,
# and the count-0 outcome sent at its decision has TRUNC clear. The cut declares 100-101 of session 2 lost.
directed("cut_truncated_end", 1, """
    p A 100 2 1 4 end=12 s=2
    p B 1 1 2 3 s=1
    acct 1 1 1
    acct 2 100 101
""", ["X", "D"], [(0, 0, 0), (0, 1, 0)], [gap(100, 101, "A"), lost(100, 101, SESSION, "A")],
    dict(SESSIONS=2, STALE=0, DELIVERED=1, GAPS=1, LOST=1), at_end=[0], truncs=[0, 0])


# 64 held one-message packets at every third number from 3 fill the window, and 16 recovery copies of the
# lowest ones receive their second number, so 80 ended entries wait above the hole at R + 1. A start at R + 1
# then finds the index full, and the disable passes all 80 with count 0. The first case opens the session
# with a heartbeat, the second with A's 1, which is released while the starts come every fourth cycle. A and
# B each start one packet every eight cycles, so the END queue never holds more than a few.
FULL_HELD = 64
FULL_COPIES = seq.INDEX_SIZE - FULL_HELD


def full_index_text(opening):
    lines = [opening]
    for number in range(FULL_HELD):
        start = 3 + 4 * number
        lines.append(f"p {'AB'[number % 2]} {3 * (number + 1)} 1 {start} {start + 1}")
    for number in range(FULL_COPIES):
        start = 4 * FULL_HELD + 10 + 8 * number
        lines.append(f"p R {3 * (number + 1)} 2 {start} {start + 1},{start + 2}")
    probe = 1 if opening.startswith("h") else 2
    end = 4 * FULL_HELD + 10 + 8 * FULL_COPIES
    lines += [f"p A {probe} 1 {end + 10} {end + 11}", f"c {end + 15} 0"]
    return "\n".join(lines), probe


def full_index_case(name, opening):
    text, probe = full_index_text(opening)
    head = [] if opening.startswith("h") else ["D"]
    head_outcome = [] if opening.startswith("h") else [(0, 1, 0)]
    directed(name, 64, text, head + ["H"] * FULL_HELD + ["UH"] * FULL_COPIES + ["X"],
             head_outcome + [(0, 0, 1)] * seq.INDEX_SIZE + [(0, 0, 0)], [reorder(probe, 1, "A")],
             dict(DELIVERED=len(head) + FULL_HELD + FULL_COPIES, DUPLICATE=FULL_COPIES, HELD=seq.INDEX_SIZE,
                  REORDER=1, GAPS=0, LOST=0, SESSIONS=1), reorder_ns=4000, recover_ns=4000)


full_index_case("disable_full_index", "h A 1 0")
full_index_case("full_index_after_head_release", "p A 1 1 0 1\nacct 1 1 1")

# The hole 2-49 comes from B's heartbeat in c1, and B's 100-101 held from c40 keeps the second hole 50-99. From
# c44 to c150 a copy of 100 starts in every third cycle, receives nothing and is freed at its END, so the first
# gap and lost records and the second gap record fall due while the index changes every few cycles. The copies stay
# copies whichever cycle those records leave in, and they stop before the second lost record is due.
HOLE_CHURN = range(44, 151, 3)


def hole_churn_text():
    lines = ["p A 1 1 0 1", "h B 50 1", "p B 100 2 40 41,42"]
    for at in HOLE_CHURN:
        lines.append(f"p {'ABR'[at % 3]} 100 1 {at} {at + 1}")
    return "\n".join(lines + ["acct 1 1 101"])


directed("hole_timeout_under_starts", 64, hole_churn_text(),
         ["D", "HH"] + ["U"] * len(HOLE_CHURN), [(0, 1, 0), (0, 2, 1)] + [(0, 0, 1)] * len(HOLE_CHURN),
         [gap(2, 49, "B"), lost(2, 49, TIMEOUT, "B"), gap(50, 99, "B"), lost(50, 99, TIMEOUT, "B")],
         dict(DELIVERED=3, DUPLICATE=len(HOLE_CHURN), HELD=1 + len(HOLE_CHURN), GAPS=2, LOST=2),
         reorder_ns=200, recover_ns=100, starts_near_records=True)


# SEQUENCER STRUCTURE (V1 TO V5)
# A's 3 to 66 are held behind the lost 2, one slot each, and B's copy of each starts three cycles after A's,
# receives nothing and is passed. R's 2 comes after the 64th held packet and all 64 are released in turn.
V1_HELD = 64


def window64_text():
    lines = ["p A 1 1 0 1"]
    for number in range(V1_HELD):
        start = 3 + 6 * number
        lines.append(f"p A {3 + number} 1 {start} {start + 1}")
        lines.append(f"p B {3 + number} 1 {start + 3} {start + 4}")
    lines.append(f"p R 2 1 {6 * V1_HELD + 20} {6 * V1_HELD + 21}")
    return "\n".join(lines + [f"acct 1 1 {V1_HELD + 2}"])


directed("seq_v1_window64_recovery", 64, window64_text(), ["D"] + ["H", "U"] * V1_HELD + ["D"],
         [(0, 1, 0)] + [(0, 1, 1), (0, 0, 1)] * V1_HELD + [(0, 1, 0)], [],
         dict(DELIVERED=V1_HELD + 2, DUPLICATE=V1_HELD, HELD=2 * V1_HELD, REORDER=0, GAPS=0, LOST=0),
         reorder_ns=4000, recover_ns=4000)

# R's 2 makes A's 3, B's 4 and A's 5 ready at once, and the release step takes R's 2 and the three held
# entries in four consecutive cycles.
directed("seq_v2_fill_releases_three", 4, """
    p A 1 1 0 1
    p A 3 1 3 4
    p B 4 1 6 7
    p A 5 1 9 10
    p R 2 1 20 21
    acct 1 1 5
""", ["D", "H", "H", "H", "D"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 1, 1), (0, 1, 0)], [],
    dict(DELIVERED=5, HELD=3, GAPS=0, LOST=0))

# The three lines start one packet of one range in three consecutive cycles, and each number arrives on all
# three in one cycle.
directed("seq_three_lines_consecutive", 2, """
    p A 10 2 0 3,4
    p B 10 2 1 3,4
    p R 10 2 2 3,4
    acct 1 10 11
""", ["DD", "UU", "UU"], [(0, 2, 0), (0, 0, 0), (0, 0, 0)], [],
    dict(DELIVERED=2, DUPLICATE=4, SKEW=1, LATE_RECOV=0, HELD=0))

# Three early starts in consecutive cycles at window 2: A's 5 and B's 3 take the slots, and R's 7 finds the
# window full above B's 3, which still arrives, so R's 7 is a reorder drop. B's 3 is decided a cycle after
# A's 5, before A's entry shows, so it reveals itself: 2 ages from B's start and 4 from A's.
directed("seq_three_lines_consecutive_window", 2, """
    p A 1 1 0 1
    p A 5 1 10 11
    p B 3 1 11 12
    p R 7 1 12 13
    acct 1 1 5
""", ["D", "H", "H", "X"], [(0, 1, 0), (0, 1, 1), (0, 1, 1), (0, 0, 0)],
    [reorder(7, 1, "R"), gap(2, 2, "B"), lost(2, 2, TIMEOUT, "B"), gap(4, 4, "A"), lost(4, 4, TIMEOUT, "A")],
    dict(DELIVERED=3, HELD=2, REORDER=1, GAPS=2, LOST=2))

# A, B and R end copies of 2-3 in one port cycle, so three ENDs wait in the queue, and B's 5 of two cycles
# later is decided ahead of them. In the second case B's and R's ENDs share their port cycle with A's 4.
for label, ends in (("", (9, 9, 9)), ("_same_cycle", (9, 10, 10))):
    directed(f"seq_start_three_ends{label}", 2, f"""
        p A 1 1 0 1
        p A 2 2 3 4,5 end={ends[0]}
        p B 2 2 4 6,7 end={ends[1]}
        p R 2 2 5 7,8 end={ends[2]}
        p A 4 1 10 11
        p B 5 1 11 12
        acct 1 1 5
    """, ["D", "DD", "UU", "UU", "D", "H"], [(0, 1, 0), (0, 2, 0), (0, 0, 0), (0, 0, 0), (0, 1, 0), (0, 1, 1)], [],
        dict(DELIVERED=5, DUPLICATE=4, HELD=1, REORDER=0, GAPS=0, LOST=0))


# 64 held one-number packets at every second number from 3 keep 64 list intervals apart, each with B's copy.
# R's 2 to 129 then receives the even numbers and streams the whole range, and every held entry is passed.
def held_apart_text():
    lines = ["p A 1 1 0 1"]
    for number in range(V1_HELD):
        start = 3 + 6 * number
        lines.append(f"p A {3 + 2 * number} 1 {start} {start + 1}")
        lines.append(f"p B {3 + 2 * number} 1 {start + 3} {start + 4}")
    start = 6 * V1_HELD + 20
    lines.append(f"p R 2 {2 * V1_HELD} {start} {','.join(str(start + 1 + at) for at in range(2 * V1_HELD))}")
    return "\n".join(lines + [f"acct 1 1 {2 * V1_HELD + 1}"])


directed("seq_list_held_apart", 64, held_apart_text(), ["D"] + ["H", "U"] * V1_HELD + ["DU" * V1_HELD],
         [(0, 1, 0)] + [(0, 0, 1), (0, 0, 1)] * V1_HELD + [(0, 2 * V1_HELD, 0)], [],
         dict(DELIVERED=1 + 2 * V1_HELD, DUPLICATE=2 * V1_HELD, HELD=2 * V1_HELD, REORDER=0, GAPS=0, LOST=0),
         reorder_ns=4000, recover_ns=4000)

# S1 is stuck at 1001-1002 with 1003 to 1006 held, and S2 runs on A at one packet every 11 cycles inside a
# drain of 50 us. S2's 69th entry leaves 7 of 80 free, so the drain ends there: 1001-1002 is lost with reason
# session, S1's entries are released, and no S2 packet is a reorder drop. The sessions keep apart numbers,
# as the testbench needs.
V4_PACKETS = 90


def drain_early_text():
    lines = ["p A 1000 1 0 1 s=1"] + [f"p A {1000 + number} 1 {3 * number - 6} {3 * number - 5} s=1"
                                      for number in range(3, 7)]
    for number in range(1, V4_PACKETS + 1):
        start = 20 + 11 * number
        lines.append(f"p A {number} 1 {start} {start + 3} s=2")
    return "\n".join(lines + ["acct 1 1000 1006", f"acct 2 1 {V4_PACKETS}"])


directed("seq_v4_drain_early_end", 8, drain_early_text(), ["D"] + ["H"] * 4 + ["D"] * V4_PACKETS,
         [(0, 1, 0)] + [(0, 1, 1)] * 4 + [(0, 1, 0)] * V4_PACKETS,
         [gap(1001, 1002, "A"), lost(1001, 1002, SESSION, "A")],
         dict(SESSIONS=2, REORDER=0, STALE=0, HELD=4, GAPS=1, LOST=1, DELIVERED=5 + V4_PACKETS),
         reorder_ns=20000, recover_ns=20000, drain_ns=50000, silence_ns=100000, starts_near_records=True)

# 10-12 is held at c10 above the lost 6-9, and B's 20 at c210. 13-19 ages from B's start, so R's copy of it at
# c400 fills it after its gap record and before its lost timeout.
directed("seq_v5_reveal_after_loss", 2, """
    p A 5 1 0 1
    p A 10 3 10 11,12,13
    p B 20 1 210 211
    p R 13 7 400 401,402,403,404,405,406,407
    acct 1 5 20
""", ["D", "HHH", "H", "DDDDDDD"], [(0, 1, 0), (0, 3, 1), (0, 1, 1), (0, 7, 0)],
    [gap(6, 9, "A"), lost(6, 9, TIMEOUT, "A"), gap(13, 19, "B")], dict(HELD=2, GAPS=2, LOST=1),
    reorder_ns=400, recover_ns=400)

# B's heartbeat 120 at c10 reveals 101-119, and the straggler 105-107 held at c100 cuts the hole to 101-104,
# which still ages from the heartbeat. The rest, 108-119, is due at once when 101-104 is lost.
directed("seq_v5_straggler_below_mark", 2, """
    p A 100 1 0 1
    h B 120 10
    p A 105 3 100 101,102,103
    p A 120 1 400 401
    acct 1 100 120
""", ["D", "HHH", "D"], [(0, 1, 0), (0, 3, 1), (0, 1, 0)],
    [gap(101, 104, "B"), lost(101, 104, TIMEOUT, "B"), gap(108, 119, "B"), lost(108, 119, TIMEOUT, "B")],
    dict(HELD=1, GAPS=2, LOST=2), reorder_ns=400, recover_ns=400)


# The hole 100-101 lies below A's held 102, and recovery W (100, count 2) sends its first message from 6
# cycles before to 6 cycles after the port cycle whose messages are the last that the lost timeout's loss sees
# (with both timeouts zero, the loss made when A's 102 opens the hole). Which way each goes depends on when
# the timer asks for its loss, so these cases check the rules of the testbench only: every number streamed or
# lost once, and nothing both.
V3_LOST_AT = due(10 + DIRECTED_START, 200) - DIRECTED_START
for zero in (False, True):
    for offset in range(-6, 7):
        held = 30 if zero else 10
        first = (33 if zero else V3_LOST_AT - 1) + offset
        start = first - 1 if first - 1 != held else first - 2
        label = f"{'m' if offset < 0 else 'p'}{abs(offset)}"
        directed(f"seq_v3_{'zero_' if zero else ''}fill_{label}", 2, f"""
            p A 99 1 0 1
            p A 102 1 {held} {held + 1}
            p R 100 2 {start} {first},{first + 1}
            acct 1 99 102
        """, [], [], [], {}, reorder_ns=0 if zero else 100, recover_ns=0 if zero else 100, exact=False)


# Three lines of 69-byte frames at line rate on one feed: one frame every 10.9 cycles a line, A's PKT, B's a
# cycle later and R's a cycle after that, for 10,000 cycles. A loses every 37th packet from the 5th, which B
# delivers, and A and B lose every 101st from the 50th, which R delivers. B's message now and then meets A's
# in one cycle.
LINE_RATE_CYCLES = 10000


def line_rate_packets():
    packets = []
    number = 0
    while True:
        start = 20 + (109 * number) // 10
        if start + 6 >= LINE_RATE_CYCLES:
            return packets
        lines = "ABR"
        if number % 101 == 50:
            lines = "R"
        elif number % 37 == 5:
            lines = "BR"
        packets.append((number + 1, start, lines))
        number += 1


def line_rate_text():
    lines = []
    for first, start, present in line_rate_packets():
        if "A" in present:
            lines.append(f"p A {first} 1 {start} {start + 3}")
        if "B" in present:
            lines.append(f"p B {first} 1 {start + 1} {start + (3 if first % 7 == 0 else 4)}")
        lines.append(f"p R {first} 1 {start + 2} {start + 5}")
    return "\n".join(lines + [f"acct 1 1 {len(line_rate_packets())}"])


def line_rate_expected():
    verdicts, outcomes, skews = [], [], []
    for first, start, present in line_rate_packets():
        for line in present:
            deliver = line == present[0]
            verdicts.append("D" if deliver else "U")
            outcomes.append((0, 1 if deliver else 0, 0))
        if "A" in present and "B" in present:
            skews.append(now_tq(DIRECTED_START + start + 1) + LINE_B - now_tq(DIRECTED_START + start))
    return verdicts, outcomes, skews


LINE_RATE_VERDICTS, LINE_RATE_OUTCOMES, LINE_RATE_SKEWS = line_rate_expected()
directed("seq_line_rate_three_lines", 64, line_rate_text(), LINE_RATE_VERDICTS, LINE_RATE_OUTCOMES, [],
         dict(DELIVERED=len(line_rate_packets()), DUPLICATE=len(LINE_RATE_VERDICTS) - len(line_rate_packets()),
              HELD=0, REORDER=0, GAPS=0, LOST=0, SKEW=len(LINE_RATE_SKEWS)), skews=LINE_RATE_SKEWS, scoreboard=True)

# TRAFFIC
class Packet:
    def __init__(self, pid, line, session, first, count, valid, heartbeat=False, refused=False):
        self.pid = pid
        self.line = line
        self.session = session
        self.first = first
        self.count = count
        self.valid = valid
        self.heartbeat = heartbeat
        self.refused = refused
        self.back = 0               # tq units the packet time lies before the PKT cycle
        self.events = []            # (cycle, kind, index)


class Traffic:
    def __init__(self, spec):
        self.spec = spec
        self.rng = random.Random(spec["seed"] * 7919 + spec["window"])
        self.packets = []
        self.busy = {line: set() for line in range(3)}
        self.timing = {}            # (first, count) -> message cycles of A's copy
        self.free = [0, 0, 0]
        self.last_start = [-PKT_SPACING] * 3
        self.starts = set()         # cycles with a PKT, heartbeat or REFUSED event of the feed
        self.acct = []              # (session, low, high or 0)
        self.controls = {}          # cycle -> ENABLE

    def place(self, line, cycle, kind):
        """First cycle at or after cycle that the line has free."""
        if kind == KIND_PKT:
            cycle = max(cycle, self.last_start[line] + PKT_SPACING)
        while cycle in self.busy[line] or kind == KIND_PKT and cycle in self.starts:
            cycle += 1
        self.busy[line].add(cycle)
        if kind == KIND_PKT:
            self.last_start[line] = cycle
            self.starts.add(cycle)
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
        # Same-cycle races: now and then B's copy takes A's message cycles where it can.
        like = self.timing.get((first, count)) if line == LINE_B and self.rng.random() < self.spec.get("race", 0.5) \
            else None
        for index in range(valid):
            want = cycle + 1 + self.rng.randint(0, msg_gap)
            if like is not None and index < len(like) and like[index] > cycle:
                want = like[index]
            cycle = self.place(line, want, KIND_MSG)
            packet.events.append((cycle, KIND_MSG, index))
        if line == LINE_A:
            self.timing[(first, count)] = [at for at, kind, _ in packet.events if kind == KIND_MSG]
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

    def refused(self, line, session, first, count, start):
        packet = Packet(len(self.packets), line, session, first, count, 0, refused=True)
        cycle = self.place(line, max(start, self.free[line]), KIND_PKT)
        packet.events.append((cycle, KIND_REFUSED, 0))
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

    def copies(self):
        """Lines of a packet at the run: one, two, or all three in consecutive cycles."""
        draw = self.rng.random()
        if draw < 0.2:
            return [LINE_A, LINE_B, LINE_R]
        if draw < 0.5:
            return self.rng.sample([LINE_A, LINE_B, LINE_R], 2)
        return [self.rng.choice((LINE_A, LINE_B))]

    def at_run(self, session, first, last, start, most=6):
        """Packets over first..last, each on one to three lines. Every copy but the last may be truncated,
        so the last carries the whole packet."""
        while first <= last:
            count = min(self.rng.randint(1, most), last - first + 1)
            lines = self.copies()
            for line in lines:
                valid = count
                if line != lines[-1] and self.rng.random() < 0.3:
                    valid = self.rng.randint(0, count - 1)
                self.send(line, session, first, count, start, valid)
            first += count
            start = max(self.free[line] for line in lines)

    def generate_reuse(self):
        """Two sessions taken back in turn, one short visit each. A visit sends a packet at E, packets at the
        run, and one early packet L above a hole. Where the other session's last L lies ahead, L takes its
        distance from the session's first number and, with a packet still arriving below it when it needs the
        second entry, its entry. The hole is then filled in time, filled between the timeouts, left to time
        out, declared by a window-full start above L or by a REFUSED event."""
        spec, rng = self.spec, self.rng
        window = spec["window"]
        reorder_cycles = cycles_of(spec["reorder_ns"])
        timeout_cycles = cycles_of(spec["reorder_ns"] + spec["recover_ns"])
        settle = cycles_of(spec["drain_ns"]) + 40
        self.bases = {1: FIRST_SESSION_BASE + rng.randint(0, 500), 2: START_SEQ}
        following = dict(self.bases)
        last_held = {1: None, 2: None}      # distance and entry of each session's last L
        visits = spec.get("visits", 30)
        timed_out = False
        session = 1
        cycle = 10
        for visit in range(visits):
            if len(self.packets) > MAX_PACKETS - 40:
                break
            base = self.bases[session]

            # Opening packet at E: the first session, a change or a takeback
            count = rng.randint(1, 3)
            for line in self.copies():
                self.send(line, session, following[session], count, cycle)
            number = following[session] + count
            start = max(self.free) + settle

            # Where L goes
            target = last_held[3 - session]
            blocker = False
            if target is not None and base + target[0] - number >= 1 + 2 * target[1] and rng.random() < 0.9:
                early = base + target[0]
                blocker = target[1] == 1
                hole = rng.randint(1, min(6, early - number - 2 * blocker))
            else:
                early = number + rng.randint(2, 14) + rng.randint(1, 6)
                hole = rng.randint(1, early - number)
                blocker = early - number - hole >= 2 and rng.random() < 0.2

            # Packets at the run below the hole. For the second entry the last two numbers come slowly on one
            # line, so that their entry is still taken when L starts.
            if blocker:
                self.at_run(session, number, early - hole - 3, start)
                line = rng.choice((LINE_A, LINE_B))
                at = max(start, max(self.free) + 20)
                self.send_at(line, session, early - hole - 2, 2, 2, at, [at + 1, at + 13])
                start = at + 4
                held_line = rng.choice([other for other in (LINE_A, LINE_B, LINE_R) if other != line])
            else:
                self.at_run(session, number, early - hole - 1, start)
                start = max(start, max(self.free) + 30)
                held_line = rng.choice((LINE_A, LINE_B, LINE_R))
            number = early - hole

            # L, held above number .. early - 1
            length = rng.randint(1, 3)
            self.send(held_line, session, early, length, start)
            held_at = self.packets[-1].events[0][0]
            top = early + length
            last = (early - base, int(blocker))

            fate = rng.choices(("fill", "timeout", "partial", "window", "quota"), (45, 12, 8, 22, 13))[0]
            if visit == visits - 2 and not timed_out:
                fate = "timeout"
            timed_out = timed_out or fate == "timeout"
            lines = (LINE_A, LINE_B, LINE_R)
            if fate == "fill":
                self.at_run(session, number, early - 1, max(self.free) + rng.randint(20, reorder_cycles - 120), 3)
            elif fate == "partial":
                upto = early - 1 if rng.random() < 0.5 else rng.randint(number, early - 1)
                at = held_at + reorder_cycles + rng.randint(40, timeout_cycles - reorder_cycles - 80)
                self.send(rng.choice(lines), session, number, upto - number + 1, at)
            elif fate == "window":
                # WINDOW - 1 holders above L fill the window, and the last start finds it full with L ended and
                # takes L's slot. The numbers between the holders then come one gap at a time, so that each
                # holder is L in turn, the last one until the final gap is filled.
                entries = [int(blocker)]
                holders = []
                for index in range(window):
                    first = top + rng.randint(1, 3)
                    count = rng.randint(1, 2)
                    # The last start must see L's END, which the engine decides six cycles after it at the
                    # earliest and L shows five cycles later.
                    wait = rng.randint(3, 12) if index < window - 1 else rng.randint(15, 60)
                    self.send(rng.choice(lines), session, first, count, max(self.free) + wait)
                    holders.append((top, first))
                    entries.append(min(set(range(seq.INDEX_SIZE)) - set(entries)))
                    top = first + count
                last = (holders[-1][1] - base, entries[-1])
                for low, first in holders:
                    self.send(rng.choice(lines), session, low, first - low, max(self.free) + rng.randint(20, 60))
            elif fate == "quota":
                self.refused(rng.choice(lines), session, top, rng.randint(1, 4),
                             max(self.free) + rng.randint(5, reorder_cycles - 120))
            following[session] = top
            last_held[session] = last

            # A heartbeat at E now and then, ahead of the next change
            cycle = max(self.free) + 3 * timeout_cycles + 50
            if rng.random() < 0.5:
                self.heartbeat(rng.choice((LINE_A, LINE_B)), session, following[session], cycle - 100)
            session = 3 - session

        self.acct = [(1, self.bases[1], following[1] - 1), (2, self.bases[2], following[2] - 1)]
        self.cycles = max(self.free) + 3 * timeout_cycles + 400

    def generate(self):
        spec, rng = self.spec, self.rng
        if spec.get("pattern") == "takeover":
            self.generate_takeovers()
            return
        if spec.get("pattern") == "reuse":
            self.generate_reuse()
            return
        exact = spec["exact"]
        bursts = spec.get("bursts", 40 if exact else 60)
        max_count = spec.get("max_count", 4)
        timeout_cycles = cycles_of(spec["reorder_ns"] + spec["recover_ns"])
        session = 1
        first = FIRST_SESSION_BASE + rng.randint(0, 500)
        low = first
        change_at = bursts // 2 if spec.get("sessions", 1) > 1 else -1
        lag_at = change_at - 1 if spec.get("lag") else -1
        lagging = []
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
                # B's copies of the old session's last packets come inside the drain.
                if lagging:
                    for old_first, old_count, old_valid in lagging:
                        self.send(LINE_B, 1, old_first, old_count, start + 3, old_valid)
                else:
                    for old_first, old_count in old_burst[-2:]:
                        self.send(LINE_B, 1, old_first, old_count, start + 3)
                first += count
                cycle = max(self.free) + (200 if exact else rng.randint(0, 20))
            venue = []
            size = rng.randint(8, 12) if burst == lag_at else rng.randint(1, 8)
            for _ in range(size):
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
                if burst == lag_at and line == LINE_A:
                    # One hole with a full window above it, and the rest for B alone
                    hole = rng.randint(1, len(venue) - spec["window"] - 2)
                    keep = venue[:hole] + venue[hole + 1:hole + 1 + spec["window"]]
                elif burst == lag_at:
                    rng.shuffle(keep)
                elif rng.random() < spec.get("reorder", 0.4):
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
                    if line == LINE_B and burst == lag_at:
                        lagging.append((number, count, valid))
                        continue
                    delay = 0 if together and position == 0 else rng.randint(0, 3)
                    self.send(line, session, number, count, start + delay, valid)
                    start = self.free[line]

            # Recovery: a range that a line lost, cut as one packet, or a late copy.
            if burst != lag_at and (rng.random() < spec.get("recovery", 0.5) or together):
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
        if words[0] == "c":
            traffic.controls[DIRECTED_START + int(words[1])] = int(words[2])
            last = max(last, DIRECTED_START + int(words[1]))
            continue
        line = "ABR".index(words[1])
        if words[0] == "h":
            packet = Packet(len(traffic.packets), line, session, int(words[2]), 0, 0, heartbeat=True)
            packet.events = [(int(words[3]), KIND_PKT, 0)]
        elif words[0] == "r":
            packet = Packet(len(traffic.packets), line, session, int(words[2]), int(words[3]), 0, refused=True)
            packet.events = [(int(words[4]), KIND_REFUSED, 0)]
        else:
            first, count, start = (int(word) for word in words[2:5])
            msgs = [] if words[5] == "-" else [int(word) for word in words[5].split(",")]
            end = int(options.get("end", (msgs or [start])[-1] + 1))
            packet = Packet(len(traffic.packets), line, session, first, count, len(msgs))
            packet.events = ([(start, KIND_PKT, 0)] + [(at, KIND_MSG, index) for index, at in enumerate(msgs)]
                             + [(end, KIND_END, len(msgs))])
        packet.events = [(DIRECTED_START + at, kind, index) for at, kind, index in packet.events]
        tq_cycle[packet.pid] = DIRECTED_START + int(options.get("tq", packet.events[0][0] - DIRECTED_START))
        traffic.packets.append(packet)
        last = max(last, packet.events[-1][0])
    for packet in traffic.packets:
        packet.tq = (now_tq(tq_cycle[packet.pid]) + packet.line) & MASK40
    traffic.cycles = last + 3 * cycles_of(spec["reorder_ns"] + spec["recover_ns"]) + 400
    check_port_rules(spec["name"], traffic)
    return traffic


def check_port_rules(name, traffic):
    """One event a cycle a line, one start a cycle for the feed, starts of a line three cycles apart, a first
    MSG after its PKT, events in order."""
    seen, starts, start_cycles = set(), {}, set()
    for packet in traffic.packets:
        cycles = [at for at, _, _ in packet.events]
        if cycles != sorted(set(cycles)):
            sys.exit(f"{name}: packet {packet.pid} has its events out of order")
        for at in cycles:
            if (at, packet.line) in seen:
                sys.exit(f"{name}: two events on line {packet.line} in cycle {at}")
            seen.add((at, packet.line))
        if cycles[0] in start_cycles:
            sys.exit(f"{name}: two starts in cycle {cycles[0]}")
        start_cycles.add(cycles[0])
        starts.setdefault(packet.line, []).append((cycles[0], cycles[-1]))
    for line, spans in starts.items():
        spans.sort()
        for (first, last), (later, _) in zip(spans, spans[1:]):
            if later - first < PKT_SPACING or later <= last:
                sys.exit(f"{name}: a start on line {line} in cycle {later} meets the packet of cycle {first}")


# MODEL HARNESS
class Result:
    def __init__(self, model):
        self.model = model
        self.packets = {packet.tag.pid: packet for packet in model.packets}

    def verdict(self, pid, index):
        return self.codes.get((pid, index))

    def fill(self):
        self.codes = {(packet.tag.pid, index): code for _, packet, index, code in self.model.verdicts}
        return self


def model_events(traffic):
    schedule = {}
    for cycle, line, kind, index, packet in traffic.events():
        if kind in (KIND_PKT, KIND_REFUSED):
            event = dict(kind=KIND_NAMES[kind], line=line, session=packet.session, seq=packet.first,
                         count=packet.count, cell=packet.pid % 1024, tq=packet.tq, heartbeat=int(packet.heartbeat),
                         tag=packet)
        elif kind == KIND_MSG:
            event = dict(kind="MSG", line=line, index=index)
        else:
            event = dict(kind="END", line=line, index=index, trunc=int(packet.valid < packet.count))
        schedule.setdefault(cycle, []).append(event)
    return schedule


def run_model(spec, traffic, watch=None):
    """The model over the traffic, stepping every cycle with an event and every idle cycle in which it
    releases, flushes, ends a drain or makes a due record. watch, when given, sees the model after every step."""
    model = seq.SequencerModel(dict(window=spec["window"], reorder_to=spec["reorder_ns"],
                                    recover_to=spec["recover_ns"], start_seq=START_SEQ,
                                    silence_to=spec.get("silence_ns", SILENCE_NS),
                                    drain_to=spec.get("drain_ns", 0), ports=(0, 1, 2), now_of=now_tq))
    schedule = model_events(traffic)
    cycles = sorted(set(schedule) | set(traffic.controls)) + [traffic.cycles]
    cycle = 0
    for target in cycles:
        while cycle < target:
            if not model.busy():
                wake = model.wakeup()
                if wake is None:
                    break
                while cycle < target and now_tq(cycle) < wake:
                    cycle += max(1, int((wake - now_tq(cycle)) / 10.5))
                if cycle >= target:
                    break
            model.step(cycle, now_tq(cycle))
            if watch is not None:
                watch(model)
            cycle += 1
        if target == traffic.cycles:
            break
        if target in traffic.controls:
            model.set_enable(traffic.controls[target], target)
        model.step(target, now_tq(target), schedule.get(target, []))
        if watch is not None:
            watch(model)
        cycle = target + 1
    return Result(model).fill()


def conflict_of(traffic, result):
    """The first cycle of a due record with a start, heartbeat or REFUSED event within RECORD_SLACK after it."""
    starts = sorted(cycle for cycle, _, kind, _, _ in traffic.events() if kind in (KIND_PKT, KIND_REFUSED))
    for cycle, ring, fields in result.model.records:
        if ring != 2 or not fields.get("due"):
            continue
        if any(cycle <= start <= cycle + RECORD_SLACK for start in starts):
            return cycle
    return None


def room_conflict_of(result):
    """The port cycle of the first window-full or quota decision within LOSS_ROOM_CYCLES after a loss that
    declared numbers, where the hole queue may lack room for another."""
    model = result.model
    for read in model.room_reads:
        if any(0 < read - declared <= LOSS_ROOM_CYCLES for declared in model.declared):
            return read - seq.START_DECISION
    return None


def settle_traffic(spec, traffic):
    """Delay the traffic after every due record that a start could meet, and after every loss that declared
    numbers that a window-full or quota decision could meet, until none can."""
    for _ in range(500):
        result = run_model(spec, traffic)
        found = [cycle for cycle in (conflict_of(traffic, result), room_conflict_of(result)) if cycle is not None]
        if not found:
            return result
        cycle = min(found)
        shift = RECORD_SLACK + 2
        for packet in traffic.packets:
            packet.events = [(at + shift if at >= cycle else at, kind, index) for at, kind, index in packet.events]
            packet.tq = packet_time(packet)
        traffic.controls = {at + shift if at >= cycle else at: value for at, value in traffic.controls.items()}
        traffic.cycles += shift
    sys.exit(f"{spec['name']}: traffic does not settle")


class ReuseWatch:
    """L of the releasing context as the model moves, with its distance from its session's first number and its
    entry. An insert takes the lowest free entry, or the highest when the insert of the cycle before took the
    lowest. A reuse is an L at the distance and entry of the last L before it, which belonged to the other
    session."""

    def __init__(self, bases):
        self.bases = bases
        self.numbers = {}           # entry number of each packet in the index
        self.lowest_taken = None    # cycle of the last insert that took the lowest free entry
        self.last = None            # (packet, session, distance, entry)
        self.reuses = []

    def __call__(self, model):
        live = [entry for context in model.contexts() for entry in context.entries]
        for packet in [packet for packet in self.numbers if packet not in live]:
            del self.numbers[packet]
        for packet in [packet for packet in live if packet not in self.numbers]:
            free = set(range(seq.INDEX_SIZE)) - set(self.numbers.values())
            if self.lowest_taken == model.cycle - 1:
                self.numbers[packet] = max(free)
            else:
                self.numbers[packet] = min(free)
                self.lowest_taken = model.cycle
        context = model.releasing()
        lowest = model.lowest_waiting(context) if context is not None else None
        if lowest is None or self.last is not None and lowest is self.last[0]:
            return
        held = (lowest, lowest.session, lowest.first - self.bases[lowest.session], self.numbers[lowest])
        if self.last is not None and self.last[1] != held[1] and self.last[2:] == held[2:]:
            self.reuses.append(lowest)
        self.last = held


def reach_of(spec, traffic):
    """The reuses of the model's run, each with the reasons of the lost records that name it."""
    watch = ReuseWatch(traffic.bases)
    result = run_model(spec, traffic, watch)
    reasons = []
    for packet in watch.reuses:
        named = [fields["reason"] for _, ring, fields in result.model.records if ring == 2
                 and fields["kind"] == LOST and fields["tq"] == packet.tq and fields["line"] == packet.line]
        reasons.append(named[0] if named else None)
    return reasons


LETTER = {seq.DELIVER: "D", seq.HELD: "H", seq.DUP: "U", seq.DROP: "X"}


def check_directed(spec, traffic, result):
    """The model's results against the hand-worked ones; any difference stops the generator."""
    packets = [packet for packet in traffic.packets if not packet.heartbeat and not packet.refused]
    wrong = []
    if len(packets) != len(spec["verdicts"]) or len(packets) != len(spec["outcomes"]):
        wrong.append("the worked verdicts or outcomes do not name every packet")
    for packet, want, outcome in zip(packets, spec["verdicts"], spec["outcomes"]):
        got = "".join(LETTER.get(result.verdict(packet.pid, index), "-") for index in range(packet.valid))
        out = result.packets[packet.pid].outcome if packet.pid in result.packets else None
        got_outcome = None if out is None else (out["first"], out["count"], int(out["held"]))
        if got != want or got_outcome != outcome:
            wrong.append(f"packet {packet.pid}: verdicts {got} outcome {got_outcome}, worked {want} {outcome}")
    sent = {packet.tag.pid: cycle for cycle, packet, _ in result.model.outcomes}
    for position in spec["at_end"]:
        packet = packets[position]
        decided = result.packets[packet.pid].end_decided
        if sent.get(packet.pid) != decided:
            wrong.append(f"packet {packet.pid}: outcome in cycle {sent.get(packet.pid)}, worked at the decision of its "
                         f"END in cycle {decided}")
    if spec["truncs"] is not None:
        got_truncs = [int(result.packets[packet.pid].outcome["trunc"]) if packet.pid in result.packets
                      and result.packets[packet.pid].outcome is not None else None for packet in packets]
        if got_truncs != list(spec["truncs"]):
            wrong.append(f"outcome TRUNC flags {got_truncs}, worked {list(spec['truncs'])}")
    got_records = sorted((ring, fields["kind"], fields["seq_first"], fields["seq_last"], fields["reason"],
                          fields["line"]) for _, ring, fields in result.model.records)
    if got_records != sorted(spec["records"]):
        wrong.append(f"records {got_records}, worked {sorted(spec['records'])}")
    if spec["named"] is not None:
        named = packets[spec["named"]].tq
        times = sorted({fields["tq"] for _, ring, fields in result.model.records if ring == 2})
        if times != [named]:
            wrong.append(f"gap and lost records carry packet times {times}, worked {named}")
    for name, value in spec["counts"].items():
        if result.model.counts[name] != value:
            wrong.append(f"{name} {result.model.counts[name]}, worked {value}")
    if spec.get("skews") is not None:
        got_skews = sorted(value for _, value in result.model.skews)
        if got_skews != sorted(spec["skews"]):
            wrong.append(f"skews {got_skews}, worked {sorted(spec['skews'])}")
    if conflict_of(traffic, result) is not None and not spec["starts_near_records"]:
        wrong.append(f"a start falls within {RECORD_SLACK} cycles of the due record at {conflict_of(traffic, result)}")
    if wrong:
        sys.exit(f"{spec['name']}: the model differs from the worked case: " + "; ".join(wrong))


# OUTPUT
COUNTERS = ("DELIVERED", "DUPLICATE", "HELD", "GAPS", "LOST", "STALE", "SESSIONS", "REORDER", "LATE_RECOV", "SKEW")


def check_once(spec, result):
    """No number both streamed and lost in the model, for a directed case without worked results."""
    streamed = {packet.first + fields["first"] + index for _, packet, fields in result.model.outcomes
                for index in range(fields["count"])}
    lost = [number for _, ring, fields in result.model.records if ring == 2 and fields["kind"] == LOST
            for number in range(fields["seq_first"], fields["seq_last"] + 1)]
    if len(lost) != len(set(lost)) or streamed & set(lost):
        sys.exit(f"{spec['name']}: the model streams or loses a number twice")


def write_case(spec, out):
    if spec.get("directed"):
        traffic = directed_traffic(spec)
        result = run_model(spec, traffic)
        if spec["exact"]:
            check_directed(spec, traffic, result)
        else:
            check_once(spec, result)
        # The testbench keys a packet's results by its cell, so a case of more than 1,024 packets is checked
        # against the worked results here and by the testbench's own rules there.
        if not spec["exact"] or spec["scoreboard"]:
            result = None
    else:
        traffic = Traffic(spec)
        traffic.generate()
        check_port_rules(spec["name"], traffic)
        for packet in traffic.packets:
            packet.tq = packet_time(packet)
        result = settle_traffic(spec, traffic) if spec["exact"] else None
        if spec.get("pattern") == "reuse":
            reach = reach_of(spec, traffic)
            if not reach:
                sys.exit(f"{spec['name']}: no early packet takes the distance and entry of the other session's L")
            if spec.get("reach"):
                names = {None: "none", TIMEOUT: "timeout", WINDOW: "window", QUOTA: "quota"}
                tally = Counter(names.get(reason, str(reason)) for reason in reach)
                print(f"{spec['name']}: {len(reach)} reuses, lost records naming them: "
                      + ", ".join(f"{name} {tally[name]}" for name in ("none", "timeout", "window", "quota")))
    name = spec["name"]
    path = os.path.join(out, name + ".txt")
    with open(path, "w") as handle:
        # 2 marks a directed case with the model's results, 3 one that the testbench checks by its own rules.
        flag = (3 if result is None else 2) if spec.get("directed") else int(spec["exact"])
        handle.write(f"case {name} {spec['window']} {spec['reorder_ns']} {spec['recover_ns']} {START_SEQ} "
                     f"{spec.get('silence_ns', SILENCE_NS)} {spec.get('drain_ns', 0)} {flag} {traffic.cycles}\n")
        for session, low, high in traffic.acct:
            handle.write(f"acct {session} {low} {high}\n")
        for cycle, enable in sorted(traffic.controls.items()):
            handle.write(f"ctl {cycle} {enable}\n")
        for cycle, line, kind, index, packet in traffic.events():
            handle.write(f"ev {cycle} {line} {kind} {int(packet.heartbeat)} {int(packet.valid < packet.count)} "
                         f"{packet.session} {packet.first} {packet.count} {index} {packet.pid} {packet.tq}\n")
        if result is not None:
            model = result.model
            for _, packet, index, code in model.verdicts:
                handle.write(f"vd {packet.tag.pid} {index} {code}\n")
            order = 0
            for cycle, packet, fields in model.outcomes:
                early_out = int(packet.abandoned or packet.cut)
                position = -1
                if fields["count"]:
                    position, order = order, order + 1
                handle.write(f"po {packet.tag.pid} {fields['first']} {fields['count']} {int(fields['held'])} "
                             f"{int(fields['gap'])} {early_out} {position} {int(fields['trunc'])}\n")
            for cycle, ring, fields in model.records:
                handle.write(f"rec {ring} {fields['kind']} {fields['seq_first']} {fields['seq_last']} "
                             f"{fields['reason']} {fields['line']} {fields['tq']} {cycle} {int(bool(fields.get('due')))}\n")
            for _, value in model.skews:
                handle.write(f"sk {value & 0xFFFFFFFF}\n")
            handle.write("cnt " + " ".join(str(model.counts[name]) for name in COUNTERS) + "\n")
        handle.write("done\n")
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", nargs="*", help="case names to write (all when left out)")
    parser.add_argument("--skip", nargs="*", default=[], help="case names to leave out")
    parser.add_argument("--list", action="store_true", help="print the case names and stop")
    parser.add_argument("--keep-going", action="store_true",
                        help="leave out a case whose model results differ from the worked ones, write the others, "
                             "and fail at the end")
    parser.add_argument("--reach", action="store_true",
                        help="print how often each case of the reuse kinds reaches an earlier session's L entry")
    parser.add_argument("--seeds", type=seed_list,
                        help="random cases of every kind at these seeds (101..120 or 101,105) instead of the suite")
    args = parser.parse_args()
    specs = probe_cases(args.seeds) if args.seeds else CASES + list(DIRECTED.values())
    if args.list:
        print("\n".join(spec["name"] for spec in specs))
        return
    known = {spec["name"] for spec in specs}
    unknown = [name for name in (args.only or []) + args.skip if name not in known]
    if unknown:
        sys.exit(f"unknown cases {unknown}")
    os.makedirs(args.out, exist_ok=True)
    names, failed = [], []
    for spec in specs:
        if args.only and spec["name"] not in args.only:
            continue
        if spec["name"] in args.skip:
            continue
        try:
            names.append(write_case(dict(spec, reach=args.reach), args.out))
        except SystemExit as stop:
            if not args.keep_going:
                raise
            print(stop.code, file=sys.stderr)
            failed.append(spec["name"])
    with open(os.path.join(args.out, "cases.lst"), "w") as handle:
        for name in names:
            handle.write(os.path.join(args.out, name + ".txt") + "\n")
    print(f"{len(names)} cases in {args.out}")
    if failed:
        sys.exit(f"not written: {' '.join(failed)}")


if __name__ == "__main__":
    main()
