"""Shared builder: random feed protocol on feed 0 (A, B and recovery) and its joined copy on feed 1."""

import os
import random
import sys

from reorder_feed import copy, heartbeat, packet, scenario

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))

# Packets come in bursts of four, 500 ns apart, every 8 us. Every hole is revealed inside a burst,
# so its gap and lost times fall 3 to 6 us after a burst start, where no frame arrives.
SLOT_NS = 500.0
BURST = 4
PERIOD_NS = 8000.0
REORDER_NS = 3000
RECOVER_NS = 8000
WINDOW = 10
FEED1_DELAY_NS = 1500.0
SESSIONS = (("RANDOM-S1", 1000, 60), ("RANDOM-S2", 1, 32))
RECOVERY_NS = ((0.4, 800.0), (0.6, 6200.0), (0.75, 14500.0))
# B's copy follows A's by the first value plus up to the second (ns).
B_SKEW_NS = (250.0, 200.0)


def slot_time(start_ns, index):
    return start_ns + (index // BURST) * PERIOD_NS + (index % BURST) * SLOT_NS


def session_packets(rng, session, first_seq, count, start_ns, final, b_skew):
    """Packets of one session; the last ones of a session that is not final leave holes open."""
    packets = []
    seq = first_seq
    for index in range(count):
        msgs = rng.randint(1, 6)
        base = slot_time(start_ns, index)
        tail = not final and index >= count - 4
        lost_a = rng.random() < (0.5 if tail else 0.25)
        lost_b = rng.random() < (0.5 if tail else 0.25) or (tail and index == count - 3)
        if tail and index == count - 3:
            lost_a = True
        if tail and index == count - 1:
            lost_a = False
        copies = []
        # Now and then B's copy leaves with A's, with twelve messages or more and a VLAN tag on A's copy.
        # The two ports are admitted a cycle apart and release the first messages back to back, so only
        # messages that follow the wire meet in one cycle, and the tag moves A's beat boundaries.
        b_at = b_skew[0] + rng.random() * b_skew[1]
        together = rng.random() < 0.15
        if together:
            msgs = max(msgs, 12)
        for line, skew, lost in (("A", 0.0, lost_a), ("B", b_at, lost_b)):
            if lost:
                continue
            delay = SLOT_NS * rng.choice((1, 2)) if rng.random() < 0.1 else 0.0
            keep = rng.randint(1, msgs - 1) if msgs > 1 and rng.random() < 0.06 else None
            jitter = rng.random() * 40
            if together:
                skew, delay, jitter = 0.0, 0.0, 0.0
            item = copy(line, base + skew + delay + jitter, keep=keep)
            if together and line == "A":
                item["vlan"] = [100]
                if keep is not None:
                    item["truncate"] += 4
            copies.append(item)
        if not tail:
            draw = rng.random()
            later = [at for limit, at in RECOVERY_NS if draw < limit]
            if lost_a and lost_b and later:
                copies.append(copy("R", base + later[0] + rng.random() * 500))
            elif rng.random() < 0.04:
                copies.append(copy("R", base + 800.0 + rng.random() * 500))
        if copies:
            packets.append(dict(packet(seq, msgs, copies, session=session), nominal=base))
        seq += msgs
        if rng.random() < 0.08:
            at = base + 250.0
            packets.append(heartbeat(seq, [copy("A", at), copy("B", at + 300)], session=session))
    return packets, seq


def feed1_packets(feed0_packets):
    """Every message of feed 0 once more on feed 1, 1.5 us after its nominal time."""
    packets = []
    seq = 1
    for entry in feed0_packets:
        if not entry["msgs"]:
            continue
        nominal = entry["nominal"]
        packets.append({"feed": 1, "session": "FEED1-S1", "seq": seq, "msgs": entry["msgs"],
                        "copies": [{"line": "A", "t": nominal + FEED1_DELAY_NS}]})
        seq += len(entry["msgs"])
    return packets


def draw(seed, skew):
    rng = random.Random(seed)
    packets = []
    start = 0.0
    for number, (session, first_seq, count) in enumerate(SESSIONS):
        final = number == len(SESSIONS) - 1
        new, _ = session_packets(rng, session, first_seq, count, start, final, skew)
        # Copies of a session that is left stay ahead of the next session's first frame, which
        # comes before any hole of the last burst reaches its gap time.
        barrier = slot_time(start, count - 1) - (BURST - 1) * SLOT_NS + 2600
        for entry in new:
            entry["copies"] = [c for c in entry["copies"] if final or c["t"] < barrier - 300]
        packets += [entry for entry in new if entry["copies"]]
        start = barrier
    joined = [entry for entry in packets if entry["msgs"] and
              any(c["line"] != "R" for c in entry["copies"])]
    return packets + feed1_packets(joined)


def outcome(result, scale, shift=(0.0, 0.0, 0.0)):
    """Feed 0's streams, records and counters with both timeouts scaled and each port's frames moved."""
    import atk_config
    import atk_model
    import atk_pcap_gen

    spec = dict(result["config"])
    feed = dict(spec["feeds"][0])
    feed["reorder_to_ns"] = int(feed["reorder_to_ns"] * scale)
    feed["recover_to_ns"] = int(feed["recover_to_ns"] * scale)
    spec["feeds"] = dict(spec["feeds"])
    spec["feeds"][0] = feed
    cfg = atk_config.Config(result["build"], spec)
    frames = []
    base = atk_config.ns_to_q16(1000000)
    for entry in result["packets"]:
        for item in entry["copies"]:
            raw, _, port = atk_pcap_gen.build_frame(cfg, entry, item)
            at = item["t"] + (shift[port] if port < len(shift) else 0.0)
            frames.append(dict(port=port, sof=base + atk_config.ns_to_q16(at), raw=raw,
                               order=item["t"]))
    frames.sort(key=lambda f: f["order"])
    atk_model.schedule(cfg, frames)
    model = atk_model.Model(cfg).run(frames)
    streams = [(p["first"], p["count"], p["gap"], p["payload"][10:18]) for p in model.streams[0]]
    counters = sorted((k, v) for k, v in model.counters.items() if k[:2] == ("feed", 0))
    records = [(r["kind"], r["seq_first"], r.get("seq_last"), r["flags"])
               for ring in (2, 3) for r in model.rings[ring] if r["feed"] == 0]
    return repr((streams, counters, records))


# Releases go one a cycle and the pipelines differ from the model by a few cycles, so a draw
# must give the same results with each port 25 ns early or late and both timeouts 3% off.
VARIANTS = ((0.97, (0.0, 0.0, 0.0)), (1.03, (0.0, 0.0, 0.0)), (1.0, (25.0, 0.0, 0.0)),
            (1.0, (-25.0, 0.0, 0.0)), (1.0, (0.0, 25.0, 0.0)), (1.0, (0.0, -25.0, 0.0)),
            (1.0, (0.0, 0.0, 25.0)), (1.0, (0.0, 0.0, -25.0)))


def build_random(name, seed, skew=B_SKEW_NS, window=WINDOW):
    """Draw until the model's results stay the same under every variant."""
    for attempt in range(20):
        packets = draw(seed * 100 + attempt, skew)
        result = scenario(name, seed, packets, window=window, reorder_ns=REORDER_NS,
                          recover_ns=RECOVER_NS, max_cycles=3000000)
        config = result["config"]
        config["groups"].append({"port": 3, "ip": "239.2.1.1", "udp": 30002, "feed": 1,
                                 "line": "A"})
        config["feeds"][1] = {"lines": ["A"], "port_a": 3}
        config["templates"].append({"feed": 1, "type": 0x41, "domain": 0, "slot": 1,
                                    "fields": [[1, 8]]})
        config["domains"][0] = {"members": 3, "window_ns": 4000, "seed": 11}
        config["pairmap"] = [{"domain": 0, "slot": 1, "hist": 0}]
        config["rings"][0] = {"size_log2": 12}
        result["stimulus_needs"] = {"feed": 0, "truncated": 1, "heartbeats": 1, "recovery": 1,
                                    "reordered": 1, "sessions": 2, "held": 1, "gaps": 1, "lost": 1}
        result["same_cycle_messages"] = {"feed": 0, "min_numbers": 1}
        # A draw must truncate a copy and send one of A and B together at least once.
        copies = [item for entry in packets if entry.get("feed", 0) == 0 for item in entry["copies"]]
        together = any(len({item["t"] for item in entry["copies"] if item["line"] in "AB"}) == 1
                       and len(entry["copies"]) > 1 for entry in packets if entry.get("feed", 0) == 0)
        if not any("truncate" in item for item in copies) or not together:
            continue
        nominal = outcome(result, 1.0)
        if all(outcome(result, scale, shift) == nominal for scale, shift in VARIANTS):
            result["draw"] = attempt
            return result
    raise RuntimeError("no draw of seed %d keeps clear of timing races" % seed)
