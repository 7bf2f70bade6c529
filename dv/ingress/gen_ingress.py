#!/usr/bin/env python3
import argparse
import os
import random
import re


# FEED TABLE ENTRY WIDTH
def defs_value(name):
    path = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "atk_defs.vh")
    with open(path) as handle:
        for line in handle:
            match = re.match(r"`define\s+" + name + r"\s+(\d+)\b", line.strip())
            if match:
                return int(match.group(1))
    raise SystemExit(f"{name} not found in {path}")


FEED_ENTRY_W = defs_value("ATK_FT_W")


# EVENT AND RECORD LAYOUT
EV_PKT, EV_MSG, EV_END, EV_REFUSED = 0, 1, 2, 3
VD_DELIVER, VD_DUP, VD_HELD = 0, 1, 2
LINE_A, LINE_B, LINE_R = 0, 1, 2
RK_REFUSED = 6

BUILDS = {
    "large": dict(data_w=128, feeds=32, banks=8, buckets=2048, domains=64, templates=64),
    "small": dict(data_w=64, feeds=8, banks=4, buckets=512, domains=16, templates=16),
}

PORT = 1
OTHER_PORT = 2
BYTE_TIME_25G = 20972  # 0.32 ns in Q8.16


def crc_bits(state, data, poly, width):
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((state & top) != 0) ^ ((byte >> bit) & 1)
            state = (state << 1) & mask
            if feedback:
                state ^= poly
    return state


def crc64(seed, data):
    return crc_bits(seed, data, 0x42F0E1EBA9EA3693, 64)


def crc32c(seed, data):
    return crc_bits(seed & 0xFFFFFFFF, data, 0x1EDC6F41, 32)


def pack_event(kind, feed, line, heartbeat=0, trunc=0, cell=0, tq=0, index=0, count=0, seq=0, session=0):
    return (kind | feed << 2 | line << 7 | heartbeat << 9 | trunc << 10 | cell << 11 | tq << 21 |
            index << 61 | count << 77 | seq << 93 | session << 157)


# CONFIGURATION
class Config:

    def __init__(self, build, rng, byte_time=BYTE_TIME_25G):
        self.b = build
        self.rng = rng
        self.byte_time = byte_time
        self.port_enable = 1
        self.groups = []  # (valid, port, line, feed, udp, ip)
        self.feeds = {}  # feed -> (enable, line_en, port_a, port_b, port_r)
        self.templates = []  # dicts
        self.seeds = [rng.getrandbits(64) for _ in range(build["domains"])]

    def group_bits(self):
        value = 0
        for i in range(64):
            if i < len(self.groups):
                valid, port, line, feed, udp, ip = self.groups[i]
                entry = valid | port << 1 | line << 4 | feed << 6 | udp << 11 | ip << 27
            else:
                entry = 0
            value |= entry << (i * 59)
        return value, 64 * 59

    def feed_bits(self):
        value = 0
        for f in range(self.b["feeds"]):
            enable, line_en, pa, pb, pr = self.feeds.get(f, (0, 0, 0, 0, 0))
            entry = enable | line_en << 1 | pa << 4 | pb << 7 | pr << 10
            value |= entry << (f * FEED_ENTRY_W)
        return value, self.b["feeds"] * FEED_ENTRY_W

    def template_bits(self):
        value = 0
        for i, t in enumerate(self.templates[:self.b["templates"]]):
            entry = (t["valid"] | t["feed"] << 1 | t["type"] << 6 | t["domain"] << 14 | t["slot"] << 20)
            for f, (off, length) in enumerate(t["fields"]):
                entry |= off << (22 + 14 * f) | length << (30 + 14 * f)
            value |= entry << (i * 78)
        return value, self.b["templates"] * 78

    def domain_bits(self):
        value = 0
        for d in range(self.b["domains"]):
            entry = 1 | self.seeds[d] << 73
            value |= entry << (d * 137)
        return value, self.b["domains"] * 137

    def port_bits(self):
        return self.port_enable | self.byte_time << 1, 25

    def lookup_group(self, port, ip, udp):
        for valid, gport, line, feed, gudp, gip in self.groups:
            if valid and gport == port and gip == ip and gudp == udp and line != 3 and feed < self.b["feeds"]:
                return feed, line
        return None

    def lookup_template(self, feed, mtype):
        for t in self.templates[:self.b["templates"]]:
            if t["valid"] and t["feed"] == feed and t["type"] == mtype:
                return t
        return None


