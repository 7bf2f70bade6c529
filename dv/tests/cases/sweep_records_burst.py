"""Four ports each send four frames of 40 messages back to back, every message with a key of its own in a
two-member domain whose other member never sends. The sweepers age all 640 entries within a short span,
and every unmatched record must reach ring 1, which has room for all of them."""

import random

PORTS = 4
FRAMES = 4
MESSAGES = 40
BODY = 17                   # type byte and a 16-byte key
HEADER_BYTES = 14 + 20 + 8 + 20
BYTE_NS = 0.8               # 10GbE
GAP_BYTES = 20              # preamble and inter-frame gap


def build(name="sweep_records_burst", seed=61):
    generator = random.Random(seed)
    groups, feeds, templates, domains, packets = [], {}, [], {}, []
    frame_ns = (HEADER_BYTES + MESSAGES * (2 + BODY) + GAP_BYTES) * BYTE_NS
    for port in range(PORTS):
        groups.append({"port": port, "ip": "239.7.%d.1" % port, "udp": 31000 + port, "feed": port,
                       "line": "A"})
        feeds[port] = {"lines": ["A"], "port_a": port}
        templates.append({"feed": port, "type": 0x41, "domain": port, "slot": 0, "fields": [[1, 16]]})
        domains[port] = {"members": 3, "window_tq": 800, "seed": generator.getrandbits(32)}
        for frame in range(FRAMES):
            msgs = [{"key": "%032x" % generator.getrandbits(128), "len": BODY} for _ in range(MESSAGES)]
            packets.append({"feed": port, "seq": 1 + frame * MESSAGES, "msgs": msgs,
                            "copies": [{"line": "A", "t": frame * frame_ns + 3.0 * port}]})
    total = PORTS * FRAMES * MESSAGES
    return {
        "name": name,
        "build": "small",
        "seed": seed,
        "mem_ready": 100,
        "config": {
            "groups": groups,
            "feeds": feeds,
            "templates": templates,
            "domains": domains,
            "rings": {ring: {"size_log2": 14} for ring in range(4)},
        },
        "packets": packets,
        "during": [{"cycle": 0, "op": "consume", "ring": 1, "until": 60000}],
        "ring_rules": {1: {"consumer": "follows", "written": total, "dropped": 0}},
        "counter_sums": {"bank AGED": total},
    }
