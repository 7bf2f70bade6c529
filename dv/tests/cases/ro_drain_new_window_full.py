"""An early new-session packet starts inside the drain while an old-session packet holds the window of
one, and is a reorder drop. Its numbers are declared lost with the hole that a later new-session packet
reveals after the flush."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


def build():
    # The flush ends about 600 cycles after the change, well before 1010 starts.
    packets = [
        packet(10, 1, [copy("A", at(0))], session=OLD),
        packet(14, 1, [copy("A", at(200))], session=OLD),
        packet(1000, 1, [copy("A", at(400))], session=NEW),
        packet(1005, 1, [copy("A", at(600))], session=NEW),
        packet(1010, 1, [copy("A", at(2000)), copy("B", at(2100))], session=NEW),
    ]
    # Timeouts of 5 us keep the old hole's gap record well clear of the drain end.
    feed = feed_entry(1, 5000, 5000, lines=["A", "B"], start_seq=1000, drain_to_ns=1500,
                      silence_to_ns=100000)
    result = scenario("ro_drain_new_window_full", 95, packets, feed=feed, build="small")

    # Expected from the window-full, session and timeout rules
    result["accounting"] = {
        "feed": 0, "session": NEW, "numbers": [1000, 1010],
        "lost_records": [[1001, 1009, "ATK_LR_TIMEOUT"]],
        "stream": [[OLD, 10, 0], [OLD, 14, 1], [NEW, 1000, 0], [NEW, 1010, 1]],
    }
    result["ring_rules"] = {2: {"written": 4, "dropped": 0}, 3: {"written": 1, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 1, "feed HELD": 3, "feed GAPS": 2, "feed LOST": 2,
                              "feed SESSIONS": 2}
    return result
