"""A heartbeat 2^20 numbers ahead of E, and B filling the start of the hole before its timeouts."""

from reorder_feed import copy, heartbeat, packet, scenario

FAR = 100 + (1 << 20)


def build():
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        heartbeat(FAR, [copy("A", 1000), copy("B", 1300)]),
        packet(100, 10, [copy("B", 3000)]),
        packet(FAR, 5, [copy("A", 50000), copy("B", 50300)]),
    ]
    return scenario("ro_heartbeat_far", 49, packets, window=8, reorder_ns=20000, recover_ns=20000)
