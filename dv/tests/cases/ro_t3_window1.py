"""Window of one: arrival 102, 101, 100 after 99 on line A."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(99, 1, [copy("A", 0)]),
        packet(102, 1, [copy("A", 1000)]),
        packet(101, 1, [copy("A", 2000)]),
        packet(100, 1, [copy("A", 3000)]),
        packet(103, 1, [copy("A", 4000)]),
    ]
    return scenario("ro_t3_window1", 27, packets, window=1, reorder_ns=20000,
                    recover_ns=20000)
