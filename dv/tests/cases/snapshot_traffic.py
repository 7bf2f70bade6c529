"""Counter snapshots taken while matched traffic flows, with and without CLEAR.

Two bursts of 480 matched keys are 19 us apart. Snapshots inside a burst are checked for totals
that never fall and never pass the model's, the snapshot in the gap must equal the model run on the
first burst alone, and the counts of all clearing snapshots plus the final one must add up to the
model's totals. Feeds have one line and no pair map is set, so no histogram takes a sample and the
swaps at each snapshot leave nothing to compare.
"""

import matched_keys

BURST_KEYS = 480
SECOND_NS = 45000.0


def malformed(start_ns, count):
    return [{"feed": 0, "seq": 1, "msgs": [{"key": "%016x" % (0x7900 + number), "len": 20}],
             "copies": [{"line": "A", "t": start_ns + 2530.0 * number, "fault": "bad_checksum"}]}
            for number in range(count)]


def build():
    scenario = matched_keys.matches("snapshot_traffic", 20, BURST_KEYS, spacing_ns=50.0)
    scenario["mem_delay"] = 40
    scenario["packets"] += matched_keys.packets(BURST_KEYS, first=BURST_KEYS, spacing_ns=50.0,
                                                start_ns=SECOND_NS)
    scenario["packets"] += malformed(1015.0, 5) + malformed(SECOND_NS + 1015.0, 5)
    scenario["config"]["rings"] = {0: {"size_log2": 12}}
    scenario["during"] = [
        {"cycle": 3000, "op": "snapshot"},
        {"cycle": 6000, "op": "snapshot", "clear": True},
        {"cycle": 8500, "op": "snapshot"},
        {"cycle": 13500, "op": "snapshot", "clear": True, "quiet": True},
        {"cycle": 19000, "op": "snapshot", "clear": True},
        {"cycle": 23000, "op": "snapshot"},
    ]
    return scenario
