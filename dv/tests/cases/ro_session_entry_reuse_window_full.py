"""Window 1. The new session's held packet 12 takes the first session's entry and key and becomes L, and
20 on line B then finds the window full: 2-11 are declared lost with reason WINDOW and name L, its line A
and packet time. 12 becomes ready, 20 takes the slot, and the fill 13-19 closes the next hole in time.
Timeouts of 20 us keep the hole timers quiet even on the first session's reveal time."""

from reorder_feed import at, copy, feed_entry, packet, scenario
from ro_session_entry_reuse import NEW, OLD, held_on_reused_entry


def build():
    packets = held_on_reused_entry() + [
        packet(20, 1, [copy("B", at(5300))], session=NEW),
        packet(13, 7, [copy("A", at(5600))], session=NEW),
    ]
    feed = feed_entry(1, 20000, 20000, lines=["A", "B"], start_seq=1, drain_to_ns=1000,
                      silence_to_ns=100000)
    result = scenario("ro_session_entry_reuse_window_full", 135, packets, feed=feed, build="small")

    # Expected from the window-full rule, L's reveal time being older than the start of 20
    result["accounting"] = {
        "feed": 0, "session": NEW, "numbers": [1, 20],
        "lost_records": [[2, 11, "ATK_LR_WINDOW"]],
        "stream": [[OLD, 100, 0], [OLD, 101, 0], [OLD, 111, 0], [NEW, 1, 0], [NEW, 12, 1], [NEW, 13, 0],
                   [NEW, 20, 0]],
    }
    result["ring_rules"] = {2: {"written": 2, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 3, "feed GAPS": 1, "feed LOST": 1,
                              "feed SESSIONS": 2, "feed STALE": 0}
    result["record_timing"] = True
    return result
