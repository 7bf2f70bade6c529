"""Four packets held with a lost packet below each of them, and one recovery packet across all eight."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(1, 10, [copy("A", 0), copy("B", 300)])]
    for index in range(8):
        first = 11 + 10 * index
        if index % 2:
            packets.append(packet(first, 10, [copy("A", 1000 + 500 * index), copy("B", 1300 + 500 * index)]))
    packets.append(packet(11, 80, [copy("R", 8000)]))
    packets.append(packet(91, 10, [copy("A", 12000), copy("B", 12300)]))
    return scenario("ro_recovery_four_held", 63, packets, window=8, reorder_ns=20000, recover_ns=20000)
