#!/usr/bin/env python3
"""Run one scenario end to end: pcap, header cross-check, model, simulation, comparison."""

import argparse
import collections
import json
import os
import shlex
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import atk_config  # noqa: E402
import atk_model  # noqa: E402
import atk_pcap_gen  # noqa: E402
import atk_regs  # noqa: E402
from scapy.utils import RawPcapReader  # noqa: E402

OP = dict(end=0x00, write=0x01, read_check=0x02, read_log=0x03, wait=0x04, poll=0x05,
          go=0x06, drain=0x07, reset=0x08, axi_error=0x09, reset_probe=0x0A,
          write_error=0x0B, wait_done=0x0C, init_seen=0x0D)

CLOCK_NS = 2.6042


class Failures:
    def __init__(self):
        self.items = []

    def add(self, text):
        self.items.append(text)
        print("MISMATCH: " + text)


# HEADER CROSS-CHECK
def tshark_check(pcap_path, side, failures):
    tshark = shutil.which("tshark")
    if tshark is None:
        failures.add("tshark is not installed, so the pcap header check cannot run")
        return
    fields = ["frame.number", "vlan.id", "ieee8021ad.id", "ip.dst", "udp.dstport", "udp.length", "ip.len",
              "ip.checksum.status"]
    command = [tshark, "-n", "-r", pcap_path, "-o", "ip.check_checksum:TRUE", "-T", "fields",
               "-E", "separator=;", "-E", "occurrence=a", "-E", "aggregator=,"]
    for name in fields:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        failures.add("tshark failed: " + result.stderr.strip()[:200])
        return
    lines = [line.split(";") for line in result.stdout.splitlines()]
    if len(lines) != len(side):
        failures.add("tshark saw %d frames, generator wrote %d" % (len(lines), len(side)))
        return
    checked = 0
    for row, frame in zip(lines, side):
        intent = frame["intent"]
        if intent["fault"] in ("not_ipv4", "three_tags", "bad_version", "bad_ihl",
                               "short_payload") or intent["truncated"]:
            continue
        number, vlan, outer, dst_ip, dst_udp, udp_len, ip_len, checksum = row
        vlans = len([v for v in (vlan + "," + outer).split(",") if v])
        problems = []
        if vlans != intent["vlans"]:
            problems.append("vlan tags %d, intended %d" % (vlans, intent["vlans"]))
        if dst_ip != intent["dst_ip"]:
            problems.append("ip.dst %s, intended %s" % (dst_ip, intent["dst_ip"]))
        if intent["fault"] in ("not_udp", "fragment"):
            checked += 1
            continue
        if dst_udp != str(intent["dst_udp"]):
            problems.append("udp.dstport %s, intended %s" % (dst_udp, intent["dst_udp"]))
        if intent["fault"] != "udp_len_mismatch" and udp_len != str(intent["udp_len"]):
            problems.append("udp.length %s, intended %s" % (udp_len, intent["udp_len"]))
        if ip_len != str(intent["ip_len"]):
            problems.append("ip.len %s, intended %s" % (ip_len, intent["ip_len"]))
        want_status = "0" if intent["fault"] == "bad_checksum" else "1"
        if checksum.split(",")[0] != want_status:
            problems.append("ip.checksum.status %s, intended %s" % (checksum, want_status))
        if problems:
            failures.add("frame %s: %s" % (number, ", ".join(problems)))
        checked += 1
    print("tshark: %d of %d frames cross-checked" % (checked, len(side)))


# TESTBENCH INPUT FILES
def write_hex(path, words, digits):
    with open(path, "w") as handle:
        handle.write("%0*x\n" % (digits, len(words)))
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def port_files(cfg, frames, outdir):
    width = cfg.data_bytes
    per_port = collections.defaultdict(list)
    for frame in frames:
        raw = frame["raw"]
        for index, cycle in enumerate(frame["beat_cycles"]):
            chunk = raw[index * width: (index + 1) * width]
            last = index == len(frame["beat_cycles"]) - 1
            word = int.from_bytes(chunk, "little")
            word |= ((1 << len(chunk)) - 1) << 128
            word |= int(last) << 144
            word |= int(index == 0) << 145
            word |= (frame["sof"] if index == 0 else 0) << 146
            word |= (cycle & 0xFFFFFFFF) << 210
            word |= (frame.get("phase", 0) & 0xFF) << 242
            per_port[frame["port"]].append(word)
    for port in range(cfg.num_ports):
        write_hex(os.path.join(outdir, "port%d.hex" % port), per_port[port], 64)
    return {port: len(words) for port, words in per_port.items()}


