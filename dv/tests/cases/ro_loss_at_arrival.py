"""A heartbeat reveals a hole, and the packet above it starts 0.5 us before the lost timeout, its messages
arriving as the hole is declared: the loss takes only the numbers below it."""

from reorder_feed import copy, heartbeat, packet, scenario


def build():
    packets = [
        packet(1, 10, [copy("A", 0), copy("B", 300)]),
        heartbeat(31, [copy("A", 1000), copy("B", 1300)]),
        packet(21, 53, [copy("A", 40850, length=60), copy("B", 41150, length=60)]),
        packet(74, 5, [copy("A", 60000), copy("B", 60300)]),
    ]
    return scenario("ro_loss_at_arrival", 67, packets, window=8, reorder_ns=20000, recover_ns=20000)
