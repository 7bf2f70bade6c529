"""Shared builder: one stray packet of another session, then the first session is taken back at its saved E."""

from reorder_feed import copy, feed_entry, packet, scenario


def build_takeback(name, seed, first):
    main, stray = "SESSION-01", "STRAY-0002"
    packets = []
    seq = first
    for index in range(4):
        packets.append(packet(seq, 10, [copy("A", 1000.0 * index), copy("B", 1000.0 * index + 300)], session=main))
        seq += 10
    packets.append(packet(1, 5, [copy("A", 4000)], session=stray))
    # Stale until the stray session has been silent for SILENCE_TO, then taken back.
    for index in range(5, 12):
        packets.append(packet(seq, 10, [copy("A", 1000.0 * index), copy("B", 1000.0 * index + 300)], session=main))
        seq += 10
    return scenario(name, seed, packets, feed=feed_entry(8, 20000, 20000, silence_to_ns=3500))