def expect_files(cfg, model, outdir):
    total = 0
    for feed in range(cfg.num_feeds):
        words = []
        for beat in model.stream_beats(feed):
            word = beat["data"] | beat["keep"] << 128 | beat["last"] << 144
            word |= beat["first"] << 145 | beat["tuser"] << 146
            words.append(word)
        total += len(words)
        write_hex(os.path.join(outdir, "exp_feed%d.hex" % feed), words, 64)
    return total


def hold_file(scenario, outdir):
    words = []
    for hold in scenario.get("sink_holds", []):
        feed, start, length = int(hold["feed"]), int(hold["from_cycle"]), int(hold["cycles"])
        assert feed < 256 and start < 1 << 28 and length < 1 << 28
        words.append(feed << 56 | start << 28 | length)
    assert len(words) <= 64
    write_hex(os.path.join(outdir, "sinks.hex"), words, 16)


def expand_traffic(scenario):
    """Turn each compact traffic entry into packets with their own keys."""
    for entry in scenario.get("traffic", []):
        msgs, length = int(entry["msgs"]), int(entry.get("len", 24))
        interval, start = float(entry["interval_ns"]), float(entry.get("start_ns", 0))
        seq = int(entry.get("seq", 1))
        label = int(entry.get("keys", entry["feed"]))
        for index in range(int(entry["packets"])):
            keys = [{"type": int(entry.get("type", 0x41)), "len": length,
                     "key": "%04x%06x%06x" % (label, index, number)} for number in range(msgs)]
            base = start + index * interval
            copies = [dict(copy, t=base + float(copy.get("t", 0))) for copy in entry["copies"]]
            scenario.setdefault("packets", []).append(
                {"feed": int(entry["feed"]), "seq": seq + index * msgs, "msgs": keys,
                 "copies": copies})


def command_list(scenario, cfg, model, frames):
    commands = []

    def add(op, addr=0, data=0):
        commands.append(OP[op] << 56 | (addr & 0xFFFF) << 32 | (data & 0xFFFFFFFF))

    def configure():
        add("read_check", atk_regs.ID, atk_regs.ID_VALUE)
        for addr, data in atk_regs.config_writes(cfg):
            add("write", addr, data)
        add("poll", atk_regs.STATUS, 1)
        add("write", atk_regs.CONTROL, 1)
        add("init_seen")

    for burst in scenario.get("axi_errors", []):
        add("axi_error", 0, int(burst))
    for addr, data in scenario.get("early_writes", []):
        add("write", addr, data)

    phases = sorted({frame.get("phase", 0) for frame in frames}) or [0]
    final_phase = phases[-1]
    reset = scenario.get("reset", {})
    for phase in phases:
        if phase == phases[0]:
            configure()
            add("go")
        else:
            # Frames due at once are offered from the first cycle after reset.
            add("go")
            configure()
        if phase != final_phase:
            add("wait", 0, int(reset.get("after_cycles", 2000)))
            add("reset_probe" if reset.get("probe", True) else "reset", 0,
                int(reset.get("cycles", 4)))
    # Feed CTRL writes at traffic cycles, each taking effect a few cycles after its wait.
    position = 0
    for entry in scenario.get("feed_control", []):
        add("wait", 0, max(int(entry["cycle"]) - position, 1))
        add("write", atk_regs.feed(int(entry["feed"]), 0x00), int(entry["ctrl"]))
        position = int(entry["cycle"])
    for addr, data in scenario.get("late_writes", []):
        add("write", addr, data)
    add("wait_done", 0, 16)

    # Aging of every leftover entry must be over before the counters are read.
    longest = max([d["window"] for d in cfg.domains if d["enable"]] + [0]) + cfg.aging_guard
    longest = max([longest] + [4 * (f["reorder_to"] + f["recover_to"]) for f in cfg.feeds
                               if f["enable"]])
    age_cycles = int(longest / 4 / CLOCK_NS) + 2 * cfg.num_buckets * 2 + 500
    add("wait", 0, int(scenario.get("age_cycles", age_cycles)))
    add("drain", 0, 2000)

    for addr, data in scenario.get("final_checks", []):
        add("read_check", addr, data)

    # COUNTERS AND HISTOGRAMS
    add("write", atk_regs.SNAPSHOT, 1)
    for key in counter_keys(cfg, scenario):
        addr = atk_regs.counter_addr(key[0], key[1], key[2])
        add("read_log", addr)
        add("read_log", addr + 4)
    for hist in hist_ids(cfg):
        for word in range(68):
            add("write", atk_regs.HIST_SELECT, word | hist << 8)
            add("read_log", atk_regs.HIST_DATA_LO)
            add("read_log", atk_regs.HIST_DATA_HI)
    return commands, final_phase


