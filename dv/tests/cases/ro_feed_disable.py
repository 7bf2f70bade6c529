"""Feed 0 is disabled while its lines carry traffic and it holds packets, then enabled; feed 1 streams on."""

from reorder_feed import copy, packet, scenario

CLOCK_NS = 2.6042
DISABLE_NS = 9650.0
ENABLE_NS = 19650.0


def build():
    packets = []
    for index in range(30):
        base = 1000.0 * index
        seq = 1 + 5 * index
        # Slot 5 is lost on both lines, so feed 0 holds every later packet until the disable.
        copies = [] if index == 5 else [copy("A", base), copy("B", base + 300)]
        if index in (12, 24):
            copies.append(copy("R", base + 500))
        first = packet(seq, 5, copies)
        if copies:
            packets.append(first)
        packets.append({"feed": 1, "session": "FEED1-S1", "seq": seq, "msgs": first["msgs"],
                        "copies": [{"line": "A", "t": base + 600}]})
    result = scenario("ro_feed_disable", 34, packets, window=16, reorder_ns=20000,
                      recover_ns=20000)
    config = result["config"]
    config["groups"].append({"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"})
    config["feeds"][1] = {"lines": ["A"], "port_a": 3}
    config["templates"].append({"feed": 1, "type": 0x41, "domain": 0, "slot": 1,
                                "fields": [[1, 8]]})
    config["pairmap"] = [{"domain": 0, "slot": 1, "hist": 0}]
    result["feed_control"] = [
        {"cycle": int(DISABLE_NS / CLOCK_NS), "feed": 0, "ctrl": 0},
        {"cycle": int(ENABLE_NS / CLOCK_NS), "feed": 0, "ctrl": 3},
    ]
    return result
