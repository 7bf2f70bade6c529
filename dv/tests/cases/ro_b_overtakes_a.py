"""A's port runs at 10GbE and B's at 25GbE: B overtakes A inside every packet, and with window 0 B's next
packet starts at the run while A's copy is still the head."""

from reorder_feed import copy, packet, scenario


def build():
    packets = []
    seq = 1
    # A's frames take about 580 ns and B's about 230 ns, so B sends its packets 300 ns apart and A 650 ns.
    for index in range(8):
        packets.append(packet(seq, 30, [copy("A", 650.0 * index), copy("B", 300.0 * index + 60)]))
        seq += 30
    result = scenario("ro_b_overtakes_a", 61, packets, window=0, reorder_ns=20000, recover_ns=20000)
    result["config"]["ports"] = {0: {"byte_time_ns": 0.8, "wire_byte_ns": 0.8}}
    return result