def used_ports(cfg):
    ports = set()
    for feed in cfg.feeds:
        if feed["enable"]:
            ports |= {feed["port_a"], feed["port_b"], feed["port_r"]}
    return sorted(ports)


def counter_keys(cfg, scenario):
    keys = []
    for port in used_ports(cfg):
        keys += [("port", port, name) for name in atk_regs.PORT_COUNTERS]
    for feed, entry in enumerate(cfg.feeds):
        if entry["enable"]:
            keys += [("feed", feed, name) for name in atk_regs.FEED_COUNTERS]
    for bank in range(cfg.num_banks):
        keys += [("bank", bank, name) for name in atk_regs.BANK_COUNTERS]
    for ring in range(4):
        keys += [("ring", ring, name) for name in atk_regs.RING_COUNTERS]
    return keys


def hist_ids(cfg):
    hists = sorted(set(cfg.pairmap.values()))
    skews = [64 + feed for feed, entry in enumerate(cfg.feeds) if entry["enable"]]
    return hists + skews


# Counters the model predicts. Others are read and printed but not compared.
COMPARED_COUNTERS = {
    "port": ("FRAMES", "PACKETS", "MESSAGES", "HEARTBEATS", "IGNORED", "MALFORMED",
             "GROUP_MISS", "MISROUTED", "TRUNCATED", "REFUSED", "NO_TEMPLATE", "JOINED"),
    "feed": ("DELIVERED", "DUPLICATE", "GAPS", "LOST", "STALE", "SESSIONS", "SKEW",
             "OUT_PACKETS"),
    "bank": ("OPS", "MATCHES", "DUPLICATES", "INSERTS", "COMPLETIONS", "AGED", "EVICTED"),
    "ring": ("WRITTEN", "DROPPED"),
}


# SIMULATION
def sim_build(build, jobs):
    level = os.environ.get("ATK_SIM_OPT", "-O0")
    objdir = os.path.join(ROOT, "build", "dv", "obj_%s_%s" % (build, level.lstrip("-")))
    binary = os.path.join(objdir, "Vtb")
    flist = os.path.join(ROOT, "dv", "tb", "tb_atk_fh_%s.f" % build)
    sources = [os.path.join(ROOT, "dv", "tb", "tb_atk_fh.sv"), flist]
    rtl = os.path.join(ROOT, "rtl")
    sources += [os.path.join(rtl, name) for name in os.listdir(rtl)]
    if os.path.exists(binary) and (os.environ.get("ATK_SIM_REUSE") or all(
            os.path.getmtime(binary) > os.path.getmtime(s) for s in sources)):
        return binary, None
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "--top-module", "tb", "-j", str(jobs), "-Mdir", objdir, "-f", flist]
    # The C++ of the large build is tens of megabytes, so it is compiled lightly unless asked.
    command += ["-MAKEFLAGS", "OPT_FAST=%s OPT_SLOW=%s OPT_GLOBAL=%s" % (level, level, level)]
    print("build: " + " ".join(command))
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return None, result.stdout[-4000:] + result.stderr[-4000:]
    print("build took %.0f s" % (time.time() - start))
    return binary, None


