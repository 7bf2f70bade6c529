"""Line A moves to a new session while line B's old-session packet is held above a hole and still
arriving. A recovery packet above it starts inside the drain with the window of one full and is a reorder
drop, because the lowest held packet has not ended. The flush declares the hole lost and streams B's
packet."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


def build():
    # B's packet of 50 messages arrives from cycle 200 to about 540 on the small build.
    packets = [
        packet(10, 1, [copy("A", at(0))], session=OLD),
        packet(1000, 1, [copy("A", at(100))], session=NEW),
        packet(14, 50, [copy("B", at(200))], session=OLD),
        packet(70, 1, [copy("R", at(300))], session=OLD),
    ]
    feed = feed_entry(1, 2000, 2000, start_seq=1000, drain_to_ns=1500, silence_to_ns=100000)
    result = scenario("ro_drain_lagging_unended", 94, packets, feed=feed, build="small")

    # Expected from the window-full and session rules
    result["accounting"] = {
        "feed": 0, "session": OLD, "numbers": [10, 63],
        "lost_records": [[11, 13, "ATK_LR_SESSION"]],
        "stream": [[OLD, 10, 0], [OLD, 14, 1], [NEW, 1000, 0]],
    }
    result["ring_rules"] = {2: {"written": 2, "dropped": 0}, 3: {"written": 1, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 1, "feed HELD": 1, "feed GAPS": 1, "feed LOST": 1,
                              "feed SESSIONS": 2}
    return result
