"""Reorder rules of the sequencer model on hand-worked cases."""

import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import atk_config  # noqa: E402
import atk_model  # noqa: E402
import atk_seq_model  # noqa: E402

US = 1000.0
GAP, LOST, REORDER = 4, 5, 7
TIMEOUT, WINDOW, QUOTA, SESSION, IMMEDIATE = 0, 1, 2, 3, 4
PORT = {"A": 0, "B": 1, "R": 2}
IP = {"A": "239.1.1.1", "B": "239.1.1.2", "R": "239.1.1.3"}


def config(window=4, reorder_ns=10000, recover_ns=10000, **feed):
    entry = {"lines": ["A", "B", "R"], "port_a": 0, "port_b": 1, "port_r": 2,
             "window": window, "reorder_to_ns": reorder_ns, "recover_to_ns": recover_ns}
    entry.update(feed)
    spec = {
        "groups": [{"port": PORT[line], "ip": IP[line], "udp": 30001, "feed": 0, "line": line}
                   for line in "ABR"],
        "feeds": {0: entry},
        "templates": [{"feed": 0, "type": 0x41, "domain": 0, "slot": 0, "fields": [[1, 8]]}],
        "domains": {0: {"members": 3, "window_tq": 4000, "seed": 5}},
    }
    return atk_config.Config("large", spec)


def frame(line, seq, msgs, t_ns, session=b"S" * 10, count=None, keep=None, length=24):
    """A frame of msgs messages starting at seq; keep cuts the payload after that many messages."""
    count = msgs if count is None else count
    payload = session + struct.pack(">QH", seq, count)
    for index in range(msgs):
        body = bytes([0x41]) + (seq + index).to_bytes(8, "big") + bytes(length - 9)
        chunk = struct.pack(">H", len(body)) + body
        if keep is not None and index == keep:
            payload += chunk[:5]
            break
        payload += chunk
    udp = struct.pack(">HHHH", 40000, 30001, 8 + 20 + count * (length + 2), 0)
    ip = bytearray(struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + 8 + 20 + count * (length + 2), 1,
                               0, 16, 17, 0, bytes([10, 0, 0, 1]),
                               bytes(int(x) for x in IP[line].split("."))))
    total = sum(struct.unpack(">10H", bytes(ip)))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    ip[10:12] = struct.pack(">H", ~total & 0xFFFF)
    raw = bytes(12) + b"\x08\x00" + bytes(ip) + udp + payload
    return dict(port=PORT[line], sof=(int(t_ns) + 1000000) << 16, raw=raw + bytes(max(0, 60 - len(raw))))


def heartbeat(line, seq, t_ns, session=b"S" * 10):
    return frame(line, seq, 0, t_ns, session=session)


def run(cfg, frames, control=()):
    frames = sorted(frames, key=lambda f: f["sof"])
    atk_model.schedule(cfg, frames)
    return atk_model.Model(cfg).run(frames, control=control)


def records(model):
    return [(r["kind"], r["seq_first"], r["seq_last"],
             (r["flags"] >> atk_seq_model.REASON_LSB) & 7 if r["kind"] == LOST else None) for r in model.rings[2]]


def stream(model):
    result = []
    for packet in model.streams[0]:
        first = struct.unpack(">Q", packet["payload"][10:18])[0]
        result.append((first + packet["first"], packet["count"], packet["gap"]))
    return result


def joined(model):
    return sorted((op["port"], int.from_bytes(op["key"][:8], "big")) for op in model.join_ops)


def counter(model, name):
    return model.counters.get(("feed", 0, name), 0)


def msg_cycle(cfg, raw_frame, index):
    parsed = atk_model.parse_frame(cfg, raw_frame)
    return parsed.msgs[index]["cycle"]


def test_fill_releases_held():
    model = run(config(), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US), frame("B", 2, 1, 2 * US)])
    assert stream(model) == [(1, 1, False), (2, 1, False), (3, 1, False)]
    assert records(model) == []
    assert counter(model, "HELD") == 1 and counter(model, "DELIVERED") == 3


def test_timeouts_declare_gap_then_lost():
    model = run(config(), [frame("A", 1, 1, 0), frame("A", 3, 2, 1 * US)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, TIMEOUT)]
    assert stream(model) == [(1, 1, False), (3, 2, True)]


