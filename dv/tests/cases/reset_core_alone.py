"""rst alone inside a DMA burst and frames on every port, host memory and axi_rst running.

The MACs offer a heartbeat on every port from before the end of reset, and the host
memory holds the responses of the old bursts until the first cycle after it. Traffic
with its own keys follows 40 us after the reset.
"""

import port_pairs


def build():
    packets = port_pairs.traffic(31, 3000, phase=0)
    packets += port_pairs.heartbeats(1)
    packets += port_pairs.traffic(32, 3000, phase=1, start_ns=40000.0)
    return {
        "name": "reset_core_alone",
        "build": "large",
        "seed": 21,
        "max_cycles": 400000,
        "reset_levels": 1,
        "config": port_pairs.config(21, 12),
        "packets": packets,
        "reset": {"alone": "core", "after_cycles": 1500, "cycles": 32},
        "check_producers": True,
    }
