"""One-message packets held at every other number, then one recovery packet across all of them: the
recovery copy meets a held number at every other message."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(1, 1, [copy("A", 0), copy("B", 300)])]
    for index in range(20):
        packets.append(packet(3 + 2 * index, 1, [copy("A", 1000 + 200 * index)]))
    packets.append(packet(2, 41, [copy("R", 6000)]))
    packets.append(packet(43, 5, [copy("A", 9000), copy("B", 9300)]))
    return scenario("ro_recovery_alternate_held", 64, packets, window=32, reorder_ns=20000, recover_ns=20000)
