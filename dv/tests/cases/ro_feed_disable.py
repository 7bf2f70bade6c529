"""Feed 0 is disabled while its lines carry traffic, first with packets held, then twice in the middle of a
packet it is delivering, once with its output kept and once with its output cleared, and at last with packets
held again, when an enable written during the passes is refused; feed 1 streams on."""

from reorder_feed import CLOCK_NS, copy, packet, scenario

SLOTS = 38
LONG_SLOTS = (22, 28)
# Each write lands between frames of feed 0, or inside the second message of a long packet. The write at
# 22.3 us keeps OUT_EN, so the interrupted packet is streamed whole; the one at 28.3 us clears it as well,
# so that packet is discarded. The enable at 38.661 us comes four cycles after the last disable, while the
# sequencer still passes the held packets of slots 33 to 37, one a cycle, and no port holds a packet of the
# feed. It is the last write but one, so the time it takes does not move the writes that land inside a packet.
CONTROL_NS = ((9650.0, 0), (19650.0, 3), (22308.0, 2), (24650.0, 3), (28308.0, 0), (30650.0, 3),
              (38650.0, 0), (38661.0, 3), (40650.0, 3))
LOST_SLOTS = (5, 32)


def build():
    packets = []
    seq = 1
    for index in range(SLOTS):
        base = 1000.0 * index
        # Slots 5 and 32 are lost on both lines, so feed 0 holds every later packet until the next disable.
        copies = [] if index in LOST_SLOTS else [copy("A", base), copy("B", base + 300)]
        if index in (12, 27):
            copies.append(copy("R", base + 500))
        if index in LONG_SLOTS:
            copies = [copy("A", base, length=600), copy("B", base + 600, length=600)]
            first = packet(seq, 2, copies, length=600)
        else:
            first = packet(seq, 5, copies)
        if copies:
            packets.append(first)
        packets.append({"feed": 1, "session": "FEED1-S1", "seq": seq, "msgs": first["msgs"],
                        "copies": [{"line": "A", "t": base + 700}]})
        seq += len(first["msgs"])
    result = scenario("ro_feed_disable", 34, packets, window=16, reorder_ns=20000,
                      recover_ns=20000)
    config = result["config"]
    config["groups"].append({"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"})
    config["feeds"][1] = {"lines": ["A"], "port_a": 3}
    config["templates"].append({"feed": 1, "type": 0x41, "domain": 0, "slot": 1,
                                "fields": [[1, 8]]})
    config["pairmap"] = [{"domain": 0, "slot": 1, "hist": 0}]
    result["feed_control"] = [{"cycle": int(at / CLOCK_NS), "feed": 0, "ctrl": ctrl}
                              for at, ctrl in CONTROL_NS]
    result["extra_counters"] = [["feed", "OUT_DISCARD"]]
    return result
