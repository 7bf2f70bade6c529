"""A session that crosses 2^32 with held packets on both sides of it."""

from reorder_feed import copy, packet, scenario

BASE = (1 << 32) - 75


def build():
    packets = []
    order = (0, 2, 1, 3, 5, 4, 6, 7)
    for slot, index in enumerate(order):
        packets.append(packet(BASE + 30 * index, 30, [copy("A", 1000.0 * slot), copy("B", 1000.0 * slot + 300)]))
    return scenario("ro_session_past_2_32", 68, packets, window=8, reorder_ns=20000, recover_ns=20000)
