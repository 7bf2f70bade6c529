"""Register addresses of the host view and the configuration write sequence."""

CONTROL = 0x0010
STATUS = 0x0014
STATUS_SNAPSHOT_PENDING = 1 << 2
IRQ_ENABLE = 0x0018
IRQ_CAUSE = 0x001C
SNAPSHOT = 0x0020
SCRATCH = 0x0024
TICK = 0x0030
RESYNC_STEP = 0x0034
SWEEP_INTERVAL = 0x0038
AGING_GUARD = 0x003C
FREE_CELLS = 0x0040
ID = 0x0000
ID_VALUE = 0x41544B46

FEED_CTRL = 0x00
FEED_LINES = 0x04
FEED_CELLS = 0x28
FEED_CELLS_PEAK = 0x2C
FEED_STATUS = 0x30
FEED_STATUS_ABANDONING = 1 << 0

HIST_SELECT = 0x0400
HIST_DATA_LO = 0x0408
HIST_DATA_HI = 0x040C

PORT_COUNTERS = ["FRAMES", "PACKETS", "MESSAGES", "HEARTBEATS", "IGNORED", "MALFORMED",
                 "GROUP_MISS", "MISROUTED", "TRUNCATED", "REFUSED", "NO_TEMPLATE", "JOINED"]
FEED_COUNTERS = ["DELIVERED", "DUPLICATE", "HELD", "GAPS", "LOST", "STALE", "SESSIONS",
                 "REORDER", "LATE_RECOV", "SKEW", "OUT_PACKETS", "OUT_DROP", "OUT_DISCARD"]
BANK_COUNTERS = ["OPS", "MATCHES", "DUPLICATES", "INSERTS", "COMPLETIONS", "AGED",
                 "EVICTED", "STATS_HOLD"]
RING_COUNTERS = ["WRITTEN", "DROPPED", "FILTERED"]


def ring(r, offset):
    return 0x0100 + r * 0x40 + offset


def port(p, offset):
    return 0x0200 + p * 0x10 + offset


def feed(f, offset):
    return 0x1000 + f * 0x40 + offset


def group(g, offset):
    return 0x2000 + g * 0x10 + offset


def template(t, offset):
    return 0x3000 + t * 0x20 + offset


def domain(d, offset):
    return 0x4000 + d * 0x20 + offset


def pair(d, slot):
    return 0x5000 + (d * 4 + slot) * 4


def lines_word(entry):
    return (entry["line_en"] | entry["port_a"] << 4 | entry["port_b"] << 8 | entry["port_r"] << 12
            | entry["lane"] << 16)


def counter_addr(block, index, name):
    if block == "port":
        return 0x8400 + index * 0x80 + PORT_COUNTERS.index(name) * 8
    if block == "feed":
        return 0x9000 + index * 0x80 + FEED_COUNTERS.index(name) * 8
    if block == "bank":
        return 0xA000 + index * 0x40 + BANK_COUNTERS.index(name) * 8
    if block == "ring":
        return 0x8100 + index * 0x20 + RING_COUNTERS.index(name) * 8
    if block == "global":
        return 0x8000
    raise ValueError(block)


def config_writes(cfg):
    """Ordered (addr, data) writes that program every table, then enable."""
    writes = []
    w = writes.append
    w((TICK, cfg.tick))
    w((RESYNC_STEP, cfg.resync_step))
    w((SWEEP_INTERVAL, cfg.sweep_interval))
    w((AGING_GUARD, cfg.aging_guard))

    for index, entry in enumerate(cfg.ports):
        w((port(index, 0x4), entry["byte_time"]))
        w((port(index, 0x0), entry["enable"]))

    for index, entry in enumerate(cfg.groups):
        w((group(index, 0x4), entry["udp"]))
        w((group(index, 0x8), entry["ip"]))
        w((group(index, 0x0), entry["valid"] | entry["port"] << 4 | entry["line"] << 8
           | entry["feed"] << 16))

    for index, entry in enumerate(cfg.templates):
        w((template(index, 0x04), entry["domain"] | entry["slot"] << 8))
        for number, (offset, length) in enumerate(entry["fields"]):
            w((template(index, 0x08 + 4 * number), offset | length << 16))
        w((template(index, 0x00), entry["valid"] | entry["feed"] << 8 | entry["type"] << 16))

    for (number, slot), hist in sorted(cfg.pairmap.items()):
        w((pair(number, slot), 1 | hist << 8))

    for index, entry in enumerate(cfg.domains):
        if not entry["enable"]:
            continue
        w((domain(index, 0x04), entry["members"] | entry["sample_k"] << 8))
        w((domain(index, 0x08), entry["window"]))
        w((domain(index, 0x0C), entry["threshold"]))
        w((domain(index, 0x10), entry["seed"] & 0xFFFFFFFF))
        w((domain(index, 0x14), entry["seed"] >> 32))
        w((domain(index, 0x00), 1))

    for index, entry in enumerate(cfg.feeds):
        if not entry["enable"]:
            continue
        w((feed(index, FEED_LINES), lines_word(entry)))
        w((feed(index, 0x08), entry["window"]))
        w((feed(index, 0x0C), entry["adm_quota"] | entry["out_quota"] << 16))
        w((feed(index, 0x10), entry["start_seq"] & 0xFFFFFFFF))
        w((feed(index, 0x14), entry["start_seq"] >> 32))
        w((feed(index, 0x18), entry["reorder_to"]))
        w((feed(index, 0x1C), entry["recover_to"]))
        w((feed(index, 0x20), entry["silence_to"]))
        if entry.get("drain_to"):
            w((feed(index, 0x24), entry["drain_to"]))
        w((feed(index, 0x00), 1 | entry["out_en"] << 1))

    for index, entry in enumerate(cfg.rings):
        w((ring(index, 0x00), entry["base"] & 0xFFFFFFE0))
        w((ring(index, 0x04), entry["base"] >> 32))
        w((ring(index, 0x08), entry["size_log2"]))
        w((ring(index, 0x0C), entry["enable"]))
    return writes