def test_fill_before_reorder_timeout_leaves_no_record():
    model = run(config(), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US),
                           frame("B", 2, 1, 9 * US)])
    assert records(model) == []


def test_fill_between_timeouts_keeps_gap_record():
    model = run(config(), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US),
                           frame("R", 2, 1, 15 * US)])
    assert records(model) == [(GAP, 2, 2, None)]
    assert stream(model) == [(1, 1, False), (2, 1, False), (3, 1, False)]
    assert model.streams[0][1]["recovered"]
    assert joined(model) == [(0, 1), (0, 3)]


def test_window1_arrival_102_101_100():
    cfg = config(window=1)
    model = run(cfg, [frame("A", 99, 1, 0), frame("A", 102, 1, 1 * US),
                      frame("A", 101, 1, 2 * US), frame("B", 100, 1, 3 * US)])
    assert records(model) == [(GAP, 100, 100, None), (LOST, 100, 100, WINDOW)]
    assert stream(model) == [(99, 1, False), (101, 1, True), (102, 1, False)]
    assert counter(model, "DUPLICATE") == 1 and counter(model, "DELIVERED") == 3


def test_window_full_loss_past_live_copy_not_yet_at_expected():
    # B's copy of 100 has started but its first long message has not arrived when 101 comes.
    model = run(config(window=1), [frame("A", 99, 1, 0), frame("A", 102, 1, 1 * US),
                                   frame("B", 100, 2, 2 * US, length=600),
                                   frame("A", 101, 1, 2 * US + 50)])
    assert records(model) == [(GAP, 100, 100, None), (LOST, 100, 100, WINDOW)]
    assert stream(model) == [(99, 1, False), (101, 1, True), (102, 1, False)]
    assert counter(model, "DUPLICATE") == 2


def test_live_copy_past_owner_dropped_when_window_full():
    # Window 1: 10 is held; A owns 1-3 with long messages and B's 1-5 runs past it at 4 with no room.
    model = run(config(window=1), [frame("A", 0, 1, 0), frame("A", 10, 1, 1 * US),
                                   frame("A", 1, 3, 2 * US, length=600),
                                   frame("B", 1, 5, 2 * US + 250)])
    assert [(r["kind"], r["seq_first"], r["seq_last"]) for r in model.rings[3]] == [(REORDER, 4, 2)]
    assert counter(model, "REORDER") == 1


def test_window_full_above_head_forces_lowest_hole():
    model = run(config(window=2), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US),
                                   frame("A", 5, 1, 2 * US), frame("A", 7, 1, 3 * US),
                                   frame("B", 4, 1, 4 * US)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, WINDOW),
                              (GAP, 6, 6, None), (LOST, 6, 6, TIMEOUT)]
    assert stream(model) == [(1, 1, False), (3, 1, True), (4, 1, False), (5, 1, False),
                             (7, 1, True)]


def test_window_full_covered_copy_is_not_held():
    model = run(config(window=1), [frame("A", 99, 1, 0), frame("A", 101, 1, 1 * US),
                                   frame("B", 101, 1, 2 * US), frame("B", 100, 1, 3 * US)])
    assert records(model) == [] and model.rings[3] == []
    assert stream(model) == [(99, 1, False), (100, 1, False), (101, 1, False)]
    assert counter(model, "HELD") == 1 and counter(model, "DUPLICATE") == 1


def test_window_full_longer_copy_is_reorder_drop():
    model = run(config(window=1), [frame("A", 99, 1, 0), frame("A", 101, 1, 1 * US),
                                   frame("B", 101, 2, 2 * US), frame("B", 100, 1, 3 * US),
                                   frame("A", 102, 1, 4 * US)])
    # B's copy is covered up to 101, so its record names the dropped 102 and one message.
    assert [(r["kind"], r["seq_first"], r["seq_last"]) for r in model.rings[3]] == [(REORDER, 102, 1)]
    assert records(model) == []
    assert stream(model) == [(99, 1, False), (100, 1, False), (101, 1, False), (102, 1, False)]
    assert counter(model, "REORDER") == 1 and counter(model, "DUPLICATE") == 1


