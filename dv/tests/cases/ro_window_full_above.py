"""Window of two: a packet above the head forces the lowest hole, and one above an arriving head is a reorder drop."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(99, 1, [copy("A", 0), copy("B", 300)]),
        packet(102, 1, [copy("A", 1000)]),
        packet(104, 1, [copy("A", 2000)]),
        packet(106, 1, [copy("A", 3000)]),
        packet(103, 1, [copy("B", 4000)]),
        packet(107, 4, [copy("A", 60000), copy("B", 60300)]),
        packet(170, 1, [copy("A", 61000)]),
        packet(112, 53, [copy("A", 62000)]),
        packet(180, 1, [copy("B", 62100)]),
        packet(111, 1, [copy("B", 63000)]),
        packet(171, 10, [copy("A", 110000), copy("B", 110300)]),
    ]
    return scenario("ro_window_full_above", 32, packets, window=2, reorder_ns=20000,
                    recover_ns=20000)
