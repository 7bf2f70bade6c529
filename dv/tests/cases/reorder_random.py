"""Shared builder: random feed protocol on feed 0 (A, B and recovery) and its joined copy on feed 1."""

import os
import random
import sys

from reorder_feed import copy, heartbeat, packet, scenario

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))

SLOT_NS = 700.0
REORDER_NS = 3000
RECOVER_NS = 3000
FEED1_DELAY_NS = 1500.0
SESSIONS = (("RANDOM-S1", 1000, 90), ("RANDOM-S2", 1, 40))


def session_packets(rng, session, first_seq, count, start_ns, final):
    """Packets of one session; the last ones of a session that is not final leave holes open."""
    packets = []
    seq = first_seq
    for index in range(count):
        msgs = rng.randint(1, 6)
        base = start_ns + index * SLOT_NS
        tail = not final and index >= count - 4
        lost_a = rng.random() < (0.5 if tail else 0.25)
        lost_b = rng.random() < (0.5 if tail else 0.25) or (tail and index == count - 3)
        if tail and index == count - 3:
            lost_a = True
        if tail and index == count - 1:
            lost_a = False
        copies = []
        for line, skew, lost in (("A", 0.0, lost_a), ("B", 250.0 + rng.random() * 200, lost_b)):
            if lost:
                continue
            delay = SLOT_NS * rng.choice((1, 2)) if rng.random() < 0.1 else 0.0
            keep = rng.randint(1, msgs - 1) if msgs > 1 and rng.random() < 0.06 else None
            copies.append(copy(line, base + skew + delay + rng.random() * 40, keep=keep))
        if not tail:
            draw = rng.random()
            if lost_a and lost_b and draw < 0.4:
                copies.append(copy("R", base + 2500 + rng.random() * 600))
            elif lost_a and lost_b and draw < 0.6:
                copies.append(copy("R", base + 5000 + rng.random() * 600))
            elif lost_a and lost_b and draw < 0.75:
                copies.append(copy("R", base + 11000 + rng.random() * 600))
            elif rng.random() < 0.04:
                copies.append(copy("R", base + 2000 + rng.random() * 600))
        if copies:
            packets.append(dict(packet(seq, msgs, copies, session=session), nominal=base))
        seq += msgs
        if rng.random() < 0.08:
            at = base + SLOT_NS / 2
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


def draw(seed):
    rng = random.Random(seed)
    packets = []
    start = 0.0
    for number, (session, first_seq, count) in enumerate(SESSIONS):
        final = number == len(SESSIONS) - 1
        new, _ = session_packets(rng, session, first_seq, count, start, final)
        # Copies of a session that is left stay ahead of the next session's first frame.
        barrier = start + count * SLOT_NS + 1500
        for entry in new:
            entry["copies"] = [c for c in entry["copies"] if final or c["t"] < barrier - 300]
        packets += [entry for entry in new if entry["copies"]]
        start = barrier
    joined = [entry for entry in packets if entry["msgs"] and
              any(c["line"] != "R" for c in entry["copies"])]
    return packets + feed1_packets(joined)


def outcome(result, scale):
    """Model results with both timeouts scaled, to find draws that sit close to a timeout."""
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
            frames.append(dict(port=port, sof=base + atk_config.ns_to_q16(item["t"]), raw=raw,
                               order=item["t"]))
    frames.sort(key=lambda f: f["order"])
    atk_model.schedule(cfg, frames)
    model = atk_model.Model(cfg).run(frames)
    return repr((sorted(model.counters.items()), model.rings, model.streams))


def build_random(name, seed):
    """Draw until the model's results stay the same with both timeouts 3% shorter and longer."""
    for attempt in range(20):
        packets = draw(seed * 100 + attempt)
        result = scenario(name, seed, packets, window=8, reorder_ns=REORDER_NS,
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
        if outcome(result, 0.97) == outcome(result, 1.03):
            result["draw"] = attempt
            return result
    raise RuntimeError("no draw of seed %d keeps clear of the timeouts" % seed)
