"""Shared builder: eight feeds, one on each port, joined in pairs in four domains."""

import random

FRAME_NS = (14 + 20 + 8 + 20 + 53 * 26 + 20) * 0.32


def config(seed, ring_log2):
    rng = random.Random(seed)
    groups, feeds, templates = [], {}, []
    for feed in range(8):
        groups.append({"port": feed, "ip": "239.10.0.%d" % (feed + 1), "udp": 40000,
                       "feed": feed, "line": "A"})
        feeds[feed] = {"lines": ["A"], "port_a": feed}
        templates.append({"feed": feed, "type": 0x41, "domain": feed // 2, "slot": feed % 2,
                          "fields": [[1, 8]]})
    # Domain 3 reports every match and the others are filtered, so that the records stay
    # within what the DMA writes with the memory ready 70% of cycles.
    domains = {d: {"members": 3, "window_ns": 4000, "seed": rng.getrandbits(64),
                   "threshold_tq": 0 if d == 3 else 0x7FFFFFFF} for d in range(4)}
    pairmap = [{"domain": d, "slot": 1, "hist": d} for d in range(4)]
    return {"groups": groups, "feeds": feeds, "templates": templates, "domains": domains,
            "pairmap": pairmap, "rings": {0: {"size_log2": ring_log2}}}


def traffic(seed, messages, phase=0, start_ns=0.0, spacing=2.0):
    """Packets of 53 messages on every port, one each spacing frame times, each key on both
    feeds of a pair."""
    rng = random.Random(seed)
    packets = []
    for index in range(-(-messages // 53)):
        pair = index % 4
        slot_index = index // 4
        count = min(53, messages - index * 53)
        msgs = [{"key": "%016x" % rng.getrandbits(64), "len": 24} for _ in range(count)]
        start = start_ns + slot_index * FRAME_NS * spacing
        packets.append({"feed": 2 * pair, "seq": 1 + slot_index * 53, "msgs": msgs, "phase": phase,
                        "copies": [{"line": "A", "t": start}]})
        packets.append({"feed": 2 * pair + 1, "seq": 1 + slot_index * 53, "msgs": msgs,
                        "phase": phase, "copies": [{"line": "A", "t": start + 300.0 + 100.0 * pair}]})
    return packets


def heartbeats(phase):
    """A heartbeat on every port at the start of a phase, taken before the ports are enabled."""
    return [{"feed": feed, "seq": 1, "count": 0, "msgs": [], "phase": phase,
             "copies": [{"line": "A", "t": 0, "before_enable": True}]} for feed in range(8)]
