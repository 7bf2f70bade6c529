"""A new session starts while the old session's held packets fill the window: the packet that starts the change
finds no room."""

from reorder_feed import copy, packet, scenario

# The old session leaves four holes with each held packet on A and B, so its eight entries fill the window
# when A's 20-29 starts the change. B's 10-19 comes 15 ns later, after some entries have left.


def build():
    old, new = "SESSION-01", "SESSION-02"
    packets = [packet(90, 10, [copy("A", 0), copy("B", 300)], session=old)]
    for number, first in enumerate((105, 115, 125, 135)):
        start = 1000.0 + 500.0 * number
        packets.append(packet(first, 5, [copy("A", start), copy("B", start + 200)], session=old))
    packets += [
        packet(20, 10, [copy("A", 5000)], session=new),
        packet(10, 10, [copy("B", 5015)], session=new),
        packet(30, 10, [copy("A", 20000), copy("B", 20300)], session=new),
    ]
    return scenario("ro_flush_window_full", 48, packets, window=8, reorder_ns=5000, recover_ns=5000)