def standard_config(build, rng, byte_time=BYTE_TIME_25G):
    cfg = Config(build, rng, byte_time)
    nf = build["feeds"]
    # feed 0: A on this port, B elsewhere; feed 1: B here; feed 2: recovery here
    cfg.feeds[0] = (1, 0b111, PORT, OTHER_PORT, 3)
    cfg.feeds[1] = (1, 0b111, OTHER_PORT, PORT, 3)
    cfg.feeds[2] = (1, 0b111, 3, OTHER_PORT, PORT)
    cfg.feeds[3] = (0, 0b111, PORT, PORT, PORT)  # feed disabled
    cfg.feeds[4] = (1, 0b110, PORT, PORT, PORT)  # line A disabled
    cfg.feeds[nf - 1] = (1, 0b111, PORT, PORT, PORT)
    cfg.groups = [
        (1, PORT, LINE_A, 0, 30001, 0xEF010101),
        (1, PORT, LINE_B, 1, 30002, 0xEF010102),
        (1, PORT, LINE_R, 2, 30003, 0xEF010103),
        (1, PORT, LINE_A, 3, 30004, 0xEF010104),
        (1, PORT, LINE_A, 4, 30005, 0xEF010105),
        (1, PORT, LINE_B, 0, 30006, 0xEF010106),  # misrouted: feed 0 B is on another port
        (1, OTHER_PORT, LINE_A, 0, 30007, 0xEF010107),  # other port only
        (1, PORT, LINE_A, 1, 30001, 0xEF010101),  # shadowed by entry 0
        (0, PORT, LINE_A, 5, 30008, 0xEF010108),  # not valid
        (1, PORT, 3, 5, 30009, 0xEF010109),  # line 3 never matches
        (1, PORT, LINE_B, nf - 1, 30010, 0xEF01010A),
        (1, PORT, LINE_A, nf - 1, 30011, 0xEF01010B),
    ]
    nd = build["domains"]
    cfg.templates = [
        dict(valid=1, feed=0, type=0x41, domain=1, slot=0, fields=[(1, 8), (9, 4), (0, 0), (0, 0)]),
        dict(valid=1, feed=1, type=0x41, domain=1, slot=1, fields=[(1, 8), (9, 4), (0, 0), (0, 0)]),
        dict(valid=1, feed=0, type=0x42, domain=2 % nd, slot=0,
             fields=[(3, 6), (0, 0), (20, 16), (200, 10)]),
        dict(valid=1, feed=1, type=0x42, domain=2 % nd, slot=2,
             fields=[(3, 6), (0, 0), (20, 16), (200, 10)]),
        dict(valid=0, feed=0, type=0x43, domain=3 % nd, slot=0, fields=[(1, 4), (0, 0), (0, 0), (0, 0)]),
        dict(valid=1, feed=0, type=0x43, domain=(nd - 1), slot=3,
             fields=[(0, 32), (0, 0), (0, 0), (0, 0)]),
        dict(valid=1, feed=0, type=0x43, domain=0, slot=0, fields=[(1, 1), (0, 0), (0, 0), (0, 0)]),
        dict(valid=1, feed=2, type=0x41, domain=1, slot=2, fields=[(1, 8), (9, 4), (0, 0), (0, 0)]),
        dict(valid=1, feed=nf - 1, type=0x44, domain=1, slot=3,
             fields=[(255, 1), (250, 5), (1, 20), (100, 6)]),
        dict(valid=1, feed=0, type=0x45, domain=0, slot=1, fields=[(0, 0), (0, 0), (0, 0), (2, 3)]),
        dict(valid=1, feed=0, type=0x46, domain=3 % nd, slot=2, fields=[(1, 6), (0, 0), (0, 0), (0, 0)]),
    ]
    return cfg


