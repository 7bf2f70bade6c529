"""Admission quota of three cells reached by held packets: the refusal declares the lowest hole lost."""

from reorder_feed import copy, feed_entry, packet, scenario


def build():
    packets = [
        packet(99, 1, [copy("A", 0)]),
        packet(101, 1, [copy("A", 1000)]),
        packet(102, 1, [copy("A", 2000)]),
        packet(103, 1, [copy("A", 3000)]),
        packet(104, 1, [copy("A", 4000), copy("B", 6000)]),
        packet(100, 1, [copy("B", 7000)]),
        packet(105, 1, [copy("A", 8000), copy("B", 8300)]),
    ]
    return scenario("ro_quota_held", 31, packets,
                    feed=feed_entry(8, 30000, 30000, adm_quota=3))
