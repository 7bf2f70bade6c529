"""B's copy of a held A packet starts while A's copy arrives, and A's copy is truncated after 30 messages."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(1, 53, [copy("A", 0), copy("B", 600)]),
        packet(54, 53, [copy("B", 5000)]),
        packet(107, 53, [copy("A", 2000, keep=30), copy("B", 2100)]),
        packet(160, 53, [copy("A", 8000), copy("B", 8600)]),
    ]
    return scenario("ro_t1_truncated_coverer", 25, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
