"""Line B lags in the old session and its packet starts inside the drain below the packet of line A that
holds the window of one. The start declares the hole below it lost and the packet is at the run, so it is
streamed at once. The flush declares the hole up to the held packet lost and streams that packet."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


def build():
    packets = [
        packet(10, 1, [copy("A", at(0))], session=OLD),
        packet(14, 1, [copy("A", at(200))], session=OLD),
        packet(1000, 1, [copy("A", at(400))], session=NEW),
        packet(12, 1, [copy("B", at(600))], session=OLD),
    ]
    # Timeouts of 5 us keep the old hole's gap record well clear of the drain end.
    feed = feed_entry(1, 5000, 5000, lines=["A", "B"], start_seq=1000, drain_to_ns=1500,
                      silence_to_ns=100000)
    result = scenario("ro_drain_lagging_below", 93, packets, feed=feed, build="small")

    # Expected from the window-full and session rules
    result["accounting"] = {
        "feed": 0, "session": OLD, "numbers": [10, 14],
        "lost_records": [[11, 11, "ATK_LR_WINDOW"], [13, 13, "ATK_LR_SESSION"]],
        "stream": [[OLD, 10, 0], [OLD, 12, 1], [OLD, 14, 1], [NEW, 1000, 0]],
    }
    result["ring_rules"] = {2: {"written": 4, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 1, "feed GAPS": 2, "feed LOST": 2,
                              "feed SESSIONS": 2}
    return result
