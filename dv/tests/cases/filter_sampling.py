"""One-in-2^k sampling of match records, alone and together with a delay threshold.

Domains 0 to 3 take their late copies from feed 1 on port 3, one message every few cycles, so the
order of their matches is the order of the messages. In domain 4 feeds 3 and 4 send frames of the
same layout on ports 1 and 2, so their matches meet the filter in the same cycles. Feed 3's keys
hash to bank 5 and feed 4's to bank 2, and the sampler numbers the records of one cycle in bank
order, so with k = 1 every record of feed 4 is sampled and none of feed 3.

Admission takes the two ports one after the other, so a packet's first messages leave one port a
cycle later than the other's. Each pair packet therefore opens with a 200-byte message without a
template, and its keyed messages arrive after both walkers have caught up. The bank logs must show
the pairs decided in the same cycle, or the case does not test the bank order.

After a quiet gap the host disables domain 1 and enables it again, which restarts its sampler, and
six more matches of the domain follow.
"""

import bank_keys

NEVER = 0xFFFFFFFF
CLOCK_NS = 2.6042
# domain: SAMPLE_K, threshold in tq, matches
DOMAINS = {0: (0, NEVER, 9), 1: (2, NEVER, 18), 2: (31, NEVER, 7), 3: (1, 4000, 12)}
PAIR_DOMAIN = 4
PAIR_PACKETS = 4
PAIR_MESSAGES = 4
SEEDS = {domain: 0xA11CE + domain for domain in range(5)}


def group(port, feed, number):
    return {"port": port, "ip": "239.3.%d.1" % number, "udp": 31000 + number, "feed": feed,
            "line": "A"}


def build():
    groups = [group(0, 0, 0), group(3, 1, 1), group(4, 2, 2), group(1, 3, 3), group(2, 4, 4)]
    feeds = {0: {"lines": ["A"], "port_a": 0}, 1: {"lines": ["A"], "port_a": 3},
             2: {"lines": ["A"], "port_a": 4}, 3: {"lines": ["A"], "port_a": 1},
             4: {"lines": ["A"], "port_a": 2}}
    templates = []
    for domain in DOMAINS:
        templates += [{"feed": 0, "type": 0x41 + domain, "domain": domain, "slot": 0,
                       "fields": [[1, 8]]},
                      {"feed": 1, "type": 0x41 + domain, "domain": domain, "slot": 1,
                       "fields": [[1, 8]]}]
    for feed in (2, 3, 4):
        templates.append({"feed": feed, "type": 0x45, "domain": PAIR_DOMAIN,
                          "slot": 0 if feed == 2 else 1, "fields": [[1, 8]]})

    # SINGLE-PORT DOMAINS
    # Domain 3 alternates delays below and above its threshold.
    packets = []
    seq = {feed: 1 for feed in feeds}
    time_ns = 0.0
    for domain, (_, _, count) in DOMAINS.items():
        keys = ["%04x%012x" % (0x7200 + domain, number) for number in range(count)]
        for start in range(0, count, 3):
            msgs = [{"type": 0x41 + domain, "key": key, "len": 30} for key in keys[start:start + 3]]
            delay = 1500.0 if (start // 3) % 2 else 500.0
            packets.append({"feed": 0, "seq": seq[0], "msgs": msgs,
                            "copies": [{"line": "A", "t": time_ns}]})
            packets.append({"feed": 1, "seq": seq[1], "msgs": msgs,
                            "copies": [{"line": "A", "t": time_ns + delay}]})
            seq[0] += len(msgs)
            seq[1] += len(msgs)
            time_ns += 3000.0

    # SAME-CYCLE PAIRS
    total = PAIR_PACKETS * PAIR_MESSAGES
    keys = {3: bank_keys.keys_in_banks(PAIR_DOMAIN, SEEDS[PAIR_DOMAIN], {5}, total, 0x7303),
            4: bank_keys.keys_in_banks(PAIR_DOMAIN, SEEDS[PAIR_DOMAIN], {2}, total, 0x7304)}
    for number in range(PAIR_PACKETS):
        time_ns += 3000.0
        for feed in (3, 4):
            msgs = [{"type": 0x45, "key": key, "len": 30}
                    for key in keys[feed][number * PAIR_MESSAGES:(number + 1) * PAIR_MESSAGES]]
            packets.append({"feed": 2, "seq": seq[2], "msgs": msgs,
                            "copies": [{"line": "A", "t": time_ns + (feed - 3) * 600.0}]})
            seq[2] += len(msgs)
            filler = [{"type": 0x50, "key": "%016x" % number, "len": 200}]
            packets.append({"feed": feed, "seq": 1 + number * (PAIR_MESSAGES + 1),
                            "msgs": filler + msgs,
                            "copies": [{"line": "A", "t": time_ns + 2000.0}]})

    # SAMPLER RESTART
    restart_ns = time_ns + 10000.0
    keys = ["%04x%012x" % (0x7201, number) for number in range(DOMAINS[1][2], DOMAINS[1][2] + 6)]
    for start in range(0, len(keys), 3):
        msgs = [{"type": 0x42, "key": key, "len": 30} for key in keys[start:start + 3]]
        time_ns = restart_ns + 10000.0 + start * 1000.0
        packets.append({"feed": 0, "seq": seq[0], "msgs": msgs, "copies": [{"line": "A", "t": time_ns}]})
        packets.append({"feed": 1, "seq": seq[1], "msgs": msgs,
                        "copies": [{"line": "A", "t": time_ns + 500.0}]})
        seq[0] += len(msgs)
        seq[1] += len(msgs)
    restart_cycle = int(restart_ns / CLOCK_NS)

    domains = {domain: {"members": 3, "window_ns": 4000, "seed": SEEDS[domain],
                        "sample_k": sample_k, "threshold_tq": threshold}
               for domain, (sample_k, threshold, _) in DOMAINS.items()}
    domains[PAIR_DOMAIN] = {"members": 3, "window_ns": 4000, "seed": SEEDS[PAIR_DOMAIN],
                            "sample_k": 1, "threshold_tq": NEVER}
    return {
        "name": "filter_sampling",
        "build": "large",
        "seed": 16,
        "config": {
            "groups": groups, "feeds": feeds, "templates": templates, "domains": domains,
            "rings": {0: {"size_log2": 8}},
            "sampler_restarts": [[restart_cycle, 1]],
        },
        "during": [{"cycle": restart_cycle, "op": "write", "addr": 0x4020, "data": 0},
                   {"cycle": restart_cycle, "op": "write", "addr": 0x4020, "data": 1}],
        "packets": packets,
        "extra_counters": [["ring", "FILTERED"]],
        "coincidence": {"banks": [2, 5], "need": 2, "min_cycles": total},
    }
