"""Join and skew histograms whose samples come through both statistics lanes.

Even banks feed lane 0 and odd banks lane 1. In histogram 5 the smallest delay comes through lane 1
and the largest through lane 0, in histogram 9 the other way round, histogram 6 has samples in lane 1
only and histogram 7 in lane 0 only. The skew histograms of feeds 2 (lane 0) and 3 (lane 1) hold
samples of both signs.
"""

import bank_keys

SEEDS = {0: 0x2A11, 1: 0x2B22, 2: 0x2C33}
EVEN, ODD = {0, 2, 4, 6}, {1, 3, 5, 7}
# domain, late feed, banks, delays in ns
JOINS = [
    (0, 1, EVEN, [300.0, 450.0, 800.0, 620.0, 510.0]),
    (0, 1, ODD, [100.0, 150.0, 250.0, 175.0]),
    (0, 0, EVEN, [200.0, 500.0]),
    (0, 0, ODD, [300.0, 900.0]),
    (1, 1, ODD, [120.0, 640.0, 330.0]),
    (2, 1, EVEN, [210.0, 870.0, 95.0]),
]
# feed, B behind A in ns (negative when B leads)
SKEWS = [(2, 300.0), (2, -150.0), (2, 50.0), (3, -400.0), (3, -20.0), (3, 700.0)]


def build():
    groups = [
        {"port": 0, "ip": "239.4.0.1", "udp": 32000, "feed": 0, "line": "A"},
        {"port": 3, "ip": "239.4.1.1", "udp": 32001, "feed": 1, "line": "A"},
        {"port": 5, "ip": "239.4.2.1", "udp": 32002, "feed": 2, "line": "A"},
        {"port": 6, "ip": "239.4.2.2", "udp": 32002, "feed": 2, "line": "B"},
        {"port": 7, "ip": "239.4.3.1", "udp": 32003, "feed": 3, "line": "A"},
        {"port": 2, "ip": "239.4.3.2", "udp": 32003, "feed": 3, "line": "B"},
    ]
    feeds = {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 3},
             2: {"lines": ["A", "B"], "port_a": 5, "port_b": 6},
             3: {"lines": ["A", "B"], "port_a": 7, "port_b": 2}}
    templates = []
    for domain in SEEDS:
        for feed in (0, 1):
            templates.append({"feed": feed, "type": 0x41 + domain, "domain": domain,
                              "slot": feed, "fields": [[1, 8]]})

    packets = []
    seq = {feed: 1 for feed in feeds}
    time_ns = 0.0
    for number, (domain, late, banks, delays) in enumerate(JOINS):
        keys = bank_keys.keys_in_banks(domain, SEEDS[domain], banks, len(delays), 0x7400 + number)
        for key, delay in zip(keys, delays):
            msgs = [{"type": 0x41 + domain, "key": key, "len": 24}]
            for feed, offset in ((1 - late, 0.0), (late, delay)):
                packets.append({"feed": feed, "seq": seq[feed], "msgs": msgs,
                                "copies": [{"line": "A", "t": time_ns + offset}]})
                seq[feed] += 1
            time_ns += 2000.0
    for number, (feed, skew) in enumerate(SKEWS):
        msgs = [{"key": "%016x" % (0x7500 + number), "len": 24}]
        start = time_ns + max(0.0, -skew)
        packets.append({"feed": feed, "seq": seq[feed], "msgs": msgs,
                        "copies": [{"line": "A", "t": start}, {"line": "B", "t": start + skew}]})
        seq[feed] += 1
        time_ns += 2000.0

    return {
        "name": "hist_two_lanes",
        "build": "large",
        "seed": 17,
        "config": {
            "groups": groups, "feeds": feeds, "templates": templates,
            "domains": {domain: {"members": 3, "window_ns": 4000, "seed": seed}
                        for domain, seed in SEEDS.items()},
            "pairmap": [{"domain": 0, "slot": 1, "hist": 5}, {"domain": 0, "slot": 0, "hist": 9},
                        {"domain": 1, "slot": 1, "hist": 6}, {"domain": 2, "slot": 1, "hist": 7}],
            "rings": {0: {"size_log2": 8}},
        },
        "packets": packets,
    }