def test_window_loss_split_at_heartbeat_mark():
    model = run(config(window=0), [frame("A", 1, 2, 0), heartbeat("A", 5, 1 * US),
                                   frame("A", 8, 1, 2 * US)])
    assert records(model) == [(GAP, 3, 4, None), (LOST, 3, 4, WINDOW),
                              (GAP, 5, 7, None), (LOST, 5, 7, WINDOW)]
    assert stream(model) == [(1, 2, False), (8, 1, True)]


def test_window_zero_declares_at_once_with_reason_window():
    model = run(config(window=0), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, WINDOW)]


def test_heartbeat_below_head_splits_hole():
    # Heartbeat 110 at 1 us, head 120 at 6 us: 100-109 ages from 1 us, 110-119 from 6 us.
    model = run(config(), [frame("A", 99, 1, 0), heartbeat("A", 110, 1 * US),
                           frame("A", 120, 3, 6 * US)])
    assert records(model) == [(GAP, 100, 109, None), (LOST, 100, 109, TIMEOUT),
                              (GAP, 110, 119, None), (LOST, 110, 119, TIMEOUT)]
    assert stream(model) == [(99, 1, False), (120, 3, True)]


def test_heartbeat_reveals_lost_final_packet_in_idle_time():
    model = run(config(), [frame("A", 1, 2, 0), heartbeat("A", 5, 2 * US)])
    assert records(model) == [(GAP, 3, 4, None), (LOST, 3, 4, TIMEOUT)]


def test_truncated_head_leaves_new_hole():
    # A's held 10-19 ends after five messages; B's copy fills 15-19 later.
    model = run(config(), [frame("A", 1, 9, 0), frame("A", 10, 10, 1 * US, keep=5),
                           frame("B", 20, 1, 2 * US), frame("B", 10, 10, 3 * US)])
    assert records(model) == []
    assert stream(model) == [(1, 9, False), (10, 5, False), (15, 5, False), (20, 1, False)]
    assert [p["truncated"] for p in model.streams[0]] == [False, True, False, False]


def test_truncated_coverer_leaves_copy_partly_covered():
    # B's copy starts while A's held copy arrives; A ends after 5 of 10 messages.
    model = run(config(), [frame("A", 1, 8, 0), frame("A", 10, 10, 1 * US, keep=5),
                           frame("B", 10, 10, 1 * US + 20), frame("B", 9, 1, 3 * US)])
    assert records(model) == []
    assert stream(model) == [(1, 8, False), (9, 1, False), (10, 5, False), (15, 5, False)]
    assert [number for port, number in joined(model) if 10 <= number < 20] == list(range(10, 20))
    assert [port for port, number in joined(model) if 15 <= number < 20] == [1] * 5
    assert counter(model, "DUPLICATE") == 5


def test_recovery_spanning_held_packet_delivers_through_it():
    model = run(config(), [frame("A", 152, 1, 0), frame("A", 161, 3, 1 * US),
                           frame("R", 153, 18, 2 * US)])
    assert records(model) == []
    assert stream(model) == [(152, 1, False), (153, 18, False)]
    assert [number for _, number in joined(model)] == [152, 161, 162, 163]


def test_owner_passes_head_and_frees_its_slot():
    # Window 1: R's long messages pass the held 5 well before B's 12 starts, so 12 finds room.
    model = run(config(window=1), [frame("A", 1, 1, 0), frame("A", 5, 1, 1 * US),
                                   frame("R", 2, 10, 2 * US, length=600),
                                   frame("B", 12, 2, 3500)])
    assert model.rings[3] == [] and records(model) == []
    assert stream(model) == [(1, 1, False), (2, 10, False), (12, 2, False)]
    assert counter(model, "HELD") == 2 and counter(model, "REORDER") == 0


def test_early_packet_spanning_held_packet():
    # Coverage is taken at 158 only, so 161-163 are claimed by both held packets.
    model = run(config(), [frame("A", 152, 1, 0), frame("A", 161, 3, 1 * US),
                           frame("B", 158, 13, 2 * US), frame("A", 153, 5, 3 * US)])
    assert records(model) == []
    assert stream(model) == [(152, 1, False), (153, 5, False), (158, 13, False)]
    assert counter(model, "DUPLICATE") == 0 and counter(model, "DELIVERED") == 22
    assert sorted(number for _, number in joined(model)) == sorted(
        list(range(152, 171)) + [161, 162, 163])


