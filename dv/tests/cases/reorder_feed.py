"""Shared builder: feed 0 on lines A, B and recovery, one message key per sequence number."""

HEADER_BYTES = 14 + 20 + 8 + 20
LENGTH = 20
LINE_PORTS = {"A": 0, "B": 1, "R": 2}
LINE_IPS = {"A": "239.1.1.1", "B": "239.1.2.1", "R": "239.1.3.1"}
CLOCK_NS = 2.6042  # one cycle of 384 MHz


def at(cycle):
    """Time in ns of a cycle of the core clock, counted from the first frame."""
    return cycle * CLOCK_NS


def lengths_of(length, count):
    return list(length) if isinstance(length, (list, tuple)) else [length] * count


def copy(line, t, keep=None, length=LENGTH):
    """One copy of a packet; keep cuts the frame inside the length field of that message."""
    entry = {"line": line, "t": float(t)}
    if keep is not None:
        entry["truncate"] = HEADER_BYTES + sum(size + 2 for size in lengths_of(length, keep)[:keep]) + 1
    return entry


def packet(seq, count, copies, session="SESSION-01", feed=0, length=LENGTH):
    """Length is one message length or a list of them; copies of one number carry one key."""
    tag = sum(session.encode()) & 0xFFFF
    msgs = [{"key": "%04x%04x%08x" % (tag, feed, (seq + index) & 0xFFFFFFFF), "len": size}
            for index, size in enumerate(lengths_of(length, count))]
    return {"feed": feed, "session": session, "seq": seq, "msgs": msgs, "copies": copies}


def heartbeat(seq, copies, session="SESSION-01", feed=0):
    return {"feed": feed, "session": session, "seq": seq, "count": 0, "msgs": [],
            "copies": copies}


def feed_entry(window, reorder_ns, recover_ns, **extra):
    entry = {"lines": ["A", "B", "R"], "port_a": 0, "port_b": 1, "port_r": 2,
             "window": window, "reorder_to_ns": reorder_ns, "recover_to_ns": recover_ns}
    entry.update(extra)
    return entry


def scenario(name, seed, packets, window=8, reorder_ns=20000, recover_ns=20000, feed=None,
             build="large", **extra):
    groups = [{"port": LINE_PORTS[line], "ip": LINE_IPS[line], "udp": 30001, "feed": 0,
               "line": line} for line in "ABR"]
    result = {
        "name": name,
        "build": build,
        "seed": seed,
        "reorder_counters": True,
        "config": {
            "groups": groups,
            "feeds": {0: feed or feed_entry(window, reorder_ns, recover_ns)},
            "templates": [{"feed": 0, "type": 0x41, "domain": 0, "slot": 0,
                           "fields": [[1, 8]]}],
            "domains": {0: {"members": 3, "window_ns": 2000, "seed": 11}},
            "rings": {2: {"size_log2": 8}, 3: {"size_log2": 8}},
        },
        "packets": packets,
    }
    result.update(extra)
    return result
