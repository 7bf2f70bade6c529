"""Checks of the reference model on hand-worked cases."""

import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import atk_config  # noqa: E402
import atk_model  # noqa: E402
from atk_hash import crc32c, crc64, key_hash  # noqa: E402


def base_config(**extra):
    spec = {
        "groups": [{"port": 0, "ip": "239.1.1.1", "udp": 30001, "feed": 0, "line": "A"},
                   {"port": 1, "ip": "239.1.1.2", "udp": 30001, "feed": 0, "line": "B"},
                   {"port": 2, "ip": "239.1.1.3", "udp": 30001, "feed": 1, "line": "A"}],
        "feeds": {0: {"lines": ["A", "B"], "port_a": 0, "port_b": 1},
                  1: {"lines": ["A"], "port_a": 2}},
        "templates": [{"feed": 0, "type": 0x41, "domain": 0, "slot": 0, "fields": [[1, 8]]},
                      {"feed": 1, "type": 0x41, "domain": 0, "slot": 1, "fields": [[1, 8]]}],
        "domains": {0: {"members": 3, "window_tq": 4000, "seed": 5}},
    }
    spec.update(extra)
    return atk_config.Config("large", spec)


def frame(dst_ip, seq, keys, vlan=False, session=b"S" * 10, length=14):
    payload = session + struct.pack(">QH", seq, len(keys))
    for key in keys:
        body = bytes([0x41]) + key.to_bytes(8, "big") + bytes(length - 9)
        payload += struct.pack(">H", len(body)) + body
    udp = struct.pack(">HHHH", 40000, 30001, 8 + len(payload), 0) + payload
    ip = bytearray(struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + len(udp), 1, 0, 16, 17, 0,
                               bytes([10, 0, 0, 1]), bytes(int(x) for x in dst_ip.split("."))))
    total = sum(struct.unpack(">10H", bytes(ip)))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    ip[10:12] = struct.pack(">H", ~total & 0xFFFF)
    eth = bytes(6) + bytes(6) + (b"\x81\x00\x00\x64" if vlan else b"") + b"\x08\x00"
    return eth + bytes(ip) + udp


def run(cfg, frames):
    atk_model.schedule(cfg, frames)
    return atk_model.Model(cfg).run(frames)


def feed0_frames(specs):
    """Frames of feed 0 on line A from (time in ns, first number, keys, message length)."""
    return [dict(port=0, sof=(1000 + at) << 16, raw=frame("239.1.1.1", seq, keys, length=length))
            for at, seq, keys, length in specs]


def joined(model):
    return sorted((op["port"], int.from_bytes(op["key"][:8], "big")) for op in model.join_ops)


def stream(model):
    return [(struct.unpack(">Q", packet["payload"][10:18])[0] + packet["first"], packet["count"])
            for packet in model.streams[0]]


def test_crc_check_values():
    assert crc64(b"123456789", 0) == 0x6C40DF5F0B497347
    fp, bank, bucket0, bucket1 = key_hash(bytes(32), 0, 0, 8, 2048)
    assert fp == 0 and bank == 0 and bucket0 == 0 and bucket1 == 0
    fp, bank, bucket0, bucket1 = key_hash(bytes(32), 1, 0, 8, 2048)
    h64 = crc64(bytes(32) + b"\x01", 0)
    assert fp == h64 & (2 ** 48 - 1) and bank == (h64 >> 48) & 7
    assert bucket1 == crc32c(bytes(32) + b"\x01", 0) & 0x7FF


def test_message_time_and_vlan_offset():
    cfg = base_config()
    plain = dict(port=0, sof=1 << 30, raw=frame("239.1.1.1", 1, [7]))
    tagged = dict(port=0, sof=1 << 30, raw=frame("239.1.1.1", 1, [7], vlan=True))
    atk_model.schedule(cfg, [plain, tagged])
    first = atk_model.parse_frame(cfg, plain).msgs[0]
    second = atk_model.parse_frame(cfg, tagged).msgs[0]
    assert first["offset"] == 14 + 20 + 8 + 20
    assert second["offset"] == first["offset"] + 4
    byte_time = cfg.ports[0]["byte_time"]
    assert first["tq"] == ((1 << 30) + first["offset"] * byte_time) >> 14


