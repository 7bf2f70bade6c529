"""An error response on the third burst stops the match ring and raises irq."""

import matched_keys


def build():
    scenario = matched_keys.matches("axi_error", 10, 24)
    scenario["config"]["rings"] = {0: {"size_log2": 8}}
    scenario["axi_errors"] = [2]
    scenario["early_writes"] = [[0x0018, 0x1F]]
    # ring 0 STATUS.ERROR and IRQ_CAUSE.RING_ERROR[0] with INIT_DONE
    scenario["final_checks"] = [[0x0118, 1], [0x001C, 0x11]]
    scenario["uncompared_counters"] = [["ring", "WRITTEN"], ["ring", "DROPPED"]]
    return scenario
