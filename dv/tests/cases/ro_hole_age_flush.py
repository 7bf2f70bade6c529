"""New-session packets held during a flush in the opposite order of their numbers: the hole below them ages
from the earlier one."""

from reorder_feed import copy, packet, scenario

# The old session leaves four holes, so the flush takes several record steps, and its held packets
# come on A only, so the window keeps room. A's 20-29 starts the change and B's 10-19 comes 15 ns
# later, inside the flush, so the head is B's packet while the earliest packet time above the new
# hole 1-9 is A's.


def build():
    old, new = "SESSION-01", "SESSION-02"
    packets = [packet(90, 10, [copy("A", 0), copy("B", 300)], session=old)]
    for number, first in enumerate((105, 115, 125, 135)):
        start = 1000.0 + 500.0 * number
        packets.append(packet(first, 5, [copy("A", start)], session=old))
    packets += [
        packet(20, 10, [copy("A", 5000)], session=new),
        packet(10, 10, [copy("B", 5015)], session=new),
        packet(30, 10, [copy("A", 20000), copy("B", 20300)], session=new),
    ]
    return scenario("ro_hole_age_flush", 48, packets, window=8, reorder_ns=5000, recover_ns=5000)