# FRAME BUILDER
def ip_checksum(header):
    total = 0
    for i in range(0, len(header), 2):
        total += header[i] << 8 | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def build_frame(dst_ip, dst_port, session, seq, bodies, count=None, vlans=(), ethertype=0x0800,
                ihl=5, version=4, proto=17, frag=0, bad_checksum=False, udp_len_delta=0,
                ip_len_delta=0, padding=0, payload_extra=b"", raw_messages=None):
    msgs = b""
    if raw_messages is not None:
        msgs = raw_messages
    else:
        for body in bodies:
            msgs += len(body).to_bytes(2, "big") + body
    if count is None:
        count = len(bodies)
    payload = session.to_bytes(10, "big") + seq.to_bytes(8, "big") + count.to_bytes(2, "big") + msgs
    payload += payload_extra
    udp_len = 8 + len(payload) + udp_len_delta
    true_udp_len = 8 + len(payload)
    udp = (40000).to_bytes(2, "big") + dst_port.to_bytes(2, "big") + (udp_len & 0xFFFF).to_bytes(2, "big") + b"\0\0"
    options = bytes((0x01 if i % 4 else 0x94) for i in range(4 * max(ihl, 5) - 20))
    ip_len = 4 * max(ihl, 5) + true_udp_len + ip_len_delta
    ip = bytes([version << 4 | (ihl & 0xF), 0]) + (ip_len & 0xFFFF).to_bytes(2, "big")
    ip += b"\x12\x34" + frag.to_bytes(2, "big") + bytes([64, proto]) + b"\0\0"
    ip += (0x0A000001).to_bytes(4, "big") + dst_ip.to_bytes(4, "big") + options
    checksum = ip_checksum(ip)
    if bad_checksum:
        checksum ^= 0x0100
    ip = ip[:10] + checksum.to_bytes(2, "big") + ip[12:]
    eth = bytes([0x01, 0x00, 0x5E, 0x01, 0x01, 0x01, 0x02, 0x11, 0x22, 0x33, 0x44, 0x55])
    for tpid in vlans:
        eth += tpid.to_bytes(2, "big") + (0x0064).to_bytes(2, "big")
    eth += ethertype.to_bytes(2, "big")
    return eth + ip + udp + payload + bytes(padding)


def random_body(rng, length, mtype=None):
    body = bytearray(rng.getrandbits(8) for _ in range(length))
    if length and mtype is not None:
        body[0] = mtype
    return bytes(body)


