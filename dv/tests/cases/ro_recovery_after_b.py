"""A gap on line A filled by line B, with the recovery copy arriving after B."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(1, 5, [copy("A", 0), copy("B", 400)])]
    seq = 6
    # B fills after the gap record in even rounds, before it in odd rounds.
    for round_index in range(4):
        base = 1000 + round_index * 12000
        fill = 5000 if round_index % 2 == 0 else 1500
        packets.append(packet(seq, 5, [copy("B", base + fill), copy("R", base + fill + 2500)]))
        packets.append(packet(seq + 5, 5, [copy("A", base + 1000), copy("B", base + 1400)]))
        packets.append(packet(seq + 10, 5, [copy("A", base + 2000), copy("B", base + 2400)]))
        seq += 15
    return scenario("ro_recovery_after_b", 21, packets, window=8, reorder_ns=2000,
                    recover_ns=20000)
