"""Transaction-level model of atka-fh: from frames with sof and port to records, streams and counters."""

import struct
from collections import defaultdict

import atk_config
from atk_config import FIELDS, VALUES
from atk_hash import key_hash
from atk_seq_model import DELIVER, HELD, TQ_PER_CYCLE, SequencerModel

MASK64 = (1 << 64) - 1
MASK40 = (1 << 40) - 1
TQ_LSB = 14
LINE_A, LINE_B, LINE_R = 0, 1, 2
CLOCK_TENTH_PS = 26042
BYTE_TENTH_PS = {"large": 3200, "small": 8000}
FRAME_OVERHEAD = 20
LIVE_CYCLES = 64            # message end to bank decision, with room to spare
SWEEP_SLACK = 256
SEQUENCER_KINDS = (VALUES["ATK_RK_GAP"], VALUES["ATK_RK_LOST"], VALUES["ATK_RK_REORDER"])


def tq_of(ts):
    return (ts >> TQ_LSB) & MASK40


def signed40(value):
    value &= MASK40
    return value - (1 << 40) if value & (1 << 39) else value


def field_put(word, name, value):
    hi, lo = FIELDS[name]
    return word | ((int(value) & ((1 << (hi - lo + 1)) - 1)) << lo)


def flag_bit(name):
    """A record flag as a bit of the 8-bit FLAGS field (the definitions give record bits)."""
    return 1 << (VALUES[name] - FIELDS["ATK_REC_FLAGS"][1])


def field_get(word, name):
    hi, lo = FIELDS[name]
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


