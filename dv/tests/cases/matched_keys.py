"""Shared builder: keys matched between feed 0 on port 0 and feed 1 on port 3."""


def matches(name, seed, count):
    keys = ["%016x" % (0x5000 + index) for index in range(count)]
    packets = []
    for start in range(0, count, 8):
        chunk = [{"key": key, "len": 20} for key in keys[start:start + 8]]
        packets.append({"feed": 0, "seq": 1 + start, "msgs": chunk,
                        "copies": [{"line": "A", "t": start * 100}]})
        packets.append({"feed": 1, "seq": 1 + start, "msgs": chunk,
                        "copies": [{"line": "A", "t": start * 100 + 2000}]})
    return {
        "name": name,
        "build": "large",
        "seed": seed,
        "mem_delay": 200,
        "config": {
            "groups": [
                {"port": 0, "ip": "239.1.1.1", "udp": 30001, "feed": 0, "line": "A"},
                {"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"},
            ],
            "feeds": {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 3}},
            "templates": [
                {"feed": 0, "type": 0x41, "domain": 0, "slot": 0, "fields": [[1, 8]]},
                {"feed": 1, "type": 0x41, "domain": 0, "slot": 1, "fields": [[1, 8]]},
            ],
            "domains": {0: {"members": 3, "window_ns": 10000, "seed": 99}},
            "rings": {0: {"size_log2": 4}},
        },
        "packets": packets,
    }
