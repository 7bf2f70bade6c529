"""Three feeds whose A line leads B by 1, 4 and 20 packet times: the skew histogram of each against the model,
with no sample for the lead past the 16-start history."""

from reorder_feed import copy, packet, scenario

SLOT_NS = 400.0
LEADS = (1, 4, 20)


def build():
    packets = []
    for feed, lead in enumerate(LEADS):
        for index in range(30):
            base = SLOT_NS * index + 37.0 * feed
            packets.append(packet(1 + 3 * index, 3, [copy("A", base), copy("B", base + SLOT_NS * lead + 50.0)],
                                  feed=feed))
    result = scenario("ro_s5_skew_leads", 76, packets, window=8, reorder_ns=20000, recover_ns=20000)
    config = result["config"]
    for feed in (1, 2):
        ports = {"A": 2 * feed + 1, "B": 2 * feed + 2}
        for line, port in ports.items():
            config["groups"].append({"port": port, "ip": "239.3.%d.%d" % (feed, port), "udp": 30003,
                                     "feed": feed, "line": line})
        config["feeds"][feed] = {"lines": ["A", "B"], "port_a": ports["A"], "port_b": ports["B"], "window": 8,
                                 "reorder_to_ns": 20000, "recover_to_ns": 20000}
        config["templates"].append({"feed": feed, "type": 0x41, "domain": 0, "slot": feed, "fields": [[1, 8]]})
    config["feeds"][0] = dict(config["feeds"][0], lines=["A", "B"])
    return result
