"""Copies at exactly the domain window with the longest message, small build at 10GbE."""

BYTE_NS = 0.8
LENGTH = 1450                     # 1514-byte frame, one message
WINDOW_TQ = 12000
# Minimum guard: longest message at the slowest port, the 32-cycle latency and the lag of now (7 cycles at
# four ports), rounded up to a whole unit.
GUARD_TQ = -int(-4 * ((LENGTH + 2) * BYTE_NS + (32 + 7) * 2.604) // 1)


def pair(index, first_feed, delay_tq):
    base = 3000.0 * index
    key = "%016x" % (0xA6E0000 + index)
    msgs = [{"key": key, "len": LENGTH}]
    later = base + delay_tq / 4.0
    times = (base, later) if first_feed == 0 else (later, base)
    return [{"feed": feed, "seq": 1 + index, "msgs": msgs, "copies": [{"line": "A", "t": t}]}
            for feed, t in zip((0, 1), times)]


def build():
    packets = []
    for index in range(24):
        first_feed = 1 if index % 6 == 5 else 0
        delay = WINDOW_TQ + 1 if index in (7, 19) else WINDOW_TQ
        packets += pair(index, first_feed, delay)
    return {
        "name": "ro_aging_boundary_long",
        "build": "small",
        "seed": 35,
        "config": {
            "aging_guard_tq": GUARD_TQ,
            "sweep_interval": 1,
            "groups": [
                {"port": 0, "ip": "239.1.1.1", "udp": 30001, "feed": 0, "line": "A"},
                {"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"},
            ],
            "feeds": {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 3}},
            "templates": [
                {"feed": 0, "type": 0x41, "domain": 0, "slot": 0, "fields": [[1, 8]]},
                {"feed": 1, "type": 0x41, "domain": 0, "slot": 1, "fields": [[1, 8]]},
            ],
            "domains": {0: {"members": 3, "window_tq": WINDOW_TQ, "threshold_tq": 0,
                            "seed": 17}},
            "pairmap": [{"domain": 0, "slot": 1, "hist": 0}],
        },
        "packets": packets,
    }
