"""Line A moves to a new session while line B's copy of the old session's last packet is still arriving
when the drain ends. The cut packet streams what came before the drain end, and the numbers it announced
beyond the cut are declared lost with the reason session once, after their gap record."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


def lengths(count):
    """Bodies of 8 to 12 bytes, 10 to 14 with the length field."""
    return [8 + index % 5 for index in range(count)]


def build(name="ro_drain_cut_announced", build="small", seed=83, long_count=50):

    # The drain ends about 384 cycles after A's session change, inside B's long packet.
    packets = [
        packet(10, 5, [copy("A", at(0)), copy("B", at(400))], session=OLD, length=lengths(5)),
        packet(1000, 1, [copy("A", at(300))], session=NEW, length=lengths(1)),
        packet(15, long_count, [copy("B", at(600))], session=OLD, length=lengths(long_count)),
    ]
    feed = feed_entry(4, 100000, 100000, lines=["A", "B"], start_seq=1000, drain_to_ns=1000,
                      silence_to_ns=100000)
    result = scenario(name, seed, packets, feed=feed, build=build)
    result["accounting"] = {"feed": 0, "session": OLD, "numbers": [10, 14 + long_count],
                            "lost_reason": 3, "lost_at_least": 1, "gap_marker": [[NEW, 1000]]}
    return result