# REFERENCE MODEL
class Model:

    def __init__(self, cfg, rng, refuse_every=0):
        self.cfg = cfg
        self.rng = rng
        self.refuse_every = refuse_every
        self.events = []
        self.adm = []
        self.admr = []
        self.payload = []
        self.jops = []
        self.verdicts = []
        self.records = []
        self.counts = [0] * 12
        self.requests = 0
        self.beats = []  # (gap, last, keep, user, data)
        self.msg_count = 0

    def count(self, name):
        names = ["frames", "packets", "messages", "heartbeats", "ignored", "malformed", "group_miss",
                 "misrouted", "truncated", "refused", "no_template", "joined"]
        self.counts[names.index(name)] += 1

    def add_frame(self, frame, sof, gap=0, beat_gaps=None):
        nbytes = self.cfg.b["data_w"] // 8
        first_beat = len(self.beats)
        for start in range(0, len(frame), nbytes):
            chunk = frame[start:start + nbytes]
            last = start + nbytes >= len(frame)
            keep = (1 << len(chunk)) - 1
            data = int.from_bytes(chunk[::-1], "big")
            if beat_gaps is not None:
                beat_gap = beat_gaps[start // nbytes]
            else:
                beat_gap = gap if start == 0 else 0
            self.beats.append((beat_gap, int(last), keep, sof, data))
        self.parse(frame, sof, first_beat)

    def verdict_for(self, seq, index):
        # 4 stands for no verdict at all, as from a disabled line
        if (seq + index) % 11 == 10:
            return 4
        return [VD_DELIVER, VD_DELIVER, VD_DELIVER, VD_DUP, VD_HELD][(seq + index) % 5]

    def parse(self, frame, sof, first_beat):
        cfg = self.cfg
        nbytes = cfg.b["data_w"] // 8
        n = len(frame)
        self.count("frames")

        def byte(i):
            return frame[i] if i < n else None

        def word(i):
            return frame[i] << 8 | frame[i + 1]

        if not cfg.port_enable:
            self.count("ignored")
            return
        if n < 14:
            self.count("malformed")
            return
        outer = word(12)
        l2 = 14
        etype = outer
        if outer in (0x8100, 0x88A8):
            if n < 18:
                self.count("malformed")
                return
            l2 = 18
            etype = word(16)
            if etype == 0x8100:
                if n < 22:
                    self.count("malformed")
                    return
                l2 = 22
                etype = word(20)
        if etype != 0x0800:
            self.count("ignored")
            return
        # header order: version and IHL, checksum, fragment, protocol, lengths
        if n < l2 + 20 or (frame[l2] >> 4) != 4 or (frame[l2] & 0xF) < 5:
            self.count("malformed")
            return
        ihl = frame[l2] & 0xF
        udp = l2 + 4 * ihl
        if n < udp or ip_checksum(frame[l2:udp]) != 0 or word(l2 + 6) & 0x3FFF:
            self.count("malformed")
            return
        if frame[l2 + 9] != 17:
            self.count("ignored")
            return
        if n < udp + 28:
            self.count("malformed")
            return
        ip_len = word(l2 + 2)
        udp_len = word(udp + 4)
        count = word(udp + 26)
        bad = (ip_len != 4 * ihl + udp_len or udp_len < 28 or l2 + ip_len > 0xFFFF or
               (count == 0 and udp_len != 28))
        if bad:
            self.count("malformed")
            return
        dst_ip = int.from_bytes(frame[l2 + 16:l2 + 20], "big")
        dst_port = word(udp + 2)
        hit = cfg.lookup_group(PORT, dst_ip, dst_port)
        if hit is None:
            self.count("group_miss")
            return
        feed, line = hit
        enable, line_en, pa, pb, pr = cfg.feeds.get(feed, (0, 0, 0, 0, 0))
        if [pa, pb, pr][line] != PORT:
            self.count("misrouted")
            return
        if not enable or not (line_en >> line) & 1:
            self.count("ignored")
            return
        p = udp + 8
        session = int.from_bytes(frame[p:p + 10], "big")
        seq = int.from_bytes(frame[p + 10:p + 18], "big")
        tq_pkt = (sof >> 14) & ((1 << 40) - 1)
        if count == 0:
            self.count("heartbeats")
            self.events.append(pack_event(EV_PKT, feed, line, heartbeat=1, tq=tq_pkt, seq=seq, session=session))
            return
        # admission
        k = self.requests
        self.requests += 1
        self.adm.append(udp_len - 8 << 7 | line << 5 | feed)
        ok = not (self.refuse_every and k % self.refuse_every == self.refuse_every - 1)
        quota = int(not ok and (k // self.refuse_every) % 2 == 0) if self.refuse_every else 0
        cell = (k * 37) % 1024
        self.admr.append(quota << 11 | int(ok) << 10 | cell)
        self.count("packets")
        if not ok:
            self.count("refused")
            rec = RK_REFUSED | quota << 8 | feed << 16 | line << 24 | PORT << 48 | seq << 64 | count << 128
            rec |= tq_pkt << 192
            self.records.append(rec)
            # a quota refusal also reaches the sequencers
            if quota:
                self.events.append(pack_event(EV_REFUSED, feed, line, tq=tq_pkt, count=count, seq=seq,
                                              session=session))
            return
        self.events.append(pack_event(EV_PKT, feed, line, cell=cell, tq=tq_pkt, count=count, seq=seq,
                                      session=session))
        pend = l2 + ip_len
        # payload realigned to byte 0
        pl = frame[p:min(pend, n)]
        for start in range(0, len(pl), nbytes):
            chunk = pl[start:start + nbytes]
            last = start + nbytes >= len(pl)
            self.payload.append(int(last) << (nbytes + nbytes * 8) | ((1 << len(chunk)) - 1) << (nbytes * 8) |
                                int.from_bytes(chunk[::-1], "big"))
        # message walk
        ptr = p + 20
        index = 0
        trunc = 0
        while True:
            if index == count:
                trunc = int(ptr != pend)
                break
            if ptr + 2 > pend or ptr + 2 > n:
                trunc = 1
                break
            length = word(ptr)
            end = ptr + 2 + length
            if end > pend or end > n:
                trunc = 1
                break
            tq = ((sof + ptr * cfg.byte_time) >> 14) & ((1 << 40) - 1)
            self.events.append(pack_event(EV_MSG, feed, line, tq=tq, index=index))
            self.count("messages")
            verdict = self.verdict_for(seq, index)
            self.verdicts.append(verdict)
            key = self.key(feed, frame[ptr + 2:end])
            if key is None:
                self.count("no_template")
            elif line != LINE_R and verdict in (VD_DELIVER, VD_HELD):
                fp, domain, slot, bank, b0, b1 = key
                jop = (fp | domain << 48 | slot << 54 | tq << 56 | feed << 96 | b0 << 101 | b1 << 112 |
                       bank << 123)
                self.jops.append((first_beat + (end - 1) // nbytes, jop))
                self.count("joined")
            ptr = end
            index += 1
        if trunc:
            self.count("truncated")
            self.count("malformed")
        self.events.append(pack_event(EV_END, feed, line, trunc=trunc, index=index))

    def key(self, feed, body):
        if not body:
            return None
        t = self.cfg.lookup_template(feed, body[0])
        if t is None:
            return None
        key = b""
        for off, length in t["fields"]:
            if length == 0:
                continue
            if off + length > len(body):
                return None
            key += body[off:off + length]
        key = (key + bytes(32))[:32]
        domain = t["domain"]
        seed = self.cfg.seeds[domain]
        data = key + bytes([domain])
        h64 = crc64(seed, data)
        h32 = crc32c(seed, data)
        b = self.cfg.b
        return (h64 & ((1 << 48) - 1), domain, t["slot"], (h64 >> 48) & 7 & (b["banks"] - 1),
                (h64 >> 51) & 0x7FF & (b["buckets"] - 1), h32 & 0x7FF & (b["buckets"] - 1))


# SCENARIOS
FEED_DEST = {
    (0, LINE_A): (0xEF010101, 30001),
    (1, LINE_B): (0xEF010102, 30002),
    (2, LINE_R): (0xEF010103, 30003),
}


def keyed_bodies(rng, feed, sizes):
    bodies = []
    for size in sizes:
        mtype = rng.choice([0x41, 0x42, 0x43, 0x44, 0x45, 0x50]) if size else None
        bodies.append(random_body(rng, size, mtype))
    return bodies


class Clock:

    def __init__(self, start):
        self.ts = start

    def next(self, step_ns):
        self.ts = (self.ts + int(step_ns * 65536)) % (1 << 64)
        return self.ts


def directed(model, rng, clock):
    ip0, port0 = FEED_DEST[(0, LINE_A)]
    ip1, port1 = FEED_DEST[(1, LINE_B)]
    ip2, port2 = FEED_DEST[(2, LINE_R)]
    nf = model.cfg.b["feeds"]
    seq = 1000
    session = 0x0102030405060708090A

    def add(frame, gap=3):
        model.add_frame(frame, clock.next(400.0), gap)

    def msgs(sizes, feed=0):
        return keyed_bodies(rng, feed, sizes)

    # plain packets and VLAN variants
    add(build_frame(ip0, port0, session, seq, msgs([24, 24, 24])))
    add(build_frame(ip0, port0, session, seq + 3, msgs([10, 0, 30]), vlans=(0x8100,)))
    add(build_frame(ip1, port1, session, seq + 6, msgs([24, 7]), vlans=(0x88A8, 0x8100)))
    add(build_frame(ip1, port1, session, seq + 8, msgs([24]), vlans=(0x8100, 0x8100)))
    add(build_frame(ip0, port0, session, seq, msgs([24]), vlans=(0x8100, 0x8100, 0x8100)))  # ignored
    add(build_frame(ip0, port0, session, seq, msgs([24]), vlans=(0x88A8, 0x88A8)))  # ignored
    # IP options
    for ihl in (6, 10, 15):
        add(build_frame(ip0, port0, session, seq + ihl, msgs([20, 3, 40]), ihl=ihl))
    add(build_frame(ip0, port0, session, seq, msgs([20]), ihl=15, vlans=(0x88A8, 0x8100)))
    # padding past the IP length
    add(build_frame(ip0, port0, session, seq + 20, msgs([5]), padding=30))
    add(build_frame(ip1, port1, session, seq + 21, msgs([2, 2]), padding=1))
    # heartbeats and recovery line
    add(build_frame(ip0, port0, session, seq + 22, []))
    add(build_frame(ip2, port2, session, seq + 30, msgs([24, 24], feed=2)))
    add(build_frame(ip2, port2, session, seq + 32, []))
    # truncation: early tlast in a body, in a length field, overrun, count disagreement
    full = build_frame(ip0, port0, session, seq + 40, msgs([24, 24, 24]))
    add(full[:len(full) - 30])
    add(full[:14 + 20 + 8 + 20 + 26 + 1])
    add(full[:14 + 20 + 8 + 20 + 26])
    over = (5).to_bytes(2, "big") + random_body(rng, 5, 0x41) + (40).to_bytes(2, "big") + bytes(10)
    add(build_frame(ip0, port0, session, seq + 50, [], count=2, raw_messages=over))
    add(build_frame(ip0, port0, session, seq + 52, msgs([8, 8]), count=3))
    add(build_frame(ip0, port0, session, seq + 55, msgs([8, 8, 8]), count=2))
    add(build_frame(ip0, port0, session, seq + 57, [], count=1, raw_messages=b"\x00"))
    add(build_frame(ip0, port0, session, seq + 58, [], count=4, raw_messages=b""))
    # malformed
    add(build_frame(ip0, port0, session, seq, msgs([8]), bad_checksum=True))
    add(build_frame(ip0, port0, session, seq, msgs([8]), frag=0x2000))
    add(build_frame(ip0, port0, session, seq, msgs([8]), frag=0x0010))
    add(build_frame(ip0, port0, session, seq + 60, msgs([8]), frag=0x4000))  # DF only is fine
    add(build_frame(ip0, port0, session, seq, msgs([8]), version=6))
    add(build_frame(ip0, port0, session, seq, msgs([8]), ihl=4))
    add(build_frame(ip0, port0, session, seq, msgs([8]), udp_len_delta=-2))
    add(build_frame(ip0, port0, session, seq, msgs([8]), ip_len_delta=4))
    add(build_frame(ip0, port0, session, seq, [], count=0, payload_extra=b"\x00\x01\x02"))
    add(build_frame(ip0, port0, session, seq, [], count=1, raw_messages=b"", udp_len_delta=-1,
                    ip_len_delta=-1))
    add(bytes(20))
    add(bytes(1))
    add(full[:14 + 20 + 8 + 19])
    add(full[:14 + 10])
    # ignored and unrouted
    add(build_frame(ip0, port0, session, seq, msgs([8]), ethertype=0x0806))
    add(build_frame(ip0, port0, session, seq, msgs([8]), proto=6))
    add(build_frame(ip0, port0, session, seq, [], proto=6)[:54] + bytes(6))  # short TCP frame
    add(build_frame(ip0, port0, session, seq, msgs([8]), proto=6, bad_checksum=True))
    add(build_frame(ip0, port0, session, seq, [], proto=6, ihl=12)[:14 + 40])  # options cut short
    add(build_frame(ip0, 12345, session, seq, msgs([8])))
    add(build_frame(0xEF010107, 30007, session, seq, msgs([8])))  # group entry of another port
    add(build_frame(0xEF010106, 30006, session, seq, msgs([8])))  # misrouted
    add(build_frame(0xEF010104, 30004, session, seq, msgs([8])))  # feed disabled
    add(build_frame(0xEF010105, 30005, session, seq, msgs([8])))  # line disabled
    add(build_frame(0xEF010108, 30008, session, seq, msgs([8])))  # entry not valid
    add(build_frame(0xEF010109, 30009, session, seq, msgs([8])))  # line 3 entry
    # key corner cases: long bodies, far offsets, short bodies, zero length
    long_bodies = [random_body(rng, 300, 0x44), random_body(rng, 255, 0x44), random_body(rng, 256, 0x44),
                   random_body(rng, 20, 0x44), b"", random_body(rng, 1, 0x43), random_body(rng, 1, 0x44)]
    add(build_frame(0xEF01010A, 30010, session, seq + 70, long_bodies))
    add(build_frame(ip0, port0, session, seq + 80,
                    [random_body(rng, 32, 0x43), random_body(rng, 31, 0x43), random_body(rng, 5, 0x45),
                     random_body(rng, 4, 0x45), random_body(rng, 40, 0x42), random_body(rng, 210, 0x42)]))
    # every alignment of a length field against the beat
    for shift in range(16):
        add(build_frame(ip0, port0, session, seq + 100 + shift, msgs([shift + 1, 13, shift, 2])))
    # big packets
    add(build_frame(ip0, port0, session, seq + 200, msgs([24] * 53)))
    add(build_frame(ip1, port1, session, seq + 300, msgs([7] * 150), vlans=(0x8100,)))
    # the same packet on A with one tag and on B with none, back to back
    shared = [random_body(rng, size, 0x44) for size in (260, 24, 9, 300)]
    model.add_frame(build_frame(0xEF01010B, 30011, session, seq + 500, shared, vlans=(0x8100,)),
                    clock.next(500.0), 2)
    model.add_frame(build_frame(0xEF01010A, 30010, session, seq + 500, shared), clock.next(3.0), 0)
    # back-to-back without gaps
    for i in range(6):
        model.add_frame(build_frame(ip0, port0, session, seq + 400 + i, msgs([24])), clock.next(36.0), 0)


def random_frames(model, rng, clock, frames):
    session = rng.getrandbits(80)
    seqs = {0: 5000, 1: 9000, 2: 5000}
    for _ in range(frames):
        roll = rng.random()
        feed, line = rng.choice([(0, LINE_A), (1, LINE_B), (2, LINE_R)])
        ip, port = FEED_DEST[(feed, line)]
        count = rng.choice([0, 1, 2, 3, 5, 8, 20])
        sizes = [rng.choice([0, 1, 2, 5, 7, 9, 16, 24, 33, 60, 120]) for _ in range(count)]
        bodies = keyed_bodies(rng, feed, sizes)
        kwargs = {}
        if rng.random() < 0.3:
            kwargs["vlans"] = rng.choice([(0x8100,), (0x88A8, 0x8100), (0x8100, 0x8100)])
        if rng.random() < 0.2:
            kwargs["ihl"] = rng.randint(5, 15)
        if rng.random() < 0.2:
            kwargs["padding"] = rng.randint(1, 40)
        frame = build_frame(ip, port, session, seqs[feed], bodies, **kwargs)
        seqs[feed] += count
        if roll < 0.08:
            frame = frame[:rng.randint(1, len(frame))]
        elif roll < 0.12:
            frame = bytearray(frame)
            frame[rng.randrange(len(frame))] ^= 1 << rng.randrange(8)
            frame = bytes(frame)
        model.add_frame(frame, clock.next(rng.uniform(10.0, 2000.0)), rng.choice([0, 0, 0, 1, 2, 5, 20]))


def rate_frames(model, rng, clock, frames, body, per_frame, byte_time_ns, cycle_ns):
    ip, port = FEED_DEST[(0, LINE_A)]
    session = rng.getrandbits(80)
    seq = rng.getrandbits(63)
    nbytes = model.cfg.b["data_w"] // 8
    beat_cycles = nbytes * byte_time_ns / cycle_ns
    time_cycles = 0.0
    next_free = 0
    mtype = 0x46 if body < 8 else 0x41
    for _ in range(frames):
        bodies = [random_body(rng, body, mtype) for _ in range(per_frame)]
        frame = build_frame(ip, port, session, seq, bodies)
        seq += per_frame
        beats = (len(frame) + nbytes - 1) // nbytes
        # beats leave the MAC at line rate; the wire adds FCS, preamble and gap
        gaps = []
        for i in range(beats):
            at = int(time_cycles + i * beat_cycles + 0.999999)
            gaps.append(max(0, at - next_free))
            next_free = max(at, next_free) + 1
        wire_cycles = (len(frame) + 4 + 20) * byte_time_ns / cycle_ns
        model.add_frame(frame, clock.next(wire_cycles * cycle_ns), beat_gaps=gaps)
        time_cycles += wire_cycles


def small_frames(model, rng, clock, frames, byte_time_ns, cycle_ns):
    # minimum-size frames at line rate: heartbeats, ignored and malformed frames, one-message packets
    ip, port = FEED_DEST[(0, LINE_A)]
    session = rng.getrandbits(80)
    seq = rng.getrandbits(62)
    nbytes = model.cfg.b["data_w"] // 8
    beat_cycles = nbytes * byte_time_ns / cycle_ns
    time_cycles = 0.0
    next_free = 0
    for _ in range(frames):
        kind = rng.randrange(4)
        if kind == 0:
            frame = build_frame(ip, port, session, seq, [], padding=2)
        elif kind == 1:
            frame = build_frame(ip, port, session, seq, [], ethertype=0x0806, padding=2)
        elif kind == 2:
            frame = build_frame(ip, port, session, seq, [], bad_checksum=True, padding=2)
        else:
            frame = build_frame(ip, port, session, seq, [random_body(rng, 5, 0x45)])
            seq += 1
        frame = frame + bytes(max(0, 60 - len(frame)))
        beats = (len(frame) + nbytes - 1) // nbytes
        gaps = []
        for i in range(beats):
            at = int(time_cycles + i * beat_cycles + 0.999999)
            gaps.append(max(0, at - next_free))
            next_free = max(at, next_free) + 1
        wire_cycles = (len(frame) + 4 + 20) * byte_time_ns / cycle_ns
        model.add_frame(frame, clock.next(wire_cycles * cycle_ns), beat_gaps=gaps)
        time_cycles += wire_cycles


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w") as out:
        for value in values:
            out.write(f"{value:0{digits}x}\n")
        if not values:
            out.write("0" * digits + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--scenario", choices=["directed", "random", "rate92", "rate9", "rate1442", "rate64"],
                        default="directed")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=200)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    build = BUILDS[args.build]
    byte_time_ns = 0.32 if args.build == "large" else 0.8
    cfg = standard_config(build, rng, int(byte_time_ns * 65536 + 0.5))
    refuse = 6 if args.scenario in ("directed", "random") else 0
    model = Model(cfg, rng, refuse_every=refuse)
    start = (1 << 64) - (1 << 36) if args.scenario == "directed" else rng.getrandbits(64)
    clock = Clock(start)

    if args.scenario == "directed":
        directed(model, rng, clock)
    elif args.scenario == "random":
        random_frames(model, rng, clock, args.frames)
    elif args.scenario == "rate92":
        rate_frames(model, rng, clock, args.frames, 24, 1, byte_time_ns, 2.6042)
    elif args.scenario == "rate64":
        small_frames(model, rng, clock, args.frames, byte_time_ns, 2.6042)
    elif args.scenario == "rate9":
        rate_frames(model, rng, clock, args.frames, 7, 153, byte_time_ns, 2.6042)
    else:
        rate_frames(model, rng, clock, args.frames, 24, 53, byte_time_ns, 2.6042)

    os.makedirs(args.out, exist_ok=True)
    data_w = build["data_w"]
    nbytes = data_w // 8
    beats = [gap << (data_w + 64 + nbytes + 1) | last << (data_w + 64 + nbytes) | keep << (data_w + 64) |
             user << data_w | data for gap, last, keep, user, data in model.beats]
    write_hex(os.path.join(args.out, "beats.hex"), beats, data_w + 64 + nbytes + 1 + 16)
    write_hex(os.path.join(args.out, "ev.hex"), model.events, 237)
    write_hex(os.path.join(args.out, "adm.hex"), model.adm, 23)
    write_hex(os.path.join(args.out, "admr.hex"), model.admr, 12)
    write_hex(os.path.join(args.out, "pl.hex"), model.payload, data_w + nbytes + 1)
    write_hex(os.path.join(args.out, "jop.hex"), [beat << 127 | jop for beat, jop in model.jops], 127 + 32)
    write_hex(os.path.join(args.out, "vd.hex"), model.verdicts, 3)
    write_hex(os.path.join(args.out, "rec.hex"), model.records, 256)
    for name, (value, width) in (("cfg_group", cfg.group_bits()), ("cfg_feed", cfg.feed_bits()),
                                 ("cfg_template", cfg.template_bits()), ("cfg_domain", cfg.domain_bits()),
                                 ("cfg_port", cfg.port_bits())):
        write_hex(os.path.join(args.out, name + ".hex"), [value], width)
    meta = [len(model.beats), len(model.events), len(model.adm), len(model.payload), len(model.jops),
            len(model.records), len(model.verdicts)] + model.counts
    write_hex(os.path.join(args.out, "meta.hex"), meta, 32)
    print(f"{args.scenario}: {len(model.beats)} beats, {len(model.events)} events, {len(model.jops)} joins, "
          f"{len(model.records)} refusals")


if __name__ == "__main__":
    main()
