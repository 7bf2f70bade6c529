"""One join histogram takes a sample every cycle through lane 0, with delays near 600 us.

Feeds 4 to 7 send first copies of 2,400 keys that all hash to even banks, and feeds 0 to 3 send the
late copies 600 us later at line rate in 10-byte messages. The lane then updates histogram 0 in
back-to-back cycles, and the sum passes 2^32, so the carry between its limbs is taken under load.
The threshold filters every match, because four banks make more records than the record writer
merges.
"""

import bank_keys

PACKETS = 15
MESSAGES = 40
DELAY_NS = 600000.0
SEED = 0xB2B


def build():
    groups, feeds, templates = [], {}, []
    for feed in range(8):
        groups.append({"port": feed, "ip": "239.6.0.%d" % (feed + 1), "udp": 34000 + feed,
                       "feed": feed, "line": "A"})
        feeds[feed] = {"lines": ["A"], "port_a": feed}
        templates.append({"feed": feed, "type": 0x41, "domain": 0, "slot": 1 if feed < 4 else 0,
                          "fields": [[1, 8]]})

    packets = []
    for late in range(4):
        keys = bank_keys.keys_in_banks(0, SEED, {0, 2, 4, 6}, PACKETS * MESSAGES, 0x7700 + late)
        for number in range(PACKETS):
            msgs = [{"key": key, "len": 10}
                    for key in keys[number * MESSAGES:(number + 1) * MESSAGES]]
            seq = 1 + number * MESSAGES
            packets.append({"feed": late + 4, "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": number * 200.0 + late * 7.0}]})
            packets.append({"feed": late, "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": DELAY_NS + number * 200.0}]})
    return {
        "name": "hist_back_to_back",
        "build": "large",
        "seed": 19,
        # More samples than one lane drains, so the banks are held back and tready may fall, but
        # only shortly after a STATS_HOLD.
        "allow_stall_on_stats_hold": 1,
        # Every key completes, so no entry is left to age.
        "age_cycles": 3000,
        "max_cycles": 1000000,
        "config": {
            "groups": groups, "feeds": feeds, "templates": templates,
            "domains": {0: {"members": 3, "window_tq": 2500000, "seed": SEED,
                            "threshold_tq": 0xFFFFFFFF}},
            "pairmap": [{"domain": 0, "slot": 1, "hist": 0}],
            "rings": {0: {"size_log2": 12}},
        },
        "packets": packets,
        "extra_counters": [["ring", "FILTERED"]],
    }
