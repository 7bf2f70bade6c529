"""A, B and recovery start packets in one cycle, A and B with one range and recovery with a held one."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [packet(1, 5, [copy("A", 0), copy("B", 300)])]
    for index in range(6):
        base = 1000.0 + 1000.0 * index
        first = 6 + 20 * index
        packets.append(packet(first, 10, [copy("A", base), copy("B", base)]))
        packets.append(packet(first + 10, 10, [copy("R", base), copy("A", base + 500), copy("B", base + 500)]))
    result = scenario("ro_three_starts", 70, packets, window=8, reorder_ns=20000, recover_ns=20000)
    result["same_cycle_starts"] = {"feed": 0, "ports": [0, 1, 2], "min_cycles": 3}
    return result