def test_duplicate_line_and_skew():
    cfg = base_config()
    frames = [dict(port=0, sof=1000 << 16, raw=frame("239.1.1.1", 1, [1, 2])),
              dict(port=1, sof=1300 << 16, raw=frame("239.1.1.2", 1, [1, 2]))]
    model = run(cfg, frames)
    assert model.counters[("feed", 0, "DELIVERED")] == 2
    assert model.counters[("feed", 0, "DUPLICATE")] == 2
    assert model.skew_hist[0] == [(1300 << 16 >> 14) - (1000 << 16 >> 14)]
    assert len(model.streams[0]) == 1


def test_skew_for_a_copy_that_delivers_its_tail():
    # A sends 1-2 and 3-4 in two packets, B sends 1-4 in one. B's message 0 is a DUP, so the pair
    # (1 on A, 1 on B) is sampled although B delivers 3-4.
    cfg = base_config()
    frames = [dict(port=0, sof=1000 << 16, raw=frame("239.1.1.1", 1, [1, 2])),
              dict(port=1, sof=1010 << 16, raw=frame("239.1.1.2", 1, [1, 2, 3, 4])),
              dict(port=0, sof=1300 << 16, raw=frame("239.1.1.1", 3, [3, 4]))]
    model = run(cfg, frames)
    assert [(p["first"], p["count"]) for p in model.streams[0]] == [(0, 2), (2, 2)]
    assert model.skew_hist[0] == [(1010 << 16 >> 14) - (1000 << 16 >> 14)]


def test_gap_declared_at_once():
    cfg = base_config()
    frames = [dict(port=0, sof=1000 << 16, raw=frame("239.1.1.1", 1, [1])),
              dict(port=0, sof=2000 << 16, raw=frame("239.1.1.1", 4, [4]))]
    model = run(cfg, frames)
    kinds = [(r["kind"], r["seq_first"], r["seq_last"]) for r in model.rings[2]]
    assert kinds == [(4, 2, 3), (5, 2, 3)]
    assert model.streams[0][1]["gap"] and not model.streams[0][0]["gap"]


def test_match_window_inclusive():
    cfg = base_config()
    frames = [dict(port=0, sof=0, raw=frame("239.1.1.1", 1, [9])),
              dict(port=2, sof=1000 << 16, raw=frame("239.1.1.3", 1, [9]))]
    model = run(cfg, frames)
    assert [r["delay"] for r in model.rings[0]] == [4000]
    frames[1]["sof"] = (1000 << 16) + (1 << 14)
    model = run(cfg, frames)
    assert model.rings[0] == [] and len(model.rings[1]) == 2


def test_eviction_takes_older_of_two_oldest():
    cfg = base_config()
    bank = atk_model.Bank(atk_model.Model(cfg), 0)
    for number in range(9):
        bank.operate(dict(fp=number + 1, domain=0, slot=0, feed=0, tq=number, bucket0=3,
                          bucket1=5, cycle=number))
    evicted = bank.model.rings[3]
    assert len(evicted) == 1 and evicted[0]["fp"] == 1


