"""Forty matches into a match ring of sixteen records whose consumer stands still, behind slow
responses. The host then frees eight slots and sixteen more matches arrive.

Feed 2 fills the gap and lost ring of sixteen records with twelve holes at the same time, and
leaves unmatched records on ring 1 and a refusal on ring 3.
"""

import matched_keys


def build():
    scenario = matched_keys.matches("ring_full", 9, 40)
    scenario["mem_ready"] = 40
    scenario["packets"] += matched_keys.packets(16, first=40, start_ns=40000.0)
    scenario["config"]["rings"][2] = {"size_log2": 4}
    matched_keys.other_rings(scenario, 3000.0, 11)
    # The consumer moves in the quiet gap between the two bursts (about 10,000 cycles).
    scenario["during"] = [{"cycle": 10000, "op": "write_mark", "addr": 0x0110, "data": 8}]
    return scenario