def sim_run(args, scenario, outdir, build, final_phase):
    seed = int(args.seed if args.seed is not None else scenario.get("seed", 1))
    plusargs = ["+dir=%s" % outdir, "+seed=%d" % seed,
                "+max_cycles=%d" % int(scenario.get("max_cycles", 2000000)),
                "+sink_stall=%d" % int(scenario.get("sink_stall", 20)),
                "+mem_ready=%d" % int(scenario.get("mem_ready", 70)),
                "+mem_delay=%d" % int(scenario.get("mem_delay", 40)),
                "+allow_stall=%d" % int(scenario.get("allow_stall", 0)),
                "+final_phase=%d" % final_phase]
    if args.sim_cmd:
        flist = "dv/tb/tb_atk_fh_%s.f" % build
        command = shlex.split(args.sim_cmd.format(flist=flist, seed=seed, build=build))
        command += plusargs
    else:
        binary, error = sim_build(build, args.jobs)
        if binary is None:
            print(error)
            return None, "simulation build failed"
        command = [binary] + plusargs + ["+verilator+seed+%d" % seed,
                                         "+verilator+rand+reset+2",
                                         "+verilator+error+limit+1000"]
    print("run: " + " ".join(command))
    start = time.time()
    with open(os.path.join(outdir, "sim.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    print("simulation took %.0f s, exit %d" % (time.time() - start, result.returncode))
    with open(os.path.join(outdir, "sim.log")) as log:
        text = log.read()
    return text, None


# COMPARISON
def read_rings(cfg, outdir, final_phase, failures):
    beats = collections.defaultdict(dict)
    responses = {}
    path = os.path.join(outdir, "mem.log")
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or int(parts[1]) != final_phase:
                continue
            if parts[0] == "W":
                burst, addr, data = int(parts[2]), int(parts[3], 16), int(parts[4], 16)
                beats[burst][addr] = data
            elif parts[0] == "B":
                responses[int(parts[2])] = int(parts[3])
    slots = {}
    records = [[] for _ in range(4)]
    for burst, writes in beats.items():
        if responses.get(burst) != 0:
            continue
        for addr, data in writes.items():
            for ring, entry in enumerate(cfg.rings):
                size = 32 << entry["size_log2"]
                if entry["base"] <= addr < entry["base"] + size:
                    slot = (addr - entry["base"]) // 32
                    half = ((addr - entry["base"]) % 32) // 16
                    slots.setdefault((ring, slot), {})
                    if half in slots[(ring, slot)]:
                        failures.add("ring %d slot %d written twice" % (ring, slot))
                    slots[(ring, slot)][half] = data
                    break
            else:
                failures.add("m_axi write at %x is outside every ring" % addr)
    for (ring, slot), halves in sorted(slots.items()):
        if len(halves) != 2:
            failures.add("ring %d slot %d has only half a record" % (ring, slot))
            continue
        records[ring].append(halves[0] | halves[1] << 128)
    return records


def compare_records(cfg, model, hw_rings, failures, allow_drop):
    for ring in range(4):
        want = collections.Counter(atk_model.record_key(dict(
            {name: 0 for name in atk_model.RECORD_FIELDS}, **rec)) for rec in model.rings[ring])
        got = collections.Counter(atk_model.record_key(atk_model.decode_record(value))
                                  for value in hw_rings[ring])
        capacity = 1 << cfg.rings[ring]["size_log2"]
        if sum(want.values()) > capacity or allow_drop:
            extra = got - want
            if extra:
                failures.add("ring %d: %d records the model does not have, first %s"
                             % (ring, sum(extra.values()), list(extra)[0]))
            continue
        missing = want - got
        extra = got - want
        for key in list(missing)[:4]:
            failures.add("ring %d: missing record %s" % (ring, dict(key)))
        for key in list(extra)[:4]:
            failures.add("ring %d: unexpected record %s" % (ring, dict(key)))
        if missing or extra:
            failures.add("ring %d: %d missing, %d unexpected, %d expected" % (
                ring, sum(missing.values()), sum(extra.values()), sum(want.values())))
        else:
            print("ring %d: %d records match" % (ring, sum(want.values())))


def read_csr(outdir, final_phase):
    values = []
    with open(os.path.join(outdir, "csr.log")) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "R" and int(parts[1]) == final_phase:
                values.append((int(parts[2], 16), int(parts[3], 16)))
    return values


def compare_counters(cfg, scenario, model, csr_values, failures):
    keys = counter_keys(cfg, scenario)
    counters = {}
    position = 0
    for key in keys:
        if position + 1 >= len(csr_values):
            failures.add("counter reads missing from %s on" % (key,))
            return
        low, high = csr_values[position][1], csr_values[position + 1][1]
        counters[key] = low | (high & 0xFFFF) << 32
        position += 2
    compared = 0
    skip = set(tuple(k) for k in scenario.get("uncompared_counters", []))
    for key, value in counters.items():
        # A held sink must cost no output drop, which the model never predicts.
        names = COMPARED_COUNTERS[key[0]]
        if key[0] == "feed" and scenario.get("sink_holds"):
            names += ("OUT_DROP",)
        if key[0] == "feed" and scenario.get("reorder_counters"):
            names += ("HELD", "REORDER", "LATE_RECOV")
        if key[2] not in names or (key[0], key[2]) in skip:
            continue
        if key[0] == "ring" and scenario.get("axi_errors"):
            continue
        want = model.counters.get(key, 0)
        compared += 1
        if value != want:
            failures.add("counter %s %d %s = %d, model %d" % (key[0], key[1], key[2], value,
                                                             want))
    print("counters: %d compared" % compared)

    hist_values = csr_values[position:]
    for index, hist in enumerate(hist_ids(cfg)):
        words = []
        for word in range(68):
            slot = (index * 68 + word) * 2
            if slot + 1 >= len(hist_values):
                failures.add("histogram reads missing")
                return
            words.append(hist_values[slot][1] | hist_values[slot + 1][1] << 32)
        skew = hist >= 64
        samples = model.skew_hist[hist - 64] if skew else model.join_hist[hist]
        want = atk_model.histogram_words(samples, skew)
        names = ["bin %d" % n for n in range(64)] + ["count", "minimum", "maximum", "sum"]
        wrong = [(names[n], words[n], want[n]) for n in range(68) if words[n] != want[n]]
        if wrong:
            failures.add("histogram %d: %d words differ, first %s = %d, model %d"
                         % (hist, len(wrong), *wrong[0]))
    print("histograms: %d compared" % len(hist_ids(cfg)))


def latency_measure(cfg, model, outdir, sim_text, failures):
    """Cycles from the late copy's last beat to the bank's match decision."""
    go_cycles = [int(line.split()[3].rstrip(",")) for line in sim_text.splitlines()
                 if line.startswith("go at cycle")]
    if not go_cycles:
        failures.add("latency: no traffic start in the simulation log")
        return
    go_cycle = go_cycles[-1]
    decided = {}
    for bank in range(cfg.num_banks):
        path = os.path.join(outdir, "bank%d.log" % bank)
        if not os.path.exists(path):
            failures.add("latency: bank %d wrote no decision log" % bank)
            return
        with open(path) as handle:
            for line in handle:
                cycle, data = line.split()
                fields = atk_model.decode_record(int(data, 16))
                decided.setdefault((fields["fp"], fields["domain"]), int(cycle))
    latencies = []
    for match in model.matches:
        cycle = decided.get((match["fp"], match["domain"]))
        if cycle is None:
            failures.add("latency: no decision seen for fp %012x" % match["fp"])
            return
        # The MAC presents a beat one cycle after its due cycle.
        latencies.append(cycle - (go_cycle + match["cycle"] + 1))
    if not latencies:
        return
    over = sum(1 for value in latencies if value > 32)
    latencies.sort()
    print("latency: %d matches, median %d, max %d cycles, %d over 32" % (
        len(latencies), latencies[len(latencies) // 2], latencies[-1], over))
    if over:
        failures.add("latency: %d of %d matches decided later than 32 cycles (max %d)"
                     % (over, len(latencies), latencies[-1]))


def stream_timing(scenario, cfg, model, frames, outdir, sim_text, final_phase, failures):
    """Start latency of every streamed packet, and its worst case per feed during each hold."""
    go_cycles = [int(line.split()[3].rstrip(",")) for line in sim_text.splitlines()
                 if line.startswith("go at cycle")]
    if not go_cycles:
        failures.add("stream timing: no traffic start in the simulation log")
        return
    go_cycle = go_cycles[-1]
    bound = int(scenario.get("start_bound", 324))

    # The MAC presents a beat one cycle after its due cycle, so completion is taken at the
    # earliest last beat among the copies of a payload, which can only lengthen a latency.
    arrival = {}
    for frame in frames:
        if frame["phase"] != final_phase:
            continue
        parsed = atk_model.parse_frame(cfg, frame)
        if parsed.feed is None or not parsed.payload:
            continue
        key = (parsed.feed, bytes(parsed.payload))
        cycle = go_cycle + frame["beat_cycles"][-1] + 1
        arrival[key] = min(arrival.get(key, cycle), cycle)

    packets = collections.defaultdict(list)
    holds = collections.defaultdict(list)
    with open(os.path.join(outdir, "stream.log")) as handle:
        for line in handle:
            parts = line.split()
            if not parts or int(parts[1]) != final_phase:
                continue
            if parts[0] == "P":
                packets[int(parts[2])].append((int(parts[4]), int(parts[5])))
            elif parts[0] == "H" and parts[4] == "start":
                holds[int(parts[2])].append([int(parts[3]), None, 0])
            elif parts[0] == "H" and holds[int(parts[2])]:
                holds[int(parts[2])][-1][1:] = [int(parts[3]), int(parts[5])]
    windows = [(feed, start, end) for feed, spans in holds.items() for start, end, _ in spans]
    for hold in scenario.get("sink_holds", []):
        spans = holds.get(int(hold["feed"]), [])
        if not spans or spans[0][1] is None:
            failures.add("feed %d: hold window never opened or never closed" % hold["feed"])
            return
        if spans[0][2] == 0:
            failures.add("feed %d: no packet was offered while its sink held tready low"
                         % hold["feed"])

    for feed in range(cfg.num_feeds):
        if not model.streams[feed]:
            continue
        seen = packets.get(feed, [])
        if len(seen) != len(model.streams[feed]):
            failures.add("stream timing: feed %d streamed %d packets, model %d"
                         % (feed, len(seen), len(model.streams[feed])))
            continue
        worst, worst_held, during = 0, 0, 0
        previous_end = None
        for packet, (start, end) in zip(model.streams[feed], seen):
            ready = arrival.get((feed, bytes(packet["payload"])))
            if ready is None:
                failures.add("stream timing: feed %d has a packet with no source frame" % feed)
                break
            if previous_end is not None:
                ready = max(ready, previous_end + 1)
            latency = start - ready
            worst = max(worst, latency)
            if any(other != feed and low <= ready < high for other, low, high in windows):
                during += 1
                worst_held = max(worst_held, latency)
            previous_end = end
        held = any(other == feed for other, _, _ in windows)
        print("feed %d: %d packets, worst start latency %d cycles, %d while another sink held"
              " (worst %d)%s" % (feed, len(seen), worst, during, worst_held,
                                 ", own sink held" if held else ""))
        if worst_held > bound:
            failures.add("feed %d: start latency %d cycles while another sink held, bound %d"
                         % (feed, worst_held, bound))
    if windows and not any(
            feed not in holds and packets.get(feed) for feed in range(cfg.num_feeds)):
        failures.add("stream timing: no other feed streamed while a sink held")


def write_model_summary(model, outdir):
    report = dict(matches=len(model.matches))
    with open(os.path.join(outdir, "model_summary.json"), "w") as handle:
        json.dump(dict(report, counters={"%s.%d.%s" % k: v for k, v in model.counters.items()},
                       rings=[len(r) for r in model.rings]), handle, indent=1)


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("--out", help="output folder (default build/dv/run/<name>)")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--build", choices=sorted(atk_config.BUILDS),
                        help="run on this build whatever the scenario names")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2)))
    parser.add_argument("--sim-cmd", default=os.environ.get("ATK_SIM_CMD", ""),
                        help="simulator command template with {flist}, {seed}, {build}")
    parser.add_argument("--model-only", action="store_true")
    parser.add_argument("--compare-only", action="store_true",
                        help="compare the logs of the last simulation in the output folder again")
    args = parser.parse_args()

    scenario = atk_pcap_gen.load_scenario(args.scenario)
    expand_traffic(scenario)
    if args.build:
        scenario["build"] = args.build
        scenario["name"] += "_" + args.build
    build = scenario.get("build", "large")
    outdir = os.path.abspath(args.out or os.path.join(ROOT, "build", "dv", "run",
                                                      scenario["name"]))
    os.makedirs(outdir, exist_ok=True)
    failures = Failures()

    # STIMULUS
    pcap_path, side = atk_pcap_gen.generate(scenario, outdir)
    tshark_check(pcap_path, side, failures)
    cfg = atk_config.Config(build, scenario["config"])
    frames = []
    for (packet, _), info in zip(RawPcapReader(pcap_path), side):
        frames.append(dict(raw=bytes(packet), port=info["port"], sof=info["sof"],
                           phase=info.get("phase", 0),
                           before_enable=info["intent"].get("before_enable", False)))
    atk_model.schedule(cfg, frames)

    # MODEL
    final_phase = max([f["phase"] for f in frames] + [0])
    model = atk_model.Model(cfg).run([f for f in frames if f["phase"] == final_phase],
                                     control=scenario.get("feed_control", []))
    write_model_summary(model, outdir)
    print("model: %d frames, rings %s, %d stream packets, %d matches" % (
        len(frames), [len(r) for r in model.rings], sum(len(s) for s in model.streams),
        len(model.matches)))
    port_files(cfg, frames, outdir)
    expect_files(cfg, model, outdir)
    commands, final_phase = command_list(scenario, cfg, model, frames)
    write_hex(os.path.join(outdir, "cmds.hex"), commands, 16)
    hold_file(scenario, outdir)
    if args.model_only:
        print("FAIL" if failures.items else "PASS (model only)")
        return 1 if failures.items else 0

    # SIMULATION AND COMPARISON
    if args.compare_only:
        with open(os.path.join(outdir, "sim.log")) as log:
            text, error = log.read(), None
    else:
        text, error = sim_run(args, scenario, outdir, build, final_phase)
    if error:
        failures.add(error)
    else:
        tail = [line for line in text.splitlines() if line.strip()]
        errors = [line for line in tail if "%Error" in line or "Error:" in line
                  or line.startswith("MISMATCH")]
        for line in errors[:20]:
            print("sim: " + line)
        verdicts = [line.strip() for line in tail
                    if line.strip() == "PASS" or line.strip().startswith("FAIL")]
        if verdicts != ["PASS"]:
            failures.add("testbench verdict %s" % (verdicts or "missing"))
        for line in tail:
            if line.startswith("port ") or line.startswith("cycles "):
                print("sim: " + line)
        hw_rings = read_rings(cfg, outdir, final_phase, failures)
        compare_records(cfg, model, hw_rings, failures, bool(scenario.get("axi_errors")))
        compare_counters(cfg, scenario, model, read_csr(outdir, final_phase), failures)
        if scenario.get("measure_latency"):
            latency_measure(cfg, model, outdir, text, failures)
        if scenario.get("sink_holds"):
            stream_timing(scenario, cfg, model, frames, outdir, text, final_phase, failures)

    if failures.items:
        print("%s: FAIL (%d mismatches)" % (scenario["name"], len(failures.items)))
        return 1
    print("%s: PASS" % scenario["name"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