# FEED DISABLE
def test_disable_before_first_message_abandons_packet():
    cfg = base_config()
    frames = feed0_frames([(0, 1, [1], 14), (1000, 2, [2], 1300), (20000, 3, [3], 14)])
    atk_model.schedule(cfg, frames)
    cut = frames[1]["beat_cycles"][len(frames[1]["beat_cycles"]) // 2]
    control = [dict(cycle=cut, feed=0, ctrl=2), dict(cycle=cut + 10, feed=0, ctrl=3),
               dict(cycle=cut + 20, feed=0, reg="lines"), dict(cycle=5000, feed=0, ctrl=3)]
    model = atk_model.Model(cfg).run(frames, control=control)
    assert model.refused_controls == [1, 2]
    assert [(feed, released) for feed, _, _, released in model.abandoned] == [(0, 0)]
    assert stream(model) == [(1, 1), (3, 1)]
    assert model.rings[2] == []
    assert joined(model) == [(0, 1), (0, 3)]
    assert model.counters[("port", 0, "MESSAGES")] == 2
    assert model.counters[("port", 0, "TRUNCATED")] == 0


def test_disable_after_first_message_ends_packet_as_before():
    cfg = base_config()
    frames = feed0_frames([(0, 1, [1, 2], 600)])
    atk_model.schedule(cfg, frames)
    parsed = atk_model.parse_frame(cfg, frames[0])
    first, second = (parsed.msgs[index]["cycle"] for index in (0, 1))
    model = atk_model.Model(cfg).run(frames, control=[dict(cycle=(first + second) // 2, feed=0, ctrl=2)])
    # still arriving at the disable, so its outcome has count 0
    assert [released for _, _, _, released in model.abandoned] == [1]
    assert stream(model) == []
    assert joined(model) == [(0, 1)]
    assert model.counters[("port", 0, "MESSAGES")] == 2


def test_enable_accepted_once_abandoned_packet_settled():
    cfg = base_config()
    frames = feed0_frames([(0, 1, [1], 1300)])
    atk_model.schedule(cfg, frames)
    cut = frames[0]["beat_cycles"][len(frames[0]["beat_cycles"]) // 2]
    end = frames[0]["beat_cycles"][-1]
    late = end + atk_model.ABANDON_SETTLE + 1
    model = atk_model.Model(cfg).run(frames, control=[dict(cycle=cut, feed=0, ctrl=2),
                                                      dict(cycle=late, feed=0, ctrl=3)])
    assert model.refused_controls == []
    assert model.feed_runs[0].seq.enabled
    try:
        atk_model.Model(cfg).run(frames, control=[dict(cycle=cut, feed=0, ctrl=2),
                                                  dict(cycle=end + 1, feed=0, ctrl=3)])
    except ValueError:
        pass
    else:
        raise AssertionError("an enable while ABANDONING may be clearing has no single answer")


def ring_records(cycles):
    return [dict(kind=1, fp=number, cycle=cycle) for number, cycle in enumerate(cycles)]


def statuses(outcome):
    return [status for _, status in outcome[0]]


def test_ring_full_keeps_first_records():
    outcome = atk_model.ring_outcome(ring_records([0, 100, 200, 300, 400, 500]), 4)
    assert statuses(outcome) == ["written"] * 4 + ["dropped"] * 2
    assert outcome[1] == (4, 4)


def test_ring_consumer_move_frees_slots():
    outcome = atk_model.ring_outcome(ring_records([0, 100, 200, 300, 400, 500, 600, 700]), 4,
                                     moves=[(150, 2)])
    assert statuses(outcome) == ["written"] * 6 + ["dropped"] * 2
    assert outcome[1] == (6, 6)


def test_ring_move_close_to_a_record_is_open():
    outcome = atk_model.ring_outcome(ring_records([0, 100, 200, 300, 400]), 4, moves=[(380, 1)])
    assert statuses(outcome) == ["written"] * 4 + ["either"]
    assert outcome[1] == (4, 5)


def test_ring_stop_drops_past_producer_until_restart():
    records = ring_records([0, 100, 200, 300, 2000, 2100])
    outcome = atk_model.ring_outcome(records, 16, segments=[(2, 1000)])
    assert statuses(outcome) == ["written", "written", "dropped", "dropped", "written", "written"]
    assert outcome[1] == (4, 4)
    outcome = atk_model.ring_outcome(records, 16, segments=[(2, None)])
    assert statuses(outcome) == ["written"] * 2 + ["dropped"] * 4


def test_ring_restart_close_to_a_record_is_open():
    outcome = atk_model.ring_outcome(ring_records([0, 100, 990, 2000]), 16, segments=[(1, 1000)])
    assert statuses(outcome) == ["written", "dropped", "either", "written"]
    assert outcome[1] == (2, 3)


def test_ring_order_unknown_at_last_slot():
    outcome = atk_model.ring_outcome(ring_records([0, 1, 2, 100]), 2)
    assert statuses(outcome) == ["either"] * 3 + ["dropped"]
    assert outcome[1] == (2, 2)


def test_ring_consumer_following_and_disabled_ring():
    records = ring_records([0, 100, 200, 300, 400])
    assert statuses(atk_model.ring_outcome(records, 2, follows=True)) == ["written"] * 5
    assert atk_model.ring_outcome(records, 2, enable=False)[1] == (0, 0)


def test_ring_queue_open_records():
    records = ring_records([0, 100, 200])
    outcome = atk_model.ring_outcome(records, 16, queue_open={id(records[1])})
    assert statuses(outcome) == ["written", "either", "written"]
    assert outcome[1] == (2, 3)


def test_refusal_record_is_compared_whole():
    record = dict(kind=6, flags=1, feed=2, feed2=0, port=3, seq_first=40, seq_last=3, tq_event=77)
    value = atk_model.encode_record(record)
    fields = atk_model.decode_record(value)
    assert atk_model.record_matches(record, fields, value)
    assert not atk_model.record_matches(record, fields, value | 1 << 250)


def test_sweeper_age_is_a_lower_bound():
    record = dict(kind=2, flags=0, feed=0, domain=0, mask=1, fp=5, tq_first=9,
                  delay=("at_least", 100))
    fields = dict(record, delay=100)
    assert atk_model.record_matches(record, fields)
    assert not atk_model.record_matches(record, dict(record, delay=99))


def test_histogram_bins():
    assert atk_model.join_bin(6) == 5
    assert atk_model.join_bin(1000) == 19
    assert atk_model.skew_bin(-1) == 32
    assert atk_model.skew_bin(-(2 ** 31)) == 63
    assert atk_model.skew_bin(1) == 1
    words = atk_model.histogram_words([-3, 5], True)
    assert words[64:] == [2, (1 << 64) - 3, 5, 2]


def test_port_event_cycles_decide_races():
    # A's copy ends first on the wire, but B's port sends its MSG events earlier: B's messages are the
    # first copies and are joined, A's are DUP.
    cfg = base_config()
    frames = [dict(port=0, sof=1000 << 16, raw=frame("239.1.1.1", 1, [1, 2])),
              dict(port=1, sof=1010 << 16, raw=frame("239.1.1.2", 1, [1, 2]))]
    atk_model.schedule(cfg, frames)
    PKT, MSG, END = atk_model.EV_PKT, atk_model.EV_MSG, atk_model.EV_END
    events = {0: [(40, PKT, 0, 0, 0, 0, 1), (50, MSG, 0, 0, 0, 0, 0), (52, MSG, 0, 0, 1, 0, 0),
                  (53, END, 0, 0, 2, 0, 0)],
              1: [(30, PKT, 0, 1, 0, 0, 1), (50, MSG, 0, 1, 0, 0, 0), (51, MSG, 0, 1, 1, 0, 0),
                  (52, END, 0, 1, 2, 0, 0)]}
    model = atk_model.Model(cfg).run(frames, port_events=events)
    assert model.port_timing == []
    # Message 1 comes in one cycle on both lines, so A takes it, and B's message 2 comes a cycle earlier.
    assert joined(model) == [(0, 1), (1, 2)]
    assert [(p["first"], p["count"]) for p in model.streams[0]] == [(0, 2)]

    # An event that no frame explains is reported.
    events[1].append((60, PKT, 0, 1, 0, 0, 7))
    model = atk_model.Model(cfg).run(frames, port_events=events)
    assert len(model.port_timing) == 1 and "matches no frame" in model.port_timing[0]


if __name__ == "__main__":
    count = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_"):
            function()
            count += 1
    print("%d passed, 0 failed" % count)
