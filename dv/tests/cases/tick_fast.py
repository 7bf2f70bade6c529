"""Block time runs 1% fast between frames for 200 us, with copies just inside the window."""


def build():
    packets = []
    for index in range(100):
        time_ns = index * 2000.0
        key = "%016x" % (0x7000 + index)
        packets.append({"feed": 0, "seq": 1 + index, "msgs": [{"key": key, "len": 20}],
                        "copies": [{"line": "A", "t": time_ns}]})
        packets.append({"feed": 1, "seq": 1 + index, "msgs": [{"key": key, "len": 20}],
                        "copies": [{"line": "A", "t": time_ns + 4500.0}]})
    return {
        "name": "tick_fast",
        "build": "large",
        "seed": 12,
        "max_cycles": 400000,
        "config": {
            "tick": round(0x00029AAB * 1.01),
            "groups": [
                {"port": 0, "ip": "239.1.1.1", "udp": 30001, "feed": 0, "line": "A"},
                {"port": 1, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"},
            ],
            "feeds": {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 1}},
            "templates": [
                {"feed": 0, "type": 0x41, "domain": 0, "slot": 0, "fields": [[1, 8]]},
                {"feed": 1, "type": 0x41, "domain": 0, "slot": 1, "fields": [[1, 8]]},
            ],
            "domains": {0: {"members": 3, "window_ns": 5000, "threshold_tq": 0, "seed": 3}},
            "pairmap": [{"domain": 0, "slot": 1, "hist": 0}],
            "rings": {0: {"size_log2": 8}},
        },
        "packets": packets,
    }
