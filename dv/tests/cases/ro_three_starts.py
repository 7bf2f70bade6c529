"""A, B and recovery send packets together, A and B with one range and recovery with a held one, and their
first messages reach the sequencer in one cycle."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(1, 5, [copy("A", 0), copy("B", 300)])]
    # Ports are admitted one a cycle, so three frames that arrive together start a cycle apart. A long first
    # message lets the wire, not the admission, time the first MSG, so all three reach the sequencer at once.
    lengths = [300] + [20] * 9
    for index in range(6):
        base = 1000.0 + 1000.0 * index
        first = 6 + 20 * index
        packets.append(packet(first, 10, [copy("A", base), copy("B", base)], length=lengths))
        packets.append(packet(first + 10, 10, [copy("R", base), copy("A", base + 500), copy("B", base + 500)],
                              length=lengths))
    result = scenario("ro_three_starts", 70, packets, window=8, reorder_ns=20000, recover_ns=20000)
    result["same_cycle_starts"] = {"feed": 0, "ports": [0, 1, 2], "min_cycles": 3}
    result["same_cycle_messages"] = {"feed": 0, "min_numbers": 6}
    return result