def test_copy_covered_at_its_first_number():
    model = run(config(), [frame("A", 152, 1, 0), frame("A", 161, 3, 1 * US),
                           frame("B", 161, 3, 1 * US + 300), frame("A", 153, 8, 3 * US)])
    assert stream(model) == [(152, 1, False), (153, 8, False), (161, 3, False)]
    assert counter(model, "DUPLICATE") == 3 and counter(model, "HELD") == 2
    assert counter(model, "SKEW") == 1


def test_copy_covered_by_recovery_entry_takes_no_skew():
    # B's copy is covered by R's held packet, which is no A/B pair, and A never sent 4.
    model = run(config(), [frame("A", 1, 1, 0), frame("R", 4, 3, 1 * US), frame("B", 4, 2, 2 * US),
                           frame("A", 2, 2, 3 * US)])
    assert stream(model) == [(1, 1, False), (2, 2, False), (4, 3, False)]
    assert counter(model, "DUPLICATE") == 2 and counter(model, "SKEW") == 0


def test_session_change_flushes_two_holes():
    old, new = b"OLD-SESS-1", b"NEW-SESS-1"
    model = run(config(), [frame("A", 100, 1, 0, session=old), frame("A", 104, 3, 1 * US, session=old),
                           frame("A", 110, 3, 2 * US, session=old), frame("A", 1, 2, 3 * US, session=new)])
    assert records(model) == [(GAP, 101, 103, None), (LOST, 101, 103, SESSION),
                              (GAP, 107, 109, None), (LOST, 107, 109, SESSION)]
    assert stream(model) == [(100, 1, False), (104, 3, True), (110, 3, True), (1, 2, False)]
    assert counter(model, "SESSIONS") == 2


def test_heartbeat_starting_flush_sets_no_mark():
    old, new = b"OLD-SESS-1", b"NEW-SESS-1"
    model = run(config(), [frame("A", 1, 1, 0, session=old), frame("A", 3, 1, 1 * US, session=old),
                           heartbeat("A", 5, 2 * US, session=new)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, SESSION)]
    assert stream(model) == [(1, 1, False), (3, 1, True)]


def test_packet_starting_flush_finds_window_full():
    # Window 1 holds the old session's 3 when the new session's first packet starts the flush.
    old, new = b"OLD-SESS-1", b"NEW-SESS-1"
    model = run(config(window=1), [frame("A", 1, 1, 0, session=old), frame("A", 3, 1, 1 * US, session=old),
                                   frame("A", 1, 2, 2 * US, session=new)])
    assert [(r["kind"], r["seq_first"]) for r in model.rings[3]] == [(REORDER, 1)]
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, SESSION)]
    assert stream(model) == [(1, 1, False), (3, 1, True)]


def test_late_recovery_after_loss():
    model = run(config(), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US),
                           frame("R", 2, 1, 30 * US)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, TIMEOUT)]
    assert counter(model, "LATE_RECOV") == 1 and counter(model, "DUPLICATE") == 1
    assert len(model.streams[0]) == 2


def test_reorder_drop_when_head_still_arriving():
    # Window 1: 3 to 42 is held and still arriving when 50 starts above it.
    model = run(config(window=1), [frame("A", 1, 1, 0), frame("A", 3, 40, 1 * US),
                                   frame("B", 50, 1, 1 * US + 100)])
    assert [(r["kind"], r["seq_first"]) for r in model.rings[3]] == [(REORDER, 50)]
    assert counter(model, "REORDER") == 1
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, TIMEOUT)]


def test_quota_refusal_forces_lowest_hole():
    model = run(config(adm_quota=2), [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US),
                                      frame("A", 5, 1, 2 * US), frame("A", 6, 1, 3 * US)])
    assert [r["kind"] for r in model.rings[3]] == [6]
    assert records(model)[:2] == [(GAP, 2, 2, None), (LOST, 2, 2, QUOTA)]
    assert stream(model)[:2] == [(1, 1, False), (3, 1, True)]


