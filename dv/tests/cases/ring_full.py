"""Forty matches into a match ring of sixteen records whose consumer stands still, behind slow
responses. The host then frees eight slots and sixteen more matches arrive."""

import matched_keys


def build():
    scenario = matched_keys.matches("ring_full", 9, 40)
    scenario["mem_ready"] = 40
    scenario["packets"] += matched_keys.packets(16, first=40, start_ns=40000.0)
    # The consumer moves in the quiet gap between the two bursts (about 10,000 cycles).
    scenario["during"] = [{"cycle": 10000, "op": "write_mark", "addr": 0x0110, "data": 8}]
    scenario["ring_history"] = {0: {"moves": [[10000, 8]]}}
    scenario["uncompared_counters"] = [["ring", "WRITTEN"], ["ring", "DROPPED"]]
    return scenario
