"""Back-to-back snapshots under matched traffic, the second written while the statistics unit still
scrubs after the first.

Four bursts of matched keys between feed 0 and feed 1 (late copies 0.6 to 0.8 us behind). The first
snapshot, at cycle 3,500, finds the unit idle and is taken at once. Its counters and the join
histogram are read while the second burst flows. The second TAKE is written at cycle 7,200, about
3,700 cycles after the first swap and so about 2,500 cycles before the scrub ends, and a TAKE with
CLEAR follows 400 cycles later and joins it. The third burst arrives after these writes and ends by
cycle 8,600. No frame comes from cycle 8,700 until well after the scrub, so the prediction of the
held snapshot does not hang on its exact cycle, and the fourth burst starts at cycle 11,000.

Both snapshots must equal the model run on the frames before their cuts (3,500 and 8,700), counters
and every word of the join histogram's period, and so must the period of the final snapshot.
SNAPSHOT_PENDING must read 0 after the first write and 1 after the second, the joined writes count
as one snapshot, and the third burst must move counters and join samples after the second write, so
a snapshot taken at the write instead of the swap would fail. The runner also checks that no frame
falls between a cut and the cycle at which the poll saw the bit clear.

Only the join histogram is read. The skew histograms of both feeds are empty here, and reading
them would push the second write past the scrub.
"""

SPACING_NS = 40.0
PER_PACKET = 8
CYCLE_NS = 2.6042


def burst(first, count, start_cycle):
    """Keys first to first + count - 1, the late copy 600 to 800 ns behind."""
    packets = []
    start_ns = start_cycle * CYCLE_NS
    for offset in range(0, count, PER_PACKET):
        index = first + offset
        msgs = [{"key": "%016x" % (0x6100 + index + number), "len": 20}
                for number in range(min(PER_PACKET, count - offset))]
        time_ns = start_ns + offset * SPACING_NS
        late_ns = time_ns + 600.0 + (index // PER_PACKET * 7 % 5) * 50.0
        packets.append({"feed": 0, "seq": 1 + index, "msgs": msgs,
                        "copies": [{"line": "A", "t": time_ns}]})
        packets.append({"feed": 1, "seq": 1 + index, "msgs": msgs,
                        "copies": [{"line": "A", "t": late_ns}]})
    return packets


def malformed(start_cycle, count):
    return [{"feed": 0, "seq": 1, "msgs": [{"key": "%016x" % (0x7A00 + number), "len": 20}],
             "copies": [{"line": "A", "t": start_cycle * CYCLE_NS + 300.0 * number,
                         "fault": "bad_checksum"}]}
            for number in range(count)]


def build():
    packets = burst(0, 96, 0) + malformed(400, 3)
    packets += burst(96, 64, 4000)
    packets += burst(160, 24, 7350) + malformed(7500, 2)
    packets += burst(184, 48, 11000)
    return {
        "name": "snapshot_scrub",
        "build": "large",
        "seed": 23,
        "mem_delay": 40,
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
            "pairmap": [{"domain": 0, "slot": 1, "hist": 3}],
            "rings": {0: {"size_log2": 12}},
        },
        "packets": packets,
        "hists": [3],
        "during": [
            {"cycle": 3500, "op": "snapshot", "hists": True, "quiet": True, "pending": False},
            {"cycle": 7200, "op": "snapshot", "hists": True, "quiet": True, "quiet_from": 8700,
             "pending": True, "join_after": 400, "clear": True},
        ],
    }
