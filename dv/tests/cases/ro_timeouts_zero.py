"""Window of eight with both timeouts zero: every hole is declared at once, as without a window."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(1, 5, [copy("A", 0), copy("B", 300)]),
        packet(6, 5, [copy("B", 1300), copy("R", 2000)]),
        packet(11, 5, [copy("A", 1000), copy("B", 1600)]),
        packet(21, 5, [copy("A", 3000), copy("B", 3300)]),
        packet(16, 5, [copy("A", 3500), copy("B", 3800)]),
        packet(26, 5, [copy("A", 5000), copy("B", 5300)]),
    ]
    result = scenario("ro_timeouts_zero", 33, packets, window=8, reorder_ns=0, recover_ns=0)
    # Both timeouts at zero keep the counters of the sequencer without a window.
    result["reorder_counters"] = False
    return result
