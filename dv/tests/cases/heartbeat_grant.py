"""Eight feeds, A on port f and B on port f + 1. In every period each even port takes a packet of its A line
while each odd port takes a heartbeat of its B line at the same time, then the roles swap, so heartbeats and
packet starts of different ports meet at the start grant. Every sixth packet is lost on both lines, and the
heartbeat after it reveals the hole."""

FEEDS = 8
PERIODS = 24
PERIOD_NS = 600.0
LOST_EVERY = 6
COUNT = 3


def feed_packets(feed):
    tag = "%04x" % (0x4800 + feed)
    packets = []
    for period in range(PERIODS):
        seq = 1 + COUNT * period
        base = PERIOD_NS * period
        # An even feed's A is on an even port and its B on an odd one, and the other way round for odd feeds.
        first, second = (0.0, 150.0) if feed % 2 == 0 else (150.0, 0.0)
        jitter = 2.6 * (period % 4)
        if period % LOST_EVERY != LOST_EVERY - 1:
            msgs = [{"key": "%s%012x" % (tag, seq + index), "len": 20} for index in range(COUNT)]
            packets.append({"feed": feed, "session": "SESSION-HB", "seq": seq, "msgs": msgs,
                            "copies": [{"line": "A", "t": base + first},
                                       {"line": "B", "t": base + second + 250.0}]})
        packets.append({"feed": feed, "session": "SESSION-HB", "seq": seq + COUNT, "count": 0, "msgs": [],
                        "copies": [{"line": "A", "t": base + second + jitter},
                                   {"line": "B", "t": base + first + jitter}]})
    return packets


def build():
    groups, feeds, packets = [], {}, []
    for feed in range(FEEDS):
        port_b = (feed + 1) % FEEDS
        groups.append({"port": feed, "ip": "239.20.%d.1" % feed, "udp": 31000, "feed": feed, "line": "A"})
        groups.append({"port": port_b, "ip": "239.20.%d.2" % feed, "udp": 31000, "feed": feed, "line": "B"})
        feeds[feed] = {"lines": ["A", "B"], "port_a": feed, "port_b": port_b, "window": 8,
                       "reorder_to_ns": 2000, "recover_to_ns": 2000}
        packets += feed_packets(feed)
    return {
        "name": "heartbeat_grant",
        "build": "large",
        "seed": 71,
        "reorder_counters": True,
        "config": {
            "groups": groups,
            "feeds": feeds,
            "rings": {2: {"size_log2": 8}, 3: {"size_log2": 8}},
        },
        "packets": packets,
        "start_grant": {"min_met": 40},
    }