def test_disable_frees_held_and_enable_starts_afresh():
    cfg = config()
    frames = [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US), frame("A", 50, 1, 20 * US)]
    frames_sorted = sorted(frames, key=lambda f: f["sof"])
    atk_model.schedule(cfg, frames_sorted)
    control = [dict(cycle=2000, feed=0, ctrl=0), dict(cycle=4000, feed=0, ctrl=3)]
    model = atk_model.Model(cfg).run(frames_sorted, control=control)
    assert records(model) == []
    assert stream(model) == [(1, 1, False), (50, 1, False)]
    assert counter(model, "SESSIONS") == 2


def test_disable_inside_owner_streams_its_run_unless_output_disabled():
    cfg = config()
    for ctrl, streamed in ((2, [(1, 1, False)]), (0, [])):
        frames = [frame("A", 1, 2, 0, length=600)]
        atk_model.schedule(cfg, frames)
        model = atk_model.Model(cfg).run(frames, control=[dict(cycle=120, feed=0, ctrl=ctrl)])
        assert stream(model) == streamed
        assert counter(model, "OUT_DISCARD") == 1 - len(streamed)
        assert counter(model, "OUT_PACKETS") == len(streamed)


def test_disable_before_first_message_abandons_packet():
    cfg = config()
    frames = [frame("A", 1, 1, 0), frame("A", 2, 1, 1 * US, length=1300), frame("A", 3, 1, 20 * US)]
    atk_model.schedule(cfg, frames)
    cut = frames[1]["beat_cycles"][len(frames[1]["beat_cycles"]) // 2]
    control = [dict(cycle=cut, feed=0, ctrl=2), dict(cycle=cut + 10, feed=0, ctrl=3),
               dict(cycle=cut + 20, feed=0, reg="lines"), dict(cycle=5000, feed=0, ctrl=3)]
    model = atk_model.Model(cfg).run(frames, control=control)
    assert model.refused_controls == [1, 2]
    assert [(feed, released) for feed, _, _, released in model.abandoned] == [(0, 0)]
    assert stream(model) == [(1, 1, False), (3, 1, False)]
    assert records(model) == []
    assert joined(model) == [(0, 1), (0, 3)]
    assert model.counters[("port", 0, "MESSAGES")] == 2
    assert model.counters[("port", 0, "TRUNCATED")] == 0


def test_disable_after_first_message_ends_packet_as_before():
    cfg = config()
    frames = [frame("A", 1, 2, 0, length=600)]
    atk_model.schedule(cfg, frames)
    first, second = (msg_cycle(cfg, frames[0], index) for index in (0, 1))
    control = [dict(cycle=(first + second) // 2, feed=0, ctrl=2)]
    model = atk_model.Model(cfg).run(frames, control=control)
    assert [released for _, _, _, released in model.abandoned] == [1]
    assert stream(model) == [(1, 1, False)]
    assert joined(model) == [(0, 1)]
    assert model.counters[("port", 0, "MESSAGES")] == 2


def test_enable_accepted_once_abandoned_packet_settled():
    cfg = config()
    frames = [frame("A", 1, 1, 0, length=1300)]
    atk_model.schedule(cfg, frames)
    cut = frames[0]["beat_cycles"][len(frames[0]["beat_cycles"]) // 2]
    end = frames[0]["beat_cycles"][-1]
    late = end + atk_seq_model.ABANDON_SETTLE + 1
    model = atk_model.Model(cfg).run(frames, control=[dict(cycle=cut, feed=0, ctrl=2),
                                                      dict(cycle=late, feed=0, ctrl=3)])
    assert model.refused_controls == []
    assert model.sequencers[0].enabled
    try:
        atk_model.Model(cfg).run(frames, control=[dict(cycle=cut, feed=0, ctrl=2),
                                                  dict(cycle=end + 1, feed=0, ctrl=3)])
    except ValueError:
        pass
    else:
        raise AssertionError("an enable while ABANDONING may be clearing has no single answer")


def test_both_timeouts_zero_keep_immediate_loss():
    model = run(config(window=8, reorder_ns=0, recover_ns=0),
                [frame("A", 1, 1, 0), frame("A", 3, 1, 1 * US), frame("B", 2, 1, 2 * US)])
    assert records(model) == [(GAP, 2, 2, None), (LOST, 2, 2, IMMEDIATE)]
    assert stream(model) == [(1, 1, False), (3, 1, True)]


if __name__ == "__main__":
    count = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_"):
            function()
            count += 1
    print("%d passed, 0 failed" % count)
