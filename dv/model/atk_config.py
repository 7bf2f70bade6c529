"""Build parameters, field layouts from atk_defs.vh and configuration tables."""

import ipaddress
import os
import re

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

BUILDS = {
    "large": dict(NUM_PORTS=8, DATA_W=128, NUM_FEEDS=32, NUM_BANKS=8,
                  NUM_BUCKETS=2048, NUM_WAYS=4, NUM_DOMAINS=64,
                  NUM_TEMPLATES=64, NUM_CELLS=1024, NUM_BUF_BANKS=16,
                  NUM_HISTS=64),
    "small": dict(NUM_PORTS=4, DATA_W=64, NUM_FEEDS=8, NUM_BANKS=4,
                  NUM_BUCKETS=512, NUM_WAYS=4, NUM_DOMAINS=16,
                  NUM_TEMPLATES=16, NUM_CELLS=256, NUM_BUF_BANKS=8,
                  NUM_HISTS=64),
}

LINES = {"A": 0, "B": 1, "R": 2}
CELL_BYTES = 256
TICK_RESET = 0x00029AAB


def parse_defs(path=None):
    """Return {name: (hi, lo)} for bit fields and {name: int} for values."""
    path = path or os.path.join(ROOT, "rtl", "atk_defs.vh")
    fields, values = {}, {}
    pattern = re.compile(r"`define\s+(ATK_\w+)\s+([^\s/]+)")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            name, text = match.groups()
            if re.fullmatch(r"\d+:\d+", text):
                hi, lo = (int(x) for x in text.split(":"))
                fields[name] = (hi, lo)
            elif re.fullmatch(r"\d+", text):
                values[name] = int(text)
                fields.setdefault(name, (int(text), int(text)))
            elif re.fullmatch(r"\d+'[dhb][0-9a-fA-F]+", text):
                width, rest = text.split("'")
                base = {"d": 10, "h": 16, "b": 2}[rest[0]]
                values[name] = int(rest[1:], base)
    return fields, values


FIELDS, VALUES = parse_defs()


def put(word, name, value):
    hi, lo = FIELDS[name]
    width = hi - lo + 1
    value = int(value)
    if value < 0 or value >= (1 << width):
        raise ValueError("%s = %d does not fit %d bits" % (name, value, width))
    return word | (value << lo)


def get(word, name):
    hi, lo = FIELDS[name]
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def width_of(name):
    return VALUES[name]


def ns_to_q16(value_ns):
    return int(round(float(value_ns) * 65536)) & ((1 << 64) - 1)


def ns_to_tq(value_ns):
    return int(round(float(value_ns) * 4))


