"""Shared builder: keys matched between feed 0 on port 0 and feed 1 on port 3."""


def packets(count, first=0, per_packet=8, spacing_ns=100.0, start_ns=0.0):
    """Keys first to first + count - 1 in packets of per_packet, feed 1's copy 2 us behind."""
    result = []
    for offset in range(0, count, per_packet):
        index = first + offset
        chunk = [{"key": "%016x" % (0x5000 + index + number), "len": 20}
                 for number in range(min(per_packet, count - offset))]
        time_ns = start_ns + offset * spacing_ns
        result.append({"feed": 0, "seq": 1 + index, "msgs": chunk,
                       "copies": [{"line": "A", "t": time_ns}]})
        result.append({"feed": 1, "seq": 1 + index, "msgs": chunk,
                       "copies": [{"line": "A", "t": time_ns + 2000}]})
    return result


def matches(name, seed, count, **layout):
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
        "packets": packets(count, **layout),
    }


def other_rings(scenario, start_ns, holes, spacing_ns=400.0):
    """Records for rings 1 to 3 beside the matches, from feed 2 on port 5.

    Feed 2 sends every other number, so each packet after the first reveals a hole (a gap and a
    lost record on ring 2). Its keys join a domain of their own and never match, so each leaves
    an unmatched record on ring 1. After the holes a packet of four cells meets an admission
    quota of two (a refusal on ring 3), and a last packet reveals its numbers as one more hole.
    """
    config = scenario["config"]
    config["groups"].append({"port": 5, "ip": "239.5.1.1", "udp": 30005, "feed": 2, "line": "A"})
    config["feeds"][2] = {"lines": ["A"], "port_a": 5, "adm_quota": 2}
    config["templates"].append({"feed": 2, "type": 0x41, "domain": 1, "slot": 0,
                                "fields": [[1, 8]]})
    config["domains"][1] = {"members": 3, "window_ns": 1000, "seed": 101}

    def message(number, length=20):
        return {"key": "%016x" % (0x9000 + number), "len": length}

    packets = []
    time_ns = start_ns
    for number in range(holes + 1):
        packets.append({"feed": 2, "seq": 1 + 2 * number, "msgs": [message(number)],
                        "copies": [{"line": "A", "t": time_ns}]})
        time_ns += spacing_ns
    seq = 2 * holes + 2
    packets.append({"feed": 2, "seq": seq, "msgs": [message(100 + n, 300) for n in range(3)],
                    "copies": [{"line": "A", "t": time_ns}]})
    packets.append({"feed": 2, "seq": seq + 3 + 1, "msgs": [message(200)],
                    "copies": [{"line": "A", "t": time_ns + spacing_ns}]})
    scenario["packets"] += packets
    return scenario
