"""A recovery packet spanning a held packet, and an early packet spanning a held one."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(152, 1, [copy("A", 0), copy("B", 300)]),
        packet(161, 3, [copy("A", 1000), copy("B", 1300)]),
        packet(153, 18, [copy("R", 2000)]),
        packet(171, 5, [copy("A", 3000), copy("B", 3300)]),
        packet(180, 3, [copy("A", 5000), copy("B", 5300)]),
        packet(177, 14, [copy("B", 6000)]),
        packet(176, 1, [copy("A", 7000)]),
        packet(191, 5, [copy("A", 8000), copy("B", 8300)]),
    ]
    return scenario("ro_t4_straddle", 29, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
