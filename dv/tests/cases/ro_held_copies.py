"""Shared builder: A and B copies of held packets take one window slot."""

from reorder_feed import copy, packet, scenario


def build_copies(name, seed, window):
    packets = [packet(1, 5, [copy("A", 0), copy("B", 300)])]
    # 6-10 is lost on both lines; 11-15 and 16-20 are held on A and B, the second with long messages.
    packets.append(packet(11, 5, [copy("A", 1000), copy("B", 1300)]))
    packets.append(packet(16, 5, [copy("A", 2000, length=[20, 400, 400, 20, 20]), copy("B", 2100)]))
    packets.append(packet(6, 5, [copy("R", 6000)]))
    packets.append(packet(21, 5, [copy("A", 8000), copy("B", 8300)]))
    return scenario(name, seed, packets, window=window, reorder_ns=20000, recover_ns=20000)