class Config:
    """Scenario configuration in the units the hardware uses."""

    def __init__(self, build, spec):
        self.build = build
        self.params = BUILDS[build]
        self.num_ports = self.params["NUM_PORTS"]
        self.num_feeds = self.params["NUM_FEEDS"]
        self.num_banks = self.params["NUM_BANKS"]
        self.num_buckets = self.params["NUM_BUCKETS"]
        self.num_ways = self.params["NUM_WAYS"]
        self.num_domains = self.params["NUM_DOMAINS"]
        self.num_templates = self.params["NUM_TEMPLATES"]
        self.num_cells = self.params["NUM_CELLS"]
        self.data_bytes = self.params["DATA_W"] // 8
        default_byte_ns = 0.32 if build == "large" else 0.8
        self.tick = int(spec.get("tick", TICK_RESET))
        self.resync_step = int(spec.get("resync_step_ns", 1000000))
        self.sweep_interval = int(spec.get("sweep_interval", 16))
        self.aging_guard = int(spec.get("aging_guard_tq", 0x1800))

        # PORTS
        self.ports = []
        port_spec = spec.get("ports", {})
        for port in range(self.num_ports):
            entry = port_spec.get(port, port_spec.get(str(port), {}))
            byte_ns = float(entry.get("byte_time_ns", default_byte_ns))
            # wire_byte_ns paces the port's frames in the MAC model, for a port slower than the build's.
            self.ports.append(dict(enable=int(entry.get("enable", 1)),
                                   byte_time=int(round(byte_ns * 65536)),
                                   wire_tenth_ps=int(round(float(entry.get("wire_byte_ns", 0)) * 10000))))

        # GROUPS
        self.groups = []
        for entry in spec.get("groups", []):
            self.groups.append(dict(
                valid=1, port=int(entry["port"]), line=LINES[entry["line"]],
                feed=int(entry["feed"]), udp=int(entry["udp"]),
                ip=int(ipaddress.IPv4Address(entry["ip"]))))
        assert len(self.groups) <= 64

        # FEEDS
        self.feeds = []
        feed_spec = spec.get("feeds", {})
        for feed in range(self.num_feeds):
            entry = feed_spec.get(feed, feed_spec.get(str(feed)))
            if entry is None:
                self.feeds.append(dict(enable=0, line_en=0, port_a=0, port_b=0,
                                       port_r=0, lane=feed % self.num_ports,
                                       out_en=0, window=0, adm_quota=0,
                                       out_quota=0, start_seq=0, reorder_to=0,
                                       recover_to=0, silence_to=0, drain_to=0))
                continue
            lines = entry.get("lines", ["A", "B"])
            line_en = sum(1 << LINES[line] for line in lines)
            self.feeds.append(dict(
                enable=int(entry.get("enable", 1)), line_en=line_en,
                port_a=int(entry.get("port_a", 0)),
                port_b=int(entry.get("port_b", 0)),
                port_r=int(entry.get("port_r", 0)),
                lane=int(entry.get("lane", feed % self.num_ports)),
                out_en=int(entry.get("out_en", 1)),
                window=int(entry.get("window", 0)),
                adm_quota=int(entry.get("adm_quota", self.num_cells)),
                out_quota=int(entry.get("out_quota", self.num_cells)),
                start_seq=int(entry.get("start_seq", 1)),
                reorder_to=int(entry.get("reorder_to_ns", 0)),
                recover_to=int(entry.get("recover_to_ns", 0)),
                silence_to=int(entry.get("silence_to_ns", 0)),
                drain_to=int(entry.get("drain_to_ns", 0))))

        # TEMPLATES
        self.templates = []
        for entry in spec.get("templates", []):
            fields = [tuple(int(x) for x in f) for f in entry.get("fields", [])]
            fields += [(0, 0)] * (4 - len(fields))
            assert sum(length for _, length in fields) <= 32
            self.templates.append(dict(
                valid=1, feed=int(entry["feed"]), type=int(entry["type"]),
                domain=int(entry["domain"]), slot=int(entry["slot"]),
                fields=fields))
        assert len(self.templates) <= self.num_templates

        # DOMAINS
        self.domains = []
        domain_spec = spec.get("domains", {})
        for domain in range(self.num_domains):
            entry = domain_spec.get(domain, domain_spec.get(str(domain)))
            if entry is None:
                self.domains.append(dict(enable=0, members=0, sample_k=31,
                                         window=0, threshold=0, seed=0))
                continue
            window = entry.get("window_tq")
            if window is None:
                window = ns_to_tq(entry.get("window_ns", 1000))
            self.domains.append(dict(
                enable=int(entry.get("enable", 1)),
                members=int(entry["members"]),
                sample_k=int(entry.get("sample_k", 31)),
                window=int(window),
                threshold=int(entry.get("threshold_tq", 0)),
                seed=int(entry.get("seed", 0))))

        # Traffic cycles at which the host disables a domain and enables it again.
        self.sampler_restarts = [(int(cycle), int(domain))
                                 for cycle, domain in spec.get("sampler_restarts", [])]

        # PAIR MAP
        self.pairmap = {}
        for entry in spec.get("pairmap", []):
            self.pairmap[(int(entry["domain"]), int(entry["slot"]))] = int(entry["hist"])

        # RINGS
        ring_spec = spec.get("rings", {})
        self.rings = []
        for ring in range(4):
            entry = ring_spec.get(ring, ring_spec.get(str(ring), {}))
            self.rings.append(dict(
                base=int(entry.get("base", 0x1000_0000 + ring * 0x0100_0000)),
                size_log2=int(entry.get("size_log2", 12)),
                enable=int(entry.get("enable", 1))))

    # TABLE ENTRIES AS FLAT WORDS
    def group_word(self, entry):
        word = 0
        word = put(word, "ATK_GT_VALID", entry["valid"])
        word = put(word, "ATK_GT_PORT", entry["port"])
        word = put(word, "ATK_GT_LINE", entry["line"])
        word = put(word, "ATK_GT_FEED", entry["feed"])
        word = put(word, "ATK_GT_UDP", entry["udp"])
        word = put(word, "ATK_GT_IP", entry["ip"])
        return word

    def feed_word(self, entry):
        word = 0
        for key, name in (("enable", "ATK_FT_ENABLE"), ("line_en", "ATK_FT_LINE_EN"),
                          ("port_a", "ATK_FT_PORT_A"), ("port_b", "ATK_FT_PORT_B"),
                          ("port_r", "ATK_FT_PORT_R"), ("lane", "ATK_FT_LANE"),
                          ("out_en", "ATK_FT_OUT_EN"), ("window", "ATK_FT_WINDOW"),
                          ("adm_quota", "ATK_FT_ADM_QUOTA"),
                          ("out_quota", "ATK_FT_OUT_QUOTA"),
                          ("start_seq", "ATK_FT_START_SEQ"),
                          ("reorder_to", "ATK_FT_REORDER_TO"),
                          ("recover_to", "ATK_FT_RECOVER_TO"),
                          ("silence_to", "ATK_FT_SILENCE_TO"), ("drain_to", "ATK_FT_DRAIN_TO")):
            # The drain time field may be absent from an older atk_defs.vh only while it is unused.
            if name not in FIELDS and key == "drain_to" and not entry[key]:
                continue
            word = put(word, name, entry[key])
        return word

    def template_word(self, entry):
        word = 0
        word = put(word, "ATK_TT_VALID", entry["valid"])
        word = put(word, "ATK_TT_FEED", entry["feed"])
        word = put(word, "ATK_TT_TYPE", entry["type"])
        word = put(word, "ATK_TT_DOMAIN", entry["domain"])
        word = put(word, "ATK_TT_SLOT", entry["slot"])
        for index, (offset, length) in enumerate(entry["fields"]):
            word = put(word, "ATK_TT_OFF%d" % index, offset)
            word = put(word, "ATK_TT_LEN%d" % index, length)
        return word

    def domain_word(self, entry):
        word = 0
        word = put(word, "ATK_DT_ENABLE", entry["enable"])
        word = put(word, "ATK_DT_MEMBERS", entry["members"])
        word = put(word, "ATK_DT_SAMPLE_K", entry["sample_k"])
        word = put(word, "ATK_DT_WINDOW", entry["window"])
        word = put(word, "ATK_DT_THRESHOLD", entry["threshold"])
        word = put(word, "ATK_DT_SEED", entry["seed"])
        return word

    def port_word(self, entry):
        word = put(0, "ATK_PT_ENABLE", entry["enable"])
        return put(word, "ATK_PT_BYTE_TIME", entry["byte_time"])

    def template_match(self, feed, msg_type):
        for index, entry in enumerate(self.templates):
            if entry["valid"] and entry["feed"] == feed and entry["type"] == msg_type:
                return index, entry
        return None, None

    def group_match(self, port, ip, udp):
        for entry in self.groups:
            if entry["valid"] and entry["port"] == port and entry["ip"] == ip \
                    and entry["udp"] == udp:
                return entry
        return None

    def feed_port(self, feed, line):
        entry = self.feeds[feed]
        return (entry["port_a"], entry["port_b"], entry["port_r"])[line]
