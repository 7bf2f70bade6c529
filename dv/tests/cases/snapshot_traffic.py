"""Counter and histogram snapshots taken while matched traffic flows, with and without CLEAR.

Two bursts of 480 matched keys are 34 us apart. Snapshots inside a burst are checked for counter
totals that never fall and never pass the model's, the snapshot in the gap must equal the model run
on the first burst alone, and the counts of all clearing snapshots plus the final one must add up to
the model's totals. Every snapshot also swaps the histograms, so each one ends a period, and the
periods read after each snapshot and at the end must add up to the model's histogram. Snapshots are
at least 7,000 cycles apart, so every swap finds the scrub of the one before finished.
"""

import matched_keys

BURST_KEYS = 480
SECOND_NS = 60000.0


def malformed(start_ns, count):
    return [{"feed": 0, "seq": 1, "msgs": [{"key": "%016x" % (0x7900 + number), "len": 20}],
             "copies": [{"line": "A", "t": start_ns + 2530.0 * number, "fault": "bad_checksum"}]}
            for number in range(count)]


def build():
    scenario = matched_keys.matches("snapshot_traffic", 20, BURST_KEYS, spacing_ns=50.0)
    scenario["mem_delay"] = 40
    scenario["packets"] += matched_keys.packets(BURST_KEYS, first=BURST_KEYS, spacing_ns=50.0,
                                                start_ns=SECOND_NS)
    # Late copies trail by 2.0 to 2.52 us, so the periods differ in their minimum and maximum.
    late = [packet for packet in scenario["packets"] if packet["feed"] == 1]
    for number, packet in enumerate(late):
        packet["copies"][0]["t"] += (number * 7 % 5) * 130.0
    scenario["packets"] += malformed(1015.0, 5) + malformed(SECOND_NS + 1015.0, 5)
    scenario["config"]["rings"] = {0: {"size_log2": 12}}
    scenario["config"]["pairmap"] = [{"domain": 0, "slot": 1, "hist": 3}]
    scenario["during"] = [
        {"cycle": 2500, "op": "snapshot", "hists": True},
        {"cycle": 9500, "op": "snapshot", "clear": True, "hists": True},
        {"cycle": 17000, "op": "snapshot", "clear": True, "quiet": True, "hists": True},
        {"cycle": 25000, "op": "snapshot", "clear": True, "hists": True},
        {"cycle": 32000, "op": "snapshot", "hists": True},
    ]
    return scenario
