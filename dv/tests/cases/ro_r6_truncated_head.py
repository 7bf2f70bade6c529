"""A held head is filled below while it still arrives, then truncates; B's copy fills the new hole."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(47, 53, [copy("A", 0), copy("B", 400)]),
        packet(100, 10, [copy("B", 1050)]),
        packet(110, 53, [copy("A", 1000, keep=30), copy("B", 1600)]),
        packet(163, 53, [copy("A", 3000), copy("B", 3400)]),
    ]
    return scenario("ro_r6_truncated_head", 30, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
