"""axi_rst alone inside a DMA burst while frames flow on every port.

The burst cut by the reset stops the match ring, which is checked right after the
reset and then restarted while traffic goes on.
"""

import port_pairs

RING0_CTRL = 0x010C
RING0_STATUS = 0x0118
IRQ_CAUSE = 0x001C


def build():
    return {
        "name": "reset_axi_alone",
        "build": "large",
        "seed": 22,
        "max_cycles": 400000,
        "reset_levels": 1,
        # Ring 0 takes a record every three cycles or so. The memory answers fast enough that the
        # DMA's queue of ring 0 seldom fills, so the model can tell which records are written.
        "mem_ready": 90,
        "mem_delay": 16,
        "config": port_pairs.config(22, 14),
        "packets": port_pairs.traffic(41, 8000),
        "axi_reset": {"after_cycles": 1500, "cycles": 8,
                      "then": [["read_check", RING0_STATUS, 1], ["write_mark", RING0_CTRL, 3]]},
        "ring_rules": {0: {"axi_stops": 1}},
        # ring 0 running again, IRQ_CAUSE.RING_ERROR[0] and INIT_DONE
        "final_checks": [[RING0_STATUS, 0], [IRQ_CAUSE, 0x11]],
    }
