"""Both timeouts zero: B's single packet overtakes A at the boundary between A's two packets and receives the numbers it reaches first."""

from reorder_feed import copy, packet, scenario

# A's second packet starts about 33 ns after its first one ends, and B's copy of both, 0 to 22 ns
# behind A, reaches the first number of A's second packet first. In each round B receives the numbers
# from there on.
LAGS_NS = (0.0, 3.0, 7.0, 11.0, 15.0, 19.0, 22.0)


def build():
    packets = [packet(1, 10, [copy("A", 0), copy("B", 300)])]
    seq = 11
    for number, lag in enumerate(LAGS_NS):
        start = 2000.0 * (number + 1)
        packets += [
            packet(seq, 10, [copy("A", start)]),
            packet(seq + 10, 10, [copy("A", start + 1)]),
            packet(seq, 20, [copy("B", start + lag)]),
        ]
        seq += 20
    packets.append(packet(seq, 5, [copy("A", 20000), copy("B", 20300)]))
    result = scenario("ro_timeouts_zero_handover", 47, packets, window=8, reorder_ns=0,
                      recover_ns=0)
    # Both timeouts at zero keep the counters of the sequencer without a window.
    result["reorder_counters"] = False
    return result
