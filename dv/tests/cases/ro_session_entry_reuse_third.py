"""Three sessions, so the third takes the context of the first. The first session's held packet 206 (key
6) is filled and released, the second runs in order, and the third session's held packet 7 has the same
key and takes the same entry. Its hole 2-6 takes the reveal time of 7, and the fill closes it in time."""

from reorder_feed import at, copy, feed_entry, packet, scenario

FIRST, SECOND, THIRD = "SESSION-01", "SESSION-02", "SESSION-03"


def build():
    packets = [
        packet(200, 1, [copy("A", at(0))], session=FIRST),
        packet(206, 1, [copy("B", at(300))], session=FIRST),
        packet(201, 5, [copy("A", at(600))], session=FIRST),
        packet(1, 4, [copy("A", at(1000))], session=SECOND),
        packet(5, 4, [copy("A", at(1300))], session=SECOND),
        packet(1, 1, [copy("A", at(3000))], session=THIRD),
        packet(7, 1, [copy("A", at(5000))], session=THIRD),
        packet(2, 5, [copy("A", at(5300))], session=THIRD),
    ]
    feed = feed_entry(8, 2000, 2000, lines=["A", "B"], start_seq=1, drain_to_ns=1000,
                      silence_to_ns=100000)
    result = scenario("ro_session_entry_reuse_third", 133, packets, feed=feed, build="small")

    # The hole 2-6 is due at 5000 + 768 cycles and filled at 5300
    result["accounting"] = {
        "feed": 0, "session": THIRD, "numbers": [1, 7],
        "lost_records": [],
        "stream": [[FIRST, 200, 0], [FIRST, 201, 0], [FIRST, 206, 0], [SECOND, 1, 0], [SECOND, 5, 0],
                   [THIRD, 1, 0], [THIRD, 2, 0], [THIRD, 7, 0]],
    }
    result["ring_rules"] = {2: {"written": 0, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 2, "feed GAPS": 0, "feed LOST": 0,
                              "feed SESSIONS": 3, "feed STALE": 0}
    return result
