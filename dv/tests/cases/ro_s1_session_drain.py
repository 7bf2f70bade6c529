"""A leads B by more than a packet time, long and short packets, and A moves to the new session having lost
the old session's last packet: B brings it inside the drain, and every number is streamed or lost once with
the joins from the leading copy."""

from reorder_feed import copy, feed_entry, packet, scenario

LEAD_NS = 1500.0


def build():
    old, new = "SESSION-01", "SESSION-02"
    packets = []
    seq = 1
    for index in range(8):
        base = 1000.0 * index
        count = 53 if index % 2 else 3
        copies = [copy("B", base + LEAD_NS)] if index == 7 else [copy("A", base), copy("B", base + LEAD_NS)]
        packets.append(packet(seq, count, copies, session=old))
        seq += count
    seq = 1
    for index in range(8, 14):
        base = 1000.0 * index
        count = 3 if index % 2 else 53
        packets.append(packet(seq, count, [copy("A", base), copy("B", base + LEAD_NS)], session=new))
        seq += count
    return scenario("ro_s1_session_drain", 71, packets,
                    feed=feed_entry(8, 20000, 20000, drain_to_ns=4000, silence_to_ns=1000000))