# LINE-RATE SCHEDULE
def schedule(cfg, frames):
    """Cycle at which each beat of each frame may be presented, relative to traffic start.

    Frames keep their file order per port. A frame starts at its sof offset from the
    first frame, or later when the line is still busy with the previous one.
    """
    width = cfg.data_bytes
    byte_time = BYTE_TENTH_PS[cfg.build]
    phase = None
    for frame in frames:
        if frame.get("phase", 0) != phase:
            phase = frame.get("phase", 0)
            base = frame["sof"]
            port_free = defaultdict(int)
        offset_q16 = (frame["sof"] - base) & MASK64
        if offset_q16 >= 1 << 63:
            offset_q16 = 0
        requested = offset_q16 * 10000 // 65536
        start = max(requested, port_free[frame["port"]])
        length = len(frame["raw"])
        wire = cfg.ports[frame["port"]].get("wire_tenth_ps") or byte_time
        port_free[frame["port"]] = start + (length + FRAME_OVERHEAD) * wire
        beats = []
        for index in range((length + width - 1) // width):
            done = start + min((index + 1) * width, length) * wire
            beats.append(-(-done // CLOCK_TENTH_PS))
        frame["beat_cycles"] = beats
        frame["start_tenth_ps"] = start
        frame["base_sof"] = base
    return frames


# PARSER
class Parsed:
    def __init__(self):
        self.kind = None            # packet, heartbeat, ignored, malformed, group_miss, misrouted
        self.feed = None
        self.line = None
        self.session = None
        self.seq = None
        self.count = 0
        self.msgs = []              # dicts: index, offset, length, type, body, tq, cycle
        self.truncated = False
        self.payload = b""
        self.payload_len = 0
        self.pkt_tq = 0
        self.pkt_cycle = 0
        self.decision_cycle = 0
        self.port = 0
        self.frame_index = 0
        self.end_cycle = 0
        self.port_cycles = None     # (cycle, kind, msg) of the events the port sent, when known


def parse_frame(cfg, frame):
    raw = frame["raw"]
    port = frame["port"]
    sof = frame["sof"]
    width = cfg.data_bytes
    result = Parsed()
    result.port = port
    result.pkt_tq = tq_of(sof)
    beat_cycles = frame["beat_cycles"]
    result.end_cycle = beat_cycles[-1]

    def cycle_of(end_byte):
        index = min(max(end_byte - 1, 0) // width, len(beat_cycles) - 1)
        return beat_cycles[index]

    # ETHERNET AND VLAN
    if len(raw) < 14:
        result.kind = "malformed"
        return result
    ethertype = struct.unpack(">H", raw[12:14])[0]
    offset = 14
    if ethertype in (0x8100, 0x88A8):
        ethertype = struct.unpack(">H", raw[16:18])[0]
        offset = 18
        if ethertype == 0x8100:
            ethertype = struct.unpack(">H", raw[20:22])[0]
            offset = 22
    if ethertype != 0x0800:
        result.kind = "ignored"
        return result

    # IPV4
    ip = raw[offset:]
    if len(ip) < 20:
        result.kind = "malformed"
        return result
    version = ip[0] >> 4
    ihl = (ip[0] & 0xF) * 4
    if version != 4 or ihl < 20 or len(ip) < ihl:
        result.kind = "malformed"
        return result
    total = 0
    for index in range(0, ihl, 2):
        total += (ip[index] << 8) | ip[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    if total != 0xFFFF:
        result.kind = "malformed"
        return result
    flags_frag = struct.unpack(">H", ip[6:8])[0]
    if flags_frag & 0x3FFF:
        result.kind = "malformed"
        return result
    if ip[9] != 17:
        result.kind = "ignored"
        return result
    ip_len = struct.unpack(">H", ip[2:4])[0]
    dst_ip = struct.unpack(">I", ip[16:20])[0]

    # UDP
    udp_off = offset + ihl
    if len(raw) < udp_off + 8:
        result.kind = "malformed"
        return result
    dst_udp, udp_len = struct.unpack(">HH", raw[udp_off + 2: udp_off + 6])
    if udp_len != ip_len - ihl or udp_len < 8 + 20:
        result.kind = "malformed"
        return result
    payload_off = udp_off + 8
    payload_len = udp_len - 8
    header_end = payload_off + 20
    if len(raw) < header_end:
        result.kind = "malformed"
        result.truncated = True
        return result

    if struct.unpack(">H", raw[header_end - 2: header_end])[0] == 0 and udp_len != 28:
        result.kind = "malformed"
        return result

    # GROUP AND FEED
    group = cfg.group_match(port, dst_ip, dst_udp)
    if group is None:
        result.kind = "group_miss"
        return result
    result.feed = group["feed"]
    result.line = group["line"]
    if cfg.feed_port(result.feed, result.line) != port:
        result.kind = "misrouted"
        return result

    # SEQUENCED-UDP HEADER
    header = raw[payload_off: header_end]
    result.session = bytes(header[0:10])
    result.seq, result.count = struct.unpack(">QH", header[10:20])
    result.pkt_cycle = cycle_of(header_end)
    result.decision_cycle = cycle_of(min(len(raw), max(64, header_end)))
    result.payload_len = payload_len
    if result.count == 0:
        result.kind = "heartbeat" if udp_len == 28 else "malformed"
        return result
    result.kind = "packet"
    available = min(len(raw), payload_off + payload_len)
    result.payload = bytes(raw[payload_off:available])
    byte_time = cfg.ports[port]["byte_time"]

    # MESSAGE CHAIN
    position = header_end
    end = payload_off + payload_len
    for index in range(result.count):
        if position + 2 > end or position + 2 > len(raw):
            result.truncated = True
            break
        length = struct.unpack(">H", raw[position: position + 2])[0]
        if position + 2 + length > end or position + 2 + length > len(raw):
            result.truncated = True
            break
        body = bytes(raw[position + 2: position + 2 + length])
        time = (sof + position * byte_time) & MASK64
        result.msgs.append(dict(index=index, offset=position, length=length,
                                type=body[0] if body else None, body=body,
                                tq=tq_of(time), cycle=cycle_of(position + 2 + length)))
        position += 2 + length
    if not result.truncated and position != end:
        result.truncated = True
    return result


# JOIN BANK
class Entry:
    __slots__ = ("fp", "domain", "tq", "feed", "mask", "order", "shifted", "cycle")

    def __init__(self, fp, domain, tq, feed, mask, order, cycle=0):
        self.fp = fp
        self.domain = domain
        self.tq = tq
        self.feed = feed
        self.mask = mask
        self.order = order
        self.shifted = 0
        self.cycle = cycle


class Bank:
    def __init__(self, model, number):
        self.model = model
        self.number = number
        self.tables = [defaultdict(list), defaultdict(list)]
        self.order = 0

    def operate(self, op):
        cfg = self.model.cfg
        dom = cfg.domains[op["domain"]]
        window = dom["window"]
        buckets = (op["bucket0"], op["bucket1"])
        rows = [self.tables[t][buckets[t]] for t in range(2)]
        self.model.count_bank(self.number, "OPS")
        slot_bit = 1 << op["slot"]

        hit = None
        for table in range(2):
            for entry in rows[table]:
                if entry.fp == op["fp"] and entry.domain == op["domain"]:
                    hit = (table, entry)
                    break
            if hit:
                break

        if hit:
            table, entry = hit
            delay = signed40(op["tq"] - entry.tq)
            if abs(delay) <= window:
                if entry.mask & slot_bit:
                    self.model.count_bank(self.number, "DUPLICATES")
                    return
                self.model.count_bank(self.number, "MATCHES")
                flags = 0
                shift = 0
                if delay < 0:
                    shift = -delay
                    first_feed, late_feed = op["feed"], entry.feed
                    first_tq = op["tq"]
                    flags |= flag_bit("ATK_RF_MATCH_SHIFT")
                    entry.tq = op["tq"]
                    entry.feed = op["feed"]
                    delay = shift
                else:
                    first_feed, late_feed = entry.feed, op["feed"]
                    first_tq = entry.tq
                entry.mask |= slot_bit
                complete = (entry.mask & dom["members"]) == dom["members"]
                if complete:
                    flags |= flag_bit("ATK_RF_MATCH_COMPLETE")
                    rows[table].remove(entry)
                    self.model.count_bank(self.number, "COMPLETIONS")
                self.model.match(op, dict(
                    kind=VALUES["ATK_RK_MATCH"], flags=flags, feed=first_feed,
                    feed2=late_feed, domain=op["domain"], mask=entry.mask, fp=op["fp"],
                    tq_first=first_tq, delay=delay & 0xFFFFFFFF, shift=shift & 0xFFFFFFFF))
                return
            # Hit outside the window: the stored entry ages, the arrival takes its place.
            # Close to the sweeper's limit the sweeper may take the entry first, and the
            # arrival then misses, so either form of the unmatched record is allowed.
            self.model.count_bank(self.number, "AGED")
            age = (op["tq"] - entry.tq) & MASK40
            record = self.entry_record(VALUES["ATK_RK_UNMATCHED"], entry,
                                       flag_bit("ATK_RF_AGED_INLINE"), age)
            if delay > 0 and delay + self.live_margin(op) > window + cfg.aging_guard:
                record["variants"] = [{}, dict(flags=0, delay=("at_least", self.age_limit(entry)))]
            self.model.record(1, record, cycle=op["cycle"], source=("bank", self.number))
            rows[table].remove(entry)

        # INSERT
        self.model.count_bank(self.number, "INSERTS")
        self.order += 1
        new = Entry(op["fp"], op["domain"], op["tq"], op["feed"], slot_bit, self.order,
                    op["cycle"])
        ways = cfg.num_ways
        free = [ways - len(rows[0]), ways - len(rows[1])]
        if free[0] == 0 and free[1] == 0:
            oldest = [min(rows[t], key=lambda e: e.order) for t in range(2)]
            table = 0 if oldest[0].order < oldest[1].order else 1
            victim = oldest[table]
            rows[table].remove(victim)
            self.model.count_bank(self.number, "EVICTED")
            self.model.record(3, self.entry_record(VALUES["ATK_RK_EVICTED"], victim, 0,
                                                   (op["tq"] - victim.tq) & MASK40),
                              cycle=op["cycle"], source=("bank", self.number))
            rows[table].append(new)
        elif free[1] > free[0]:
            rows[1].append(new)
        else:
            rows[0].append(new)

    def entry_record(self, kind, entry, flags, age):
        return dict(kind=kind, flags=flags, feed=entry.feed, domain=entry.domain,
                    mask=entry.mask, fp=entry.fp, tq_first=entry.tq, delay=age & 0xFFFFFFFF)

    def age_limit(self, entry):
        """Smallest age the sweeper reports: it takes an entry once its age passes the limit."""
        return self.model.cfg.domains[entry.domain]["window"] + self.model.cfg.aging_guard + 1

    def live_margin(self, op):
        """Block time that passes between a message's time and its decision in the bank, in tq."""
        wire_tenth_ps = op.get("bytes", 0) * BYTE_TENTH_PS[self.model.cfg.build]
        return int((LIVE_CYCLES + wire_tenth_ps / CLOCK_TENTH_PS) * TQ_PER_CYCLE)

    def age_all(self):
        # The sweeper's visit time is not modelled, so only the lower bound of the age is known,
        # and the record may come up to two rounds of guaranteed slots after the entry is due.
        cfg = self.model.cfg
        rounds = 2 * cfg.num_buckets * cfg.sweep_interval + SWEEP_SLACK if cfg.sweep_interval \
            else float("inf")
        for table in self.tables:
            for bucket in list(table):
                for entry in table[bucket]:
                    self.model.count_bank(self.number, "AGED")
                    limit = self.age_limit(entry)
                    record = self.entry_record(VALUES["ATK_RK_UNMATCHED"], entry, 0, 0)
                    record["delay"] = ("at_least", limit)
                    due = entry.cycle + int(limit / TQ_PER_CYCLE)
                    self.model.record(1, record, cycle=due, source=("bank", self.number),
                                      latest=due + rounds)
                table[bucket] = []


# SEQUENCER
def feed_model_cfg(feed_cfg):
    return dict(window=feed_cfg["window"], reorder_to=feed_cfg["reorder_to"], recover_to=feed_cfg["recover_to"],
                start_seq=feed_cfg["start_seq"], silence_to=feed_cfg["silence_to"],
                drain_to=feed_cfg.get("drain_to", 0), enable=1,
                ports=(feed_cfg["port_a"], feed_cfg["port_b"], feed_cfg["port_r"]))


# Cycles from a cut-off packet's last payload beat until its cells are back and ABANDONING clears:
# its END and outcome, the lane's walk over up to six cells and 4 * NUM_PORTS to the free list.
ABANDON_SETTLE = 400
# The sequencer passes the ended entries it holds at a disable within this many cycles each.
PASS_CYCLES = 8

# The header checks read the port and feed tables this many cycles after the beat that completes
# the headers.
HEADER_CYCLES = 5


class FeedRun:
    """One feed's sequencer model driven with the events of its parsed frames."""

    def __init__(self, model, feed, base_tq):
        self.model = model
        self.feed = feed
        self.feed_cfg = model.cfg.feeds[feed]
        self.base_tq = base_tq
        # Cycles the run skips still have an event time, which a drain cut of port cycle T - 2 needs.
        self.seq = SequencerModel(dict(feed_model_cfg(self.feed_cfg), now_of=self.now))
        self.out_en = bool(self.feed_cfg["out_en"])
        self.cells = {}
        self.seen = dict(verdicts=0, outcomes=0, records=0, skews=0, trace=0)
        self.abandon_end = None     # last payload cycle of the packets cut off by the last disable

    def now(self, cycle):
        return int(self.base_tq + cycle * TQ_PER_CYCLE)

    def cells_in_use(self):
        return sum(self.cells[id(packet.tag)] for packet in self.seq.packets
                   if packet.outcome is None and id(packet.tag) in self.cells)

    def abandoning(self, cycle):
        """STATUS.ABANDONING in a cycle. The bit clears within ABANDON_SETTLE cycles of the last
        payload beat of a cut-off packet or of the latest pass of an ended entry, and a host access
        inside that span has no single answer."""
        if self.abandon_end is None or cycle > self.abandon_end + ABANDON_SETTLE:
            return False
        if cycle > self.abandon_end:
            raise ValueError("feed %d: access at cycle %d while ABANDONING may be clearing (%d)"
                             % (self.feed, cycle, self.abandon_end))
        return True

    def refuses(self, entry, cycle):
        """A LINES write needs the feed disabled and ABANDONING clear, a CTRL write that sets
        ENABLE only ABANDONING clear."""
        if entry.get("reg") == "lines":
            return self.seq.enabled or self.abandoning(cycle)
        return bool(int(entry["ctrl"]) & 1) and self.abandoning(cycle)

    def step(self, cycle, events=()):
        self.seq.step(cycle, self.now(cycle), events)
        self.collect()

    def advance(self, target):
        """Idle cycles before target in which a release, flush step, drain end or timeout falls."""
        seq = self.seq
        cycle = seq.cycle + 1
        while cycle < target:
            if seq.busy():
                self.step(cycle)
                cycle += 1
                continue
            due = seq.wakeup()
            if due is None:
                return
            wait = signed40(due - self.now(cycle))
            cycle = max(cycle, cycle + int(wait // TQ_PER_CYCLE)) if wait > 0 else cycle
            if cycle >= target:
                return
            self.step(cycle)
            cycle += 1

    def collect(self):
        seq, model, feed = self.seq, self.model, self.feed
        model.trace_cycle = seq.cycle
        for line in seq.trace_lines[self.seen["trace"]:]:
            model.trace.append("feed %d %s" % (feed, line))
        self.seen["trace"] = len(seq.trace_lines)
        for _, packet, index, code in seq.verdicts[self.seen["verdicts"]:]:
            if code in (DELIVER, HELD):
                parsed = packet.tag
                model.deliver(feed, parsed, parsed.msgs[index])
        self.seen["verdicts"] = len(seq.verdicts)
        for _, packet, out in seq.outcomes[self.seen["outcomes"]:]:
            if not out["count"]:
                continue
            parsed = packet.tag
            if not self.out_en:
                model.count_feed(feed, "OUT_DISCARD")
                continue
            model.count_feed(feed, "OUT_PACKETS")
            model.streams[feed].append(dict(payload=parsed.payload, first=out["first"], count=out["count"],
                                            gap=out["gap"], recovered=parsed.line == LINE_R,
                                            truncated=parsed.truncated))
        self.seen["outcomes"] = len(seq.outcomes)
        reason_lsb = FIELDS["ATK_RF_LOST_REASON"][1] - FIELDS["ATK_REC_FLAGS"][1]
        for cycle, ring, fields in seq.records[self.seen["records"]:]:
            record = dict(kind=fields["kind"], flags=fields["reason"] << reason_lsb if fields["kind"] == VALUES[
                "ATK_RK_LOST"] else 0, feed=feed, feed2=fields["line"], seq_first=fields["seq_first"],
                seq_last=fields["seq_last"], tq_event=fields["tq"])
            if ring == 3:
                record["port"] = fields["port"]
            model.record(ring, record, cycle=cycle, source=("feed", feed))
        self.seen["records"] = len(seq.records)
        for _, value in seq.skews[self.seen["skews"]:]:
            model.skew(feed, value)
        self.seen["skews"] = len(seq.skews)

    def finish(self):
        self.advance(1 << 62)
        for name, value in self.seq.counts.items():
            self.model.count_feed(self.feed, name, value)


# PORT EVENT TIMING
EV_PKT, EV_MSG, EV_END, EV_REFUSED = 0, 1, 2, 3


def assign_port_events(parsed_all, port_events):
    """Give every parsed packet and heartbeat the cycles of the events its port sent for it.

    The specification times sequencer decisions by the port cycle of each event and leaves the port's
    latency open, so the cycles come from the event buses. A PKT or REFUSED event goes to the next
    frame of its port with the same feed, line, number and heartbeat flag. MSG and END events go to
    the oldest open packet of their port, feed and line, and must come in index order. Returns the
    differences found, which the caller reports as failures.
    """
    problems = []
    by_port = defaultdict(list)
    for parsed in parsed_all:
        by_port[parsed.port].append(parsed)
    for port in sorted(set(by_port) | set(port_events)):
        frames = by_port.get(port, [])
        position = 0
        open_packets = []
        for cycle, kind, feed, line, index, heartbeat, seq in port_events.get(port, []):
            if kind in (EV_PKT, EV_REFUSED):
                found = None
                for look in range(position, len(frames)):
                    parsed = frames[look]
                    if (parsed.feed, parsed.line, parsed.seq & MASK64, parsed.kind == "heartbeat") == \
                            (feed, line, seq, bool(heartbeat)):
                        found = look
                        break
                if found is None:
                    problems.append("port %d cycle %d: %s event of feed %d line %d number %d matches no frame"
                                    % (port, cycle, "REFUSED" if kind == EV_REFUSED else "PKT", feed, line,
                                       seq))
                    continue
                position = found + 1
                parsed = frames[found]
                parsed.port_cycles = [(cycle, "header", None)]
                if kind == EV_PKT and not heartbeat:
                    open_packets.append(parsed)
                continue
            owner = next((parsed for parsed in open_packets
                          if (parsed.feed, parsed.line) == (feed, line)), None)
            if owner is None:
                problems.append("port %d cycle %d: %s event of feed %d line %d without an open packet"
                                % (port, cycle, "MSG" if kind == EV_MSG else "END", feed, line))
                continue
            if kind == EV_MSG:
                taken = sum(1 for _, what, _ in owner.port_cycles if what == "message")
                if index != taken or index >= len(owner.msgs):
                    problems.append("port %d cycle %d: MSG index %d of %d+%d, %d expected"
                                    % (port, cycle, index, owner.seq, owner.count, taken))
                    continue
                owner.port_cycles.append((cycle, "message", owner.msgs[index]))
            elif kind == EV_END:
                owner.port_cycles.append((cycle, "end", index))
                open_packets.remove(owner)
    # One event a cycle on a port
    for port, rows in port_events.items():
        cycles = [row[0] for row in rows]
        for earlier, later in zip(cycles, cycles[1:]):
            if later <= earlier:
                problems.append("port %d: events in cycles %d and %d" % (port, earlier, later))

    # A packet's events against its frame. A message cannot leave before the beat that ends it, and
    # an END gives every message or, for a packet abandoned before its first, none.
    for parsed in parsed_all:
        if parsed.port_cycles is None:
            continue
        name = "port %d %d+%d" % (parsed.port, parsed.seq, parsed.count)
        start = parsed.port_cycles[0][0]
        messages = [(cycle, msg) for cycle, kind, msg in parsed.port_cycles if kind == "message"]
        if messages and messages[0][0] < start + 1:
            problems.append("%s: first MSG in cycle %d, its PKT in %d" % (name, messages[0][0], start))
        for cycle, msg in messages:
            if cycle < msg["cycle"]:
                problems.append("%s: MSG %d in cycle %d, before its last beat (%d)"
                                % (name, msg["index"], cycle, msg["cycle"]))
        ends = [index for _, kind, index in parsed.port_cycles if kind == "end"]
        if ends and ends[0] not in (len(parsed.msgs), 0) or ends and ends[0] == 0 and messages:
            problems.append("%s: END with INDEX %d after %d MSG events, %d valid messages"
                            % (name, ends[0], len(messages), len(parsed.msgs)))
    return problems


# TOP
class Model:
    def __init__(self, cfg):
        self.cfg = cfg
        self.banks = [Bank(self, b) for b in range(cfg.num_banks)]
        self.rings = [[] for _ in range(4)]
        self.streams = [[] for _ in range(cfg.num_feeds)]
        self.counters = defaultdict(int)
        self.join_ops = []
        self.join_hist = defaultdict(list)
        self.skew_hist = defaultdict(list)
        self.matches = []
        self.sampler = defaultdict(int)
        self.sampler_restarted = defaultdict(int)
        self.trace = []
        self.trace_cycle = 0
        self.refused_controls = []  # feed control entries answered with SLVERR
        self.abandoned = []         # (feed, disable cycle, last payload cycle, released)
        self.feed_runs = {}
        self.port_timing = None
        self.parsed = []

    # COUNTERS AND RECORDS
    def count_port(self, port, name, amount=1):
        self.counters[("port", port, name)] += amount

    def trace_feed(self, feed, text):
        cycle = "end" if self.trace_cycle == float("inf") else "%d" % self.trace_cycle
        self.trace.append("%s feed %d %s" % (cycle, feed, text))

    def count_feed(self, feed, name, amount=1):
        self.counters[("feed", feed, name)] += amount

    def count_bank(self, bank, name, amount=1):
        self.counters[("bank", bank, name)] += amount

    def record(self, ring, fields, cycle=None, source=None, latest=None):
        """Queue a record on its ring with the cycle it is made in and its source.

        A sequencer record is made in the cycle the model is working on. Records of one source
        keep their order on the ring, and latest bounds the cycle of a record the model cannot
        place exactly.
        """
        entry = dict(fields)
        if cycle is not None or "cycle" not in entry:
            entry["cycle"] = self.trace_cycle if cycle is None else cycle
        entry["latest"] = entry["cycle"] if latest is None else latest
        if source is None and fields["kind"] in SEQUENCER_KINDS:
            source = ("feed", fields["feed"])
        entry["source"] = source
        self.rings[ring].append(entry)

    def skew(self, feed, value):
        self.skew_hist[feed].append(value)

    def match(self, op, fields):
        dom = self.cfg.domains[op["domain"]]
        self.matches.append(dict(fields, cycle=op["cycle"]))
        hist = self.cfg.pairmap.get((op["domain"], op["slot"]))
        if hist is not None:
            self.join_hist[hist].append(fields["delay"])
        # A domain's sampler is held at zero while the domain is disabled.
        restarts = sum(1 for cycle, domain in self.cfg.sampler_restarts
                       if domain == op["domain"] and cycle <= op["cycle"])
        if restarts != self.sampler_restarted[op["domain"]]:
            self.sampler_restarted[op["domain"]] = restarts
            self.sampler[op["domain"]] = 0
        position = self.sampler[op["domain"]]
        self.sampler[op["domain"]] = position + 1
        sampled = dom["sample_k"] != 31 and position % (1 << dom["sample_k"]) == 0
        if fields["delay"] >= dom["threshold"] or sampled:
            self.record(0, fields, cycle=op["cycle"], source=("bank", op["bank"]))
        else:
            self.counters[("ring", 0, "FILTERED")] += 1

    def message_key(self, feed, msg):
        """Template index and 32-byte key, or None when the message has no key."""
        if not msg["body"]:
            return None
        index, template = self.cfg.template_match(feed, msg["type"])
        if template is None:
            return None
        key = bytearray()
        for offset, length in template["fields"]:
            if length == 0:
                continue
            if offset + length > len(msg["body"]):
                return None
            key += msg["body"][offset: offset + length]
        return template, bytes(key) + bytes(32 - len(key))

    def deliver(self, feed, parsed, msg):
        cfg = self.cfg
        if msg["key"] is None or parsed.line == LINE_R:
            return
        template, key = msg["key"]
        dom = cfg.domains[template["domain"]]
        fp, bank, bucket0, bucket1 = key_hash(key, template["domain"], dom["seed"],
                                              cfg.num_banks, cfg.num_buckets)
        self.count_port(parsed.port, "JOINED")
        self.join_ops.append(dict(cycle=msg["cycle"], port=parsed.port, feed=feed,
                                  domain=template["domain"], slot=template["slot"],
                                  tq=msg["tq"], fp=fp, bank=bank, bucket0=bucket0,
                                  bucket1=bucket1, key=key, bytes=msg["length"] + 2))

    # RUN
    def admit(self, parsed, feed_cfg, in_use=0):
        """Admission at header time: True when the packet gets cells."""
        port = parsed.port
        self.count_port(port, "PACKETS")
        need = -(-parsed.payload_len // atk_config.CELL_BYTES)
        if need + in_use > feed_cfg["adm_quota"] or need > self.cfg.num_cells:
            self.count_port(port, "REFUSED")
            quota = need + in_use > feed_cfg["adm_quota"]
            self.record(3, dict(kind=VALUES["ATK_RK_REFUSED"],
                                flags=flag_bit("ATK_RF_REFUSE_QUOTA") if quota else 0,
                                feed=parsed.feed, feed2=parsed.line, port=port,
                                seq_first=parsed.seq, seq_last=parsed.count & 0xFFFF,
                                tq_event=parsed.pkt_tq),
                        cycle=parsed.pkt_cycle, source=("port", port))
            return False
        self.count_port(port, "MESSAGES", len(parsed.msgs))
        for msg in parsed.msgs:
            if msg["key"] is None:
                self.count_port(port, "NO_TEMPLATE")
        if parsed.truncated:
            self.count_port(port, "TRUNCATED")
            self.count_port(port, "MALFORMED")
        return True

    def run(self, frames, drain_ns=None, control=(), port_events=None):
        """port_events, when given, holds each port's PKT, MSG, END and REFUSED events as the block
        sent them (cycle from traffic start, kind, feed, line, index, heartbeat flag, first number).
        The sequencers then take every event in its port cycle instead of the cycle of its beat."""
        cfg = self.cfg
        parsed_all = []
        base_tq = tq_of(frames[0]["base_sof"]) if frames else 0
        for index, frame in enumerate(frames):
            parsed = parse_frame(cfg, frame)
            parsed.frame_index = index
            port = frame["port"]
            self.count_port(port, "FRAMES")
            # A frame taken while CONTROL.ENABLE is still clear finds its port disabled.
            if frame.get("before_enable"):
                self.count_port(port, "IGNORED")
                continue
            kind = parsed.kind
            if kind == "ignored":
                self.count_port(port, "IGNORED")
                continue
            if kind == "malformed":
                self.count_port(port, "MALFORMED")
                continue
            if kind == "group_miss":
                self.count_port(port, "GROUP_MISS")
                continue
            if kind == "misrouted":
                self.count_port(port, "MISROUTED")
                continue
            feed_cfg = cfg.feeds[parsed.feed]
            if not feed_cfg["enable"] or not (feed_cfg["line_en"] >> parsed.line) & 1:
                self.count_port(port, "IGNORED")
                continue
            for msg in parsed.msgs:
                msg["key"] = self.message_key(parsed.feed, msg)
            parsed_all.append(parsed)
        self.parsed = parsed_all
        if port_events is not None:
            self.port_timing = assign_port_events(parsed_all, port_events)
        self.run_sequencers(parsed_all, control, base_tq)

        # Banks take operations in arrival order, source order within a cycle. Operations of one
        # cycle go in bank order, because the match filter numbers a cycle's records that way.
        self.join_ops.sort(key=lambda op: (op["cycle"], op["bank"], op["port"]))
        for op in self.join_ops:
            self.banks[op["bank"]].operate(op)
        for bank in self.banks:
            bank.age_all()
        # A ring whose consumer never moves takes exactly its size in records. Where the order
        # at the last free slot is not known, the count is still exact.
        for ring in range(4):
            _, (written, _) = self.ring_outcome(ring)
            self.counters[("ring", ring, "WRITTEN")] = written
            self.counters[("ring", ring, "DROPPED")] = len(self.rings[ring]) - written
        return self

    def ring_outcome(self, ring, **rule):
        entry = self.cfg.rings[ring]
        return ring_outcome(self.rings[ring], 1 << entry["size_log2"], enable=entry["enable"],
                            **rule)

    def run_sequencers(self, parsed_all, control, base_tq):
        """Each feed's sequencer runs cycle by cycle on the PKT, MSG, END and REFUSED events of its frames
        and on the feed's CTRL writes. Admission asks the feed's quota at the PKT cycle."""
        cfg = self.cfg
        events = defaultdict(lambda: defaultdict(list))
        for parsed in parsed_all:
            feed_events = events[parsed.feed]
            decided = parsed.decision_cycle + HEADER_CYCLES
            if parsed.port_cycles is not None:
                feed_events[decided].append(("decide", parsed, None))
                for cycle, kind, msg in parsed.port_cycles:
                    feed_events[cycle].append((kind, parsed, msg))
                continue

            # A frame whose port sent no event is judged at its header decision.
            header = parsed.pkt_cycle
            if self.port_timing is not None:
                header = max(header, decided)
                feed_events[decided].append(("decide", parsed, None))
            feed_events[header].append(("header", parsed, None))
            last = header
            for msg in parsed.msgs:
                last = max(msg["cycle"], last + 1)
                feed_events[last].append(("message", parsed, msg))
            if parsed.kind == "packet":
                feed_events[max(parsed.end_cycle, last + 1)].append(("end", parsed, None))
        for number, entry in enumerate(control):
            events[int(entry["feed"])][int(entry["cycle"])].append(("control", entry, number))
        for feed in sorted(events):
            feed_cfg = cfg.feeds[feed]
            if not feed_cfg["enable"]:
                continue
            run = self.feed_runs[feed] = FeedRun(self, feed, base_tq)
            open_packets = {}
            for cycle in sorted(events[feed]):
                run.advance(cycle)
                items = events[feed][cycle]
                for kind, item, number in items:
                    if kind == "control":
                        self.feed_control(run, item, number, cycle, open_packets)

                # Header decisions see the writes whose response starts in this cycle
                for kind, parsed, _ in items:
                    if kind == "decide":
                        parsed.decided_enabled = run.seq.enabled
                        self.trace.append("feed %d %d decided %s%d %s"
                                          % (run.feed, cycle, "ABR"[parsed.line], parsed.seq,
                                             "enabled" if run.seq.enabled else "disabled"))
                        if parsed.decided_enabled and parsed.kind == "packet":
                            open_packets[id(parsed)] = parsed

                step = []
                for kind, parsed, msg in items:
                    if kind == "message":
                        if not getattr(parsed, "abandoned", False):
                            step.append(dict(kind="MSG", line=parsed.line, index=msg["index"]))
                    elif kind == "end":
                        open_packets.pop(id(parsed), None)
                        if getattr(parsed, "abandoned", False):
                            step.append(dict(kind="END", line=parsed.line, index=0, trunc=1))
                        else:
                            step.append(dict(kind="END", line=parsed.line, index=len(parsed.msgs),
                                             trunc=int(parsed.truncated)))
                    elif kind == "header":
                        event = self.header_event(run, parsed)
                        if event is not None and self.port_timing is not None and parsed.port_cycles is None:
                            self.port_timing.append("port %d: no %s event for %d+%d of feed %d line %d"
                                                    % (parsed.port, event["kind"], parsed.seq, parsed.count,
                                                       parsed.feed, parsed.line))
                        if event is not None:
                            step.append(event)
                            if event["kind"] == "PKT" and parsed.kind == "packet":
                                open_packets[id(parsed)] = parsed
                run.step(cycle, step)
            run.finish()

    def feed_control(self, run, entry, number, cycle, open_packets):
        """A host write to the feed's CTRL or LINES. Writes refused with SLVERR change nothing."""
        if run.refuses(entry, cycle):
            self.trace.append("feed %d %d refused %s" % (run.feed, cycle, entry.get("reg", "ctrl")))
            self.refused_controls.append(number)
            return
        if entry.get("reg") == "lines":
            return
        enabled = run.seq.enabled
        ended = sum(1 for held in run.seq.index_order() if held.ended)
        run.seq.set_enable(int(entry["ctrl"]) & 1, cycle)
        run.out_en = bool(int(entry["ctrl"]) & 2)
        if enabled and not run.seq.enabled:
            self.abandon(run, open_packets, cycle, ended)

    def header_event(self, run, parsed):
        """The PKT or REFUSED event of a frame, after the port's checks and admission."""
        port = parsed.port
        if getattr(parsed, "decided_enabled", None) is None:
            parsed.decided_enabled = run.seq.enabled
        if not parsed.decided_enabled:
            self.count_port(port, "IGNORED")
            return None
        event = dict(line=parsed.line, session=parsed.session, seq=parsed.seq, count=parsed.count,
                     tq=parsed.pkt_tq, tag=parsed, kind="PKT")
        if parsed.kind == "heartbeat":
            # A heartbeat decided before the disable still sends its PKT, which the sequencer
            # does not take.
            self.count_port(port, "HEARTBEATS")
            if not run.seq.enabled:
                return None
            event["heartbeat"] = 1
            return event
        feed_cfg = self.cfg.feeds[parsed.feed]
        in_use = run.cells_in_use()
        if not self.admit(parsed, feed_cfg, in_use):
            need = -(-parsed.payload_len // atk_config.CELL_BYTES)
            if need + in_use > feed_cfg["adm_quota"]:
                event["kind"] = "REFUSED"
                return event
            return None
        run.cells[id(parsed)] = -(-parsed.payload_len // atk_config.CELL_BYTES)
        return event

    def abandon(self, run, open_packets, cycle, ended=0):
        """Packets of a feed disabled in cycle D that are still open in their ports. One that has
        released no message by the end of D releases none, and its END (INDEX 0, TRUNC set) counts
        neither TRUNCATED nor MALFORMED. Its count-0 outcome is never streamed, and it gives no join
        operation and no record. One that has released messages ends as before. The ended entries
        of the index keep ABANDONING set until their passes, taken here at their latest."""
        run.abandon_end = cycle + PASS_CYCLES * ended if ended else None
        for parsed in open_packets.values():
            run.abandon_end = max(run.abandon_end or 0, parsed.end_cycle)
            if parsed.port_cycles is not None:
                released = sum(1 for when, kind, _ in parsed.port_cycles
                               if kind == "message" and when <= cycle)
            else:
                released = sum(1 for msg in parsed.msgs
                               if max(msg["cycle"], parsed.pkt_cycle + 1) <= cycle)
            self.abandoned.append((parsed.feed, cycle, parsed.end_cycle, released))
            self.trace.append("feed %d %d abandoned %s%d released %d"
                              % (run.feed, cycle, "ABR"[parsed.line], parsed.seq, released))
            if released:
                continue
            parsed.abandoned = True
            self.count_port(parsed.port, "MESSAGES", -len(parsed.msgs))
            self.count_port(parsed.port, "NO_TEMPLATE",
                            -sum(1 for msg in parsed.msgs if msg["key"] is None))
            if parsed.truncated:
                self.count_port(parsed.port, "TRUNCATED", -1)
                self.count_port(parsed.port, "MALFORMED", -1)

    # OUTPUT FORMS
    def stream_beats(self, feed):
        width = self.cfg.data_bytes
        beats = []
        for packet in self.streams[feed]:
            data = packet["payload"]
            tuser = (packet["first"] & 0xFFFF) | (packet["count"] & 0xFFFF) << 16 \
                | int(packet["gap"]) << 32 | int(packet["recovered"]) << 33 \
                | int(packet["truncated"]) << 34
            chunks = [data[i: i + width] for i in range(0, len(data), width)]
            for index, chunk in enumerate(chunks):
                beats.append(dict(data=int.from_bytes(chunk, "little"),
                                  keep=(1 << len(chunk)) - 1,
                                  last=int(index == len(chunks) - 1),
                                  tuser=tuser if index == 0 else 0, first=int(index == 0)))
        return beats


# HISTOGRAM BINS
def join_bin(delay):
    if delay < 2:
        return delay
    position = delay.bit_length() - 1
    return 2 * position + ((delay >> (position - 1)) & 1)


def skew_bin(skew):
    if skew == 0:
        return 0
    if skew > 0:
        return 1 + skew.bit_length() - 1
    return 32 + (-skew).bit_length() - 1


def histogram_words(samples, skew):
    """The 68 words a host read returns: bins, count, minimum, maximum, sum."""
    mask = (1 << 64) - 1
    bins = [0] * 64
    for value in samples:
        bins[skew_bin(value) if skew else join_bin(value)] += 1
    if not samples:
        return bins + [0, 0, 0, 0]
    return bins + [len(samples), min(samples) & mask, max(samples) & mask, sum(samples) & mask]


# RECORD ENCODING
RECORD_FIELDS = {
    "kind": "ATK_REC_KIND", "flags": "ATK_REC_FLAGS", "feed": "ATK_REC_FEED",
    "feed2": "ATK_REC_FEED2", "domain": "ATK_REC_DOMAIN", "mask": "ATK_REC_MASK",
    "port": "ATK_REC_PORT", "fp": "ATK_REC_FP", "tq_first": "ATK_REC_TQ_FIRST",
    "delay": "ATK_REC_DELAY", "shift": "ATK_REC_SHIFT", "seq_first": "ATK_REC_SEQ_FIRST",
    "seq_last": "ATK_REC_SEQ_LAST", "tq_event": "ATK_REC_TQ_EVENT",
}

# Fields compared per record kind: every field that the kind's layout defines. Sweeper ages
# are compared against their lower bound only, because the visit time is not modelled.
# A refusal record is compared whole, since every bit outside its fields must be zero.
COMPARED = {
    VALUES["ATK_RK_MATCH"]: ("kind", "flags", "feed", "feed2", "domain", "mask", "fp",
                             "tq_first", "delay", "shift"),
    VALUES["ATK_RK_UNMATCHED"]: ("kind", "flags", "feed", "domain", "mask", "fp", "tq_first",
                                 "delay"),
    VALUES["ATK_RK_EVICTED"]: ("kind", "flags", "feed", "domain", "mask", "fp", "tq_first",
                               "delay"),
    VALUES["ATK_RK_GAP"]: ("kind", "flags", "feed", "feed2", "port", "seq_first", "seq_last",
                           "tq_event"),
    VALUES["ATK_RK_LOST"]: ("kind", "flags", "feed", "feed2", "port", "seq_first", "seq_last",
                            "tq_event"),
    VALUES["ATK_RK_REFUSED"]: ("kind", "flags", "feed", "feed2", "port", "seq_first", "seq_last",
                               "tq_event"),
    VALUES["ATK_RK_REORDER"]: ("kind", "flags", "feed", "feed2", "port", "seq_first", "seq_last",
                               "tq_event"),
}
WHOLE_RECORD_KINDS = (VALUES["ATK_RK_REFUSED"],)

# Fields that never vary between the forms of one model record, used to find candidates
IDENTITY = ("kind", "feed", "domain", "mask", "fp", "tq_first", "seq_first")
KIND_NAMES = {VALUES["ATK_RK_MATCH"]: "match", VALUES["ATK_RK_UNMATCHED"]: "unmatched",
              VALUES["ATK_RK_EVICTED"]: "evicted", VALUES["ATK_RK_GAP"]: "gap",
              VALUES["ATK_RK_LOST"]: "lost", VALUES["ATK_RK_REFUSED"]: "refused",
              VALUES["ATK_RK_REORDER"]: "reorder drop"}


def decode_record(value):
    fields = {name: field_get(value, macro) for name, macro in RECORD_FIELDS.items()}
    return fields


def encode_record(fields):
    """The 256-bit record of a refusal or sequencer record, every other bit zero."""
    word = 0
    for name in COMPARED[fields["kind"]]:
        word = field_put(word, RECORD_FIELDS[name], fields.get(name, 0))
    return word


def identity_key(fields):
    names = COMPARED.get(fields["kind"], ("kind",))
    return tuple(fields.get(name, 0) for name in IDENTITY if name in names)


def record_source(fields):
    """Sources whose records keep their order on a ring: a feed's sequencer and a port."""
    if fields["kind"] in SEQUENCER_KINDS:
        return ("feed", fields["feed"])
    if fields["kind"] == VALUES["ATK_RK_REFUSED"]:
        return ("port", fields["port"])
    return None


def record_label(fields):
    kind = fields["kind"]
    name = KIND_NAMES.get(kind, "kind %d" % kind)
    if kind in SEQUENCER_KINDS or kind == VALUES["ATK_RK_REFUSED"]:
        return "%s feed %d line %d %d..%d" % (name, fields.get("feed", 0), fields.get("feed2", 0),
                                               fields.get("seq_first", 0), fields.get("seq_last", 0))
    return "%s domain %d fp %012x first feed %d" % (name, fields.get("domain", 0),
                                                    fields.get("fp", 0), fields.get("feed", 0))


def field_accepts(want, value):
    if isinstance(want, tuple):
        return want[0] == "at_least" and want[1] <= value < 1 << 31
    return want == value


def record_differences(model_record, fields, value=None):
    """Fields in which a written record differs from the model's record, fewest over its forms."""
    kind = model_record["kind"]
    best = None
    for variant in model_record.get("variants", [{}]):
        want = dict(model_record, **variant)
        wrong = [(name, want.get(name, 0), fields.get(name, 0))
                 for name in COMPARED.get(kind, ("kind",))
                 if not field_accepts(want.get(name, 0), fields.get(name, 0))]
        if not wrong and value is not None and kind in WHOLE_RECORD_KINDS \
                and encode_record(want) != value:
            wrong = [("bits outside the fields", 0, value & ~encode_record(want))]
        if best is None or len(wrong) < len(best):
            best = wrong
    return best


def record_matches(model_record, fields, value=None):
    return not record_differences(model_record, fields, value)


def describe_field(value):
    if isinstance(value, tuple):
        return "at least %d" % value[1]
    return "%d" % value if value < 1 << 16 else "0x%x" % value


# RING ACCEPTANCE
# The model's cycles are those of the message or event that makes a record, and the order of
# records made within ORDER_SLACK cycles of each other is not known. A record reaches the ring
# up to RECORD_LAG cycles after the model's cycle, so a record within that distance of a host
# write (consumer or restart) may meet the ring before or after it.
ORDER_SLACK = 4
RECORD_LAG = 64
WRITE_SETTLE = 8
DMA_QUEUE = 16              # records a ring's DMA queue holds


def earliest_arrival(record):
    """First cycle after the model's cycle at which a record can reach its ring.

    A bank decides at least 17 cycles after the message's last byte in simulation, and 12 is
    kept. A sequencer decides a packet at its header, before the first message the model goes
    by, so its records may come earlier than the model's cycle.
    """
    if record["kind"] in SEQUENCER_KINDS:
        return record["cycle"] - 16
    if record["kind"] == VALUES["ATK_RK_REFUSED"]:
        return record["cycle"]
    return record["cycle"] + 12


def waits_for_room(record):
    """A record whose source holds it until its FIFO takes it: a sequencer's gap or lost record and
    the sweeper's unmatched record. Such a record never leaves its FIFO to be dropped for a full DMA
    queue, so only a disabled, stopped or full ring drops it. An unmatched record that may have
    either form (inline or swept) keeps the looser rule of the inline form."""
    kind = record["kind"]
    if kind in (VALUES["ATK_RK_GAP"], VALUES["ATK_RK_LOST"]):
        return True
    return kind == VALUES["ATK_RK_UNMATCHED"] and not record.get("variants") \
        and not record["flags"] & flag_bit("ATK_RF_AGED_INLINE")


def ring_outcome(records, size, enable=True, follows=False, moves=(), segments=None,
                 queue_open=()):
    """Predict for each record of one ring whether it is written, dropped or either.

    follows: the host consumer keeps up, so the ring is never full.
    moves: (traffic cycle, consumer index) writes of the host.
    segments: when the ring was stopped by an error, one entry per stop as (producer at the
    stop, traffic cycle of the restart or None). The records accepted before a stop are written
    up to the producer at the stop and the rest are dropped until the restart, which sets the
    reserve index back to that producer.
    queue_open: records that may find the DMA's queue full, which the caller bounds from the
    burst times it saw.

    Returns the records in acceptance order, each as (record, status), where status is
    "written", "dropped" or "either", and the lowest and highest count of records written.
    """
    ordered = sorted(records, key=lambda entry: (entry["cycle"], entry.get("latest", 0)))
    if not enable:
        return [(entry, "dropped") for entry in ordered], (0, 0)
    moves = sorted((int(cycle), int(index)) for cycle, index in moves)
    segments = list(segments or [])
    groups = []
    for entry in ordered:
        if groups and entry["cycle"] <= groups[-1][1] + ORDER_SLACK:
            groups[-1][0].append(entry)
            groups[-1][1] = max(groups[-1][1], entry.get("latest", entry["cycle"]))
        else:
            groups.append([[entry], entry.get("latest", entry["cycle"])])

    result = {}
    reserve = [0, 0]            # lowest and highest reserve index possible
    accepted = [0, 0]           # records accepted while a stop is ahead, lowest and highest
    pending = 0                 # records around the restart that the restarted ring may take
    total = [0, 0]
    stop = segments.pop(0) if segments else None
    for members, latest in groups:
        first = members[0]["cycle"]

        # RESTART
        # The restart sets the reserve index back to the producer at the stop.
        if stop is not None and stop[1] is not None and first > stop[1] + WRITE_SETTLE:
            reserve = [stop[0], stop[0] + pending]
            accepted = [0, 0]
            pending = 0
            stop = segments.pop(0) if segments else None
        if stop is not None and stop[1] is not None and latest >= stop[1] - RECORD_LAG:
            for entry in members:
                result[id(entry)] = "either"
            pending += len(members)
            total[1] += len(members)
            continue

        # CAPACITY
        low_consumer = high_consumer = 0
        for cycle, index in moves:
            if cycle + WRITE_SETTLE < first - RECORD_LAG:
                low_consumer = high_consumer = index
            elif cycle - RECORD_LAG <= latest + WRITE_SETTLE:
                high_consumer = max(high_consumer, index)
        if follows:
            surely = at_most = len(members)
        else:
            surely = max(0, min(len(members), size - (reserve[1] - low_consumer)))
            at_most = max(0, min(len(members), size - (reserve[0] - high_consumer)))
        surely = max(0, surely - sum(1 for entry in members if id(entry) in queue_open))

        # STOP
        # Of the records accepted before a stop, those past the producer at the stop are
        # dropped. The error's cycle is not known, so the reserve index lies between the
        # records written and the records accepted.
        written = [surely, at_most]
        if stop is not None:
            written = [max(0, min(surely, stop[0] - accepted[1])),
                       max(0, min(at_most, stop[0] - accepted[0]))]
            accepted = [accepted[0] + surely, accepted[1] + at_most]
        reserve = [reserve[0] + written[0], reserve[1] + at_most]
        total = [total[0] + written[0], total[1] + written[1]]
        for entry in members:
            if written[0] == len(members):
                result[id(entry)] = "written"
            elif written[1] == 0:
                result[id(entry)] = "dropped"
            else:
                result[id(entry)] = "either"
    return [(entry, result[id(entry)]) for entry in ordered], tuple(total)
