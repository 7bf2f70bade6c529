"""A hundred matches through a match ring of sixteen records while the host follows the producer.

The ring starts 256 bytes below a 4 KB boundary, so bursts split at the boundary and at the ring's
end, and five records a packet move the split points on every pass.
"""

import matched_keys


def build():
    scenario = matched_keys.matches("ring_wrap", 14, 100, per_packet=5, spacing_ns=80.0)
    scenario["mem_delay"] = 100
    scenario["config"]["rings"] = {0: {"size_log2": 4, "base": 0x1000_0F00}}
    scenario["during"] = [{"cycle": 0, "op": "consume", "ring": 0, "until": 9000}]
    scenario["ring_rules"] = {0: {"consumer": "follows"}}
    return scenario
