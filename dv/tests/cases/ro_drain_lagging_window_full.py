"""Line B lags in the old session and its packet starts inside the drain with the window of one held by an
ended packet of line A. The old session is sequenced as usual, so the start declares the hole below the
held packet lost, the held packet is streamed, and the lagging packet takes its slot. The flush then
declares the hole between them lost and streams the lagging packet."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


def build(name="ro_drain_lagging_window_full", build="small", seed=91):

    # The drain of 1500 ns lasts about 576 cycles from the change at cycle 400.
    packets = [
        packet(10, 1, [copy("A", at(0))], session=OLD),
        packet(14, 1, [copy("A", at(200))], session=OLD),
        packet(1000, 1, [copy("A", at(400))], session=NEW),
        packet(16, 1, [copy("B", at(600))], session=OLD),
    ]
    feed = feed_entry(1, 2000, 2000, lines=["A", "B"], start_seq=1000, drain_to_ns=1500,
                      silence_to_ns=100000)
    result = scenario(name, seed, packets, feed=feed, build=build)

    # Expected from the window-full and session rules
    result["accounting"] = {
        "feed": 0, "session": OLD, "numbers": [10, 16],
        "lost_records": [[11, 13, "ATK_LR_WINDOW"], [15, 15, "ATK_LR_SESSION"]],
        "stream": [[OLD, 10, 0], [OLD, 14, 1], [OLD, 16, 1], [NEW, 1000, 0]],
    }
    result["ring_rules"] = {2: {"written": 4, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 2, "feed GAPS": 2, "feed LOST": 2,
                              "feed SESSIONS": 2}
    return result
