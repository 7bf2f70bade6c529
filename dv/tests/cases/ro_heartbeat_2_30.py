"""A heartbeat 2^30 ahead of E: one lost record of 2^30 numbers after both timeouts, then the feed goes on."""

from reorder_feed import copy, heartbeat, packet, scenario

FAR = 11 + (1 << 30)


def build():
    packets = [
        packet(1, 10, [copy("A", 0), copy("B", 300)]),
        heartbeat(FAR, [copy("A", 1000), copy("B", 1300)]),
        packet(FAR, 5, [copy("A", 50000), copy("B", 50300)]),
    ]
    return scenario("ro_heartbeat_2_30", 69, packets, window=8, reorder_ns=20000, recover_ns=20000)
