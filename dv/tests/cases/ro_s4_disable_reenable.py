"""Feed 0 is disabled while one long packet is being written and another streamed, and enabled again 2 us
later; feed 1 streams on."""

from reorder_feed import CLOCK_NS, copy, packet, scenario

SLOTS = 16
# The first write lands inside the second message of slot 6's long packet, the second 2 us later.
CONTROL_NS = ((6150.0, 0), (8150.0, 3))


def build():
    packets = []
    seq = 1
    for index in range(SLOTS):
        base = 1000.0 * index
        length = 600 if index in (5, 6) else 20
        first = packet(seq, 3, [copy("A", base, length=length), copy("B", base + 300, length=length)], length=length)
        packets.append(first)
        packets.append({"feed": 1, "session": "FEED1-S1", "seq": seq, "msgs": first["msgs"],
                        "copies": [{"line": "A", "t": base + 700}]})
        seq += 3
    result = scenario("ro_s4_disable_reenable", 75, packets, window=8, reorder_ns=20000, recover_ns=20000)
    config = result["config"]
    config["groups"].append({"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"})
    config["feeds"][1] = {"lines": ["A"], "port_a": 3}
    config["templates"].append({"feed": 1, "type": 0x41, "domain": 0, "slot": 1, "fields": [[1, 8]]})
    result["feed_control"] = [{"cycle": int(at / CLOCK_NS), "feed": 0, "ctrl": ctrl} for at, ctrl in CONTROL_NS]
    result["extra_counters"] = [["feed", "OUT_DISCARD"]]
    return result
