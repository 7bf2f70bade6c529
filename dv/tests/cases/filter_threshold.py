"""Delay thresholds of the match filter around 4000 tq, at zero and at the 32-bit maximum.

Every key has a packet of its own and both copies put the key at the same offset, so the delay is
exactly four times the copies' spacing in ns.
"""

# domain: threshold, late-copy delays in ns
DOMAINS = {
    0: (4000, [500.0, 999.5, 999.75, 1000.0, 1000.25, 1500.0, 2000.0, 3000.0, 250.0, 1000.0]),
    1: (0xFFFFFFFF, [100.0, 1000.0, 3000.0, 4500.0]),
    2: (0, [0.25, 100.0, 1000.0, 4000.0]),
}
UNMATCHED = 3  # keys of domain 1 sent by feed 0 only


def build():
    templates = []
    for domain in DOMAINS:
        templates.append({"feed": 0, "type": 0x41 + domain, "domain": domain, "slot": 0,
                          "fields": [[1, 8]]})
        templates.append({"feed": 1, "type": 0x41 + domain, "domain": domain, "slot": 1,
                          "fields": [[1, 8]]})
    packets = []
    time_ns = 0.0
    seq = 1
    for domain, (_, delays) in DOMAINS.items():
        for number, delay in enumerate(delays):
            msgs = [{"type": 0x41 + domain, "key": "%04x%012x" % (0x7100 + domain, number),
                     "len": 24}]
            packets.append({"feed": 0, "seq": seq, "msgs": msgs, "copies": [{"line": "A", "t": time_ns}]})
            packets.append({"feed": 1, "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": time_ns + delay}]})
            seq += 1
            time_ns += 5000.0
    for number in range(UNMATCHED):
        msgs = [{"type": 0x42, "key": "%04x%012x" % (0x71FF, number), "len": 24}]
        packets.append({"feed": 0, "seq": seq, "msgs": msgs, "copies": [{"line": "A", "t": time_ns}]})
        seq += 1
        time_ns += 5000.0
    return {
        "name": "filter_threshold",
        "build": "large",
        "seed": 15,
        "config": {
            "groups": [
                {"port": 0, "ip": "239.1.1.1", "udp": 30001, "feed": 0, "line": "A"},
                {"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"},
            ],
            "feeds": {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 3}},
            "templates": templates,
            "domains": {domain: {"members": 3, "window_ns": 4000, "seed": 0x5EED + domain,
                                 "threshold_tq": threshold}
                        for domain, (threshold, _) in DOMAINS.items()},
            "rings": {0: {"size_log2": 8}, 1: {"size_log2": 8}},
        },
        "packets": packets,
        "extra_counters": [["ring", "FILTERED"]],
    }
