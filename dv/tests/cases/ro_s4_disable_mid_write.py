"""Feed 0 is disabled while one packet's payload still arrives on port 0 and another packet's stream is
stalled on its sink, and is enabled again once STATUS.ABANDONING reads 0; feeds 0 and 1 run on."""

from reorder_feed import CLOCK_NS, copy, feed_entry, packet, scenario

SLOTS = 14
STALLED_SLOT = 4
CUT_SLOT = 6
RESTART_SLOT = 9
RESTART_SEQ = 500

# The disable lands inside the cut packet's single 1,300-byte message, which is released only at
# its last byte, so the packet has released nothing and is abandoned whole. B's copy of it starts
# after the disable and is ignored. The enable is refused twice, and LINES once, before the poll.
DISABLE_NS = 6200.0
ENABLE_NS = 8000.0

# Feed 0's sink holds tready low from the middle of the stalled packet's stream until after the
# enable, so that packet and the one behind it are still on the list when the feed comes back.
HOLD_FROM_NS = 4700.0
HOLD_NS = 6300.0


def slot_packet(index, seq):
    base = 1000.0 * index
    if index == STALLED_SLOT:
        return packet(seq, 2, [copy("A", base, length=690), copy("B", base + 300, length=690)],
                      length=690)
    if index == CUT_SLOT:
        return packet(seq, 1, [copy("A", base, length=1300), copy("B", base + 300, length=1300)],
                      length=1300)
    if index in (7, 8):
        return None
    # After the enable, A loses one packet that B carries.
    copies = [copy("B", base + 300)] if index == 11 else [copy("A", base), copy("B", base + 300)]
    return packet(seq, 5, copies)


def build():
    packets = []
    seq, other_seq = 1, 1
    for index in range(SLOTS):
        if index == RESTART_SLOT:
            seq = RESTART_SEQ
        first = slot_packet(index, seq)
        if first is None:
            continue
        packets.append(first)
        packets.append({"feed": 1, "session": "FEED1-S1", "seq": other_seq, "msgs": first["msgs"],
                        "copies": [{"line": "A", "t": 1000.0 * index + 700}]})
        seq += len(first["msgs"])
        other_seq += len(first["msgs"])
    result = scenario("ro_s4_disable_mid_write", 44, packets,
                      feed=feed_entry(16, 20000, 20000, out_quota=256))
    config = result["config"]
    config["groups"].append({"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1, "line": "A"})
    config["feeds"][1] = {"lines": ["A"], "port_a": 3}
    config["templates"].append({"feed": 1, "type": 0x41, "domain": 0, "slot": 1,
                                "fields": [[1, 8]]})
    config["pairmap"] = [{"domain": 0, "slot": 1, "hist": 0}]

    disable = int(DISABLE_NS / CLOCK_NS)
    result["feed_control"] = [
        {"cycle": disable, "feed": 0, "ctrl": 2},
        {"cycle": disable + 20, "feed": 0, "ctrl": 3},
        {"cycle": disable + 40, "feed": 0, "reg": "lines"},
        {"cycle": disable + 60, "feed": 0, "ctrl": 1},
        {"cycle": int(ENABLE_NS / CLOCK_NS), "feed": 0, "ctrl": 3, "after_poll": True},
    ]
    result["sink_holds"] = [{"feed": 0, "from_cycle": int(HOLD_FROM_NS / CLOCK_NS),
                             "cycles": int(HOLD_NS / CLOCK_NS), "mid_packet": True}]
    result["extra_counters"] = [["feed", "OUT_DISCARD"]]
    return result
