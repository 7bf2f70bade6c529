"""An error response on the third burst stops the match ring and raises irq. The host restarts
the ring in the quiet gap, and the second half of the traffic must land from the producer on.

While the match ring is stopped, feed 2 makes records for the other three rings, which carry on.
"""

import matched_keys


def build():
    scenario = matched_keys.matches("axi_error", 10, 24)
    scenario["packets"] += matched_keys.packets(24, first=24, start_ns=25000.0)
    scenario["config"]["rings"] = {0: {"size_log2": 8}}
    matched_keys.other_rings(scenario, 8000.0, 4)
    scenario["axi_errors"] = [2]
    scenario["early_writes"] = [[0x0018, 0x1F]]
    # ring 0 STATUS.ERROR before the restart, then CTRL with ENABLE and RESTART
    scenario["during"] = [
        {"cycle": 8000, "op": "read_check", "addr": 0x0118, "data": 1},
        {"cycle": 8000, "op": "read_check", "addr": 0x001C, "data": 0x11},
        {"cycle": 8500, "op": "write_mark", "addr": 0x010C, "data": 3},
    ]
    # STATUS.ERROR cleared by the restart, IRQ_CAUSE.RING_ERROR[0] held until the host clears it
    scenario["final_checks"] = [[0x0118, 0], [0x001C, 0x11]]
    return scenario
