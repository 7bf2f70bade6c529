"""A's copies are cut inside a message now and then while B's arrive whole: B's rest is joined at its
arrival and the stream is A's part, then B's rest."""

from reorder_feed import copy, packet, scenario


def build():
    packets = []
    seq = 1
    for index in range(8):
        base = 2000.0 * index
        keep = (10, None, 25, None, 1, None, 40, None)[index]
        packets.append(packet(seq, 53, [copy("A", base, keep=keep), copy("B", base + 150)]))
        seq += 53
    return scenario("ro_a_truncated_b_intact", 62, packets, window=8, reorder_ns=20000, recover_ns=20000)
