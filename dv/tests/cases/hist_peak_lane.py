"""Four banks of statistics lane 0 matching in the same cycles.

Feeds 0 to 3 send their late copies on ports 0 to 3 in frames of one layout at the same times, and
each feed's keys hash to one even bank (0, 2, 4 and 6), so the four banks decide a match together
every one or two cycles. Feeds 4 to 7 carry the first copies 3 to 4 us earlier. Banks 0 and 2 map
to histogram 0 and banks 4 and 6 to histogram 1.

Four banks make more match records than the record writer merges, one a cycle, so the threshold
filters every match and ring 0 stays empty.
"""

import bank_keys

PACKETS = 8
MESSAGES = 16
SEEDS = {0: 0x9E41, 1: 0x9E42}


def build():
    groups, feeds, templates = [], {}, []
    for feed in range(8):
        groups.append({"port": feed, "ip": "239.5.0.%d" % (feed + 1), "udp": 33000 + feed,
                       "feed": feed, "line": "A"})
        feeds[feed] = {"lines": ["A"], "port_a": feed}
        domain = (feed % 4) // 2
        templates.append({"feed": feed, "type": 0x41, "domain": domain,
                          "slot": 1 if feed < 4 else 0, "fields": [[1, 8]]})

    packets = []
    for late in range(4):
        domain = late // 2
        keys = bank_keys.keys_in_banks(domain, SEEDS[domain], {2 * late}, PACKETS * MESSAGES,
                                       0x7600 + late)
        for number in range(PACKETS):
            msgs = [{"key": key, "len": 10}
                    for key in keys[number * MESSAGES:(number + 1) * MESSAGES]]
            seq = 1 + number * MESSAGES
            packets.append({"feed": late + 4, "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": number * 250.0}]})
            packets.append({"feed": late, "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": 4000.0 + number * 120.0}]})
    return {
        "name": "hist_peak_lane",
        "build": "large",
        "seed": 18,
        # Four samples a cycle into one lane is above what the lane drains, so the banks are held
        # back and tready may fall, but only shortly after a STATS_HOLD.
        "allow_stall_on_stats_hold": 1,
        "config": {
            "groups": groups, "feeds": feeds, "templates": templates,
            "domains": {domain: {"members": 3, "window_ns": 5000, "seed": seed,
                                 "threshold_tq": 0xFFFFFFFF}
                        for domain, seed in SEEDS.items()},
            "pairmap": [{"domain": 0, "slot": 1, "hist": 0}, {"domain": 1, "slot": 1, "hist": 1}],
            "rings": {0: {"size_log2": 10}},
        },
        "packets": packets,
        "extra_counters": [["ring", "FILTERED"]],
        "coincidence": {"banks": [0, 2, 4, 6], "need": 4, "min_cycles": 16},
    }
