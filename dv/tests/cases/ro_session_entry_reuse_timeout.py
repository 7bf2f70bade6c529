"""The new session's held packet 12 on the first session's entry and key, with no fill for 2-11 before
both timeouts. The gap and lost records are due 768 and 1536 cycles after 12's start and name 12's line A
and packet time, not line B and the time of the first session's 111. The late fill is a duplicate."""

from reorder_feed import at, copy, packet, scenario
from ro_session_entry_reuse import NEW, OLD, held_on_reused_entry, reuse_feed


def build():
    packets = held_on_reused_entry() + [packet(2, 10, [copy("A", at(7000))], session=NEW)]
    result = scenario("ro_session_entry_reuse_timeout", 134, packets, feed=reuse_feed(), build="small")

    # Both records name 12, the only item of the hole
    result["accounting"] = {
        "feed": 0, "session": NEW, "numbers": [1, 12],
        "lost_records": [[2, 11, "ATK_LR_TIMEOUT"]],
        "stream": [[OLD, 100, 0], [OLD, 101, 0], [OLD, 111, 0], [NEW, 1, 0], [NEW, 12, 1]],
    }
    result["ring_rules"] = {2: {"written": 2, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 2, "feed GAPS": 1, "feed LOST": 1,
                              "feed SESSIONS": 2, "feed DUPLICATE": 10}
    result["record_timing"] = True
    return result
