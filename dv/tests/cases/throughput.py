"""Eight ports at 25GbE line rate: 53 messages of 24 bytes a packet, two joined copies each.

Every feed runs with a reorder window of 64, a reorder timeout of 20 us and a recovery timeout of 100 us.

ATK_TP_MESSAGES sets the message count (200,000 for the target run).
"""

import os
import random

FRAME_NS = (14 + 20 + 8 + 20 + 53 * 26 + 20) * 0.32
SKEW_NS = (300.0, 700.0, 1100.0, 1500.0)


def build():
    total = int(os.environ.get("ATK_TP_MESSAGES", "200000"))
    rng = random.Random(2026)
    groups, feeds, templates, packets = [], {}, [], []
    for feed in range(8):
        groups.append({"port": feed, "ip": "239.10.0.%d" % (feed + 1), "udp": 40000,
                       "feed": feed, "line": "A"})
        feeds[feed] = {"lines": ["A"], "port_a": feed, "window": 64, "reorder_to_ns": 20000,
                       "recover_to_ns": 100000}
        templates.append({"feed": feed, "type": 0x41, "domain": feed // 2, "slot": feed % 2,
                          "fields": [[1, 8]]})
    # Domain 3 reports every match; the others are filtered by threshold.
    domains = {d: {"members": 3, "window_ns": 4000, "seed": rng.getrandbits(64),
                   "threshold_tq": 0 if d == 3 else 0x7FFFFFFF} for d in range(4)}
    pairmap = [{"domain": d, "slot": 1, "hist": d} for d in range(4)]

    packet_count = -(-total // 53)
    for index in range(packet_count):
        pair = index % 4
        slot_index = index // 4
        count = min(53, total - index * 53)
        msgs = [{"key": "%016x" % rng.getrandbits(64), "len": 24} for _ in range(count)]
        start = slot_index * FRAME_NS
        packets.append({"feed": 2 * pair, "seq": 1 + slot_index * 53, "msgs": msgs,
                        "copies": [{"line": "A", "t": start}]})
        packets.append({"feed": 2 * pair + 1, "seq": 1 + slot_index * 53, "msgs": msgs,
                        "copies": [{"line": "A", "t": start + SKEW_NS[pair]}]})
    return {
        "name": "throughput",
        "build": "large",
        "seed": 13,
        "sink_stall": 0,
        "mem_ready": 100,
        "mem_delay": 8,
        "max_cycles": 2000000,
        "age_cycles": 6000,
        "measure_latency": True,
        "config": {
            "groups": groups, "feeds": feeds, "templates": templates, "domains": domains,
            "pairmap": pairmap, "rings": {0: {"size_log2": 16}},
        },
        "packets": packets,
    }
