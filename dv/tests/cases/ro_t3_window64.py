"""Window of 64 filled in reverse order, then a packet below the head and the missing one."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(99, 1, [copy("A", 0)])]
    for index, seq in enumerate(range(165, 101, -1)):
        packets.append(packet(seq, 1, [copy("A", 1000 + index * 150)]))
    packets += [
        packet(101, 1, [copy("A", 12000)]),
        packet(100, 1, [copy("A", 13000)]),
        packet(166, 1, [copy("A", 14000)]),
    ]
    return scenario("ro_t3_window64", 28, packets, window=64, reorder_ns=50000,
                    recover_ns=50000)
