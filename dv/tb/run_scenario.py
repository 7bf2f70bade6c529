#!/usr/bin/env python3
"""Run one scenario end to end: pcap, header cross-check, model, simulation, comparison."""

import argparse
import bisect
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
          write_error=0x0B, wait_done=0x0C, init_seen=0x0D, wait_until=0x20, write_mark=0x21,
          read_early=0x22, consume=0x23, first_access=0x24, poll_clear=0x25, read_note=0x26,
          reset_core=0x30, reset_axi=0x31)

CLOCK_NS = 2.6042
REASON_LSB = atk_config.FIELDS["ATK_RF_LOST_REASON"][1] - atk_config.FIELDS["ATK_REC_FLAGS"][1]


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

    if "first_access" in scenario:
        add("first_access", *scenario["first_access"])
    for burst in scenario.get("axi_errors", []):
        add("axi_error", 0, int(burst))
    for addr, data in scenario.get("early_writes", []):
        add("write", addr, data)

    phases = sorted({frame.get("phase", 0) for frame in frames}) or [0]
    final_phase = phases[-1]
    reset = scenario.get("reset", {})
    core_alone = reset.get("alone") == "core"
    for phase in phases:
        if phase == phases[0]:
            configure()
            add("go")
        else:
            # Frames due at once are offered from the first cycle after reset. A reset of
            # the core alone starts the MACs itself.
            if not core_alone:
                add("go")
            configure()
        if phase == final_phase:
            during_traffic(scenario, cfg, add)
        if phase != final_phase:
            add("wait", 0, int(reset.get("after_cycles", 2000)))
            if core_alone:
                add("reset_core", 0, int(reset.get("cycles", 8)))
            else:
                add("reset_probe" if reset.get("probe", True) else "reset", 0,
                    int(reset.get("cycles", 4)))
    # Feed CTRL writes at traffic cycles, each taking effect a few cycles after its wait. An entry
    # with after_poll is written as soon as STATUS.ABANDONING reads 0, and its cycle is where the
    # model places it. Writes the model refuses must get SLVERR.
    position = 0
    for number, entry in enumerate(scenario.get("feed_control", [])):
        feed = int(entry["feed"])
        if entry.get("after_poll"):
            add("poll_clear", atk_regs.feed(feed, atk_regs.FEED_STATUS),
                atk_regs.FEED_STATUS_ABANDONING)
        else:
            add("wait", 0, max(int(entry["cycle"]) - position, 1))
        if entry.get("reg") == "lines":
            addr, data = atk_regs.FEED_LINES, atk_regs.lines_word(cfg.feeds[feed])
        else:
            addr, data = atk_regs.FEED_CTRL, int(entry["ctrl"])
        refused = number in model.refused_controls
        add("write_error" if refused else "write", atk_regs.feed(feed, addr), data)
        position = int(entry["cycle"])

    # A reset of the AXI stage alone, in the final phase while its traffic flows
    axi_reset = scenario.get("axi_reset")
    if axi_reset:
        add("wait", 0, int(axi_reset.get("after_cycles", 2000)))
        add("reset_axi", 0, int(axi_reset.get("cycles", 8)))
        for op, addr, data in axi_reset.get("then", []):
            add(op, addr, data)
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
    if scenario.get("cell_checks"):
        cell_reads(add, scenario)
    snapshot_writes(add, {})
    if scenario.get("cell_checks"):
        cell_reads(add, scenario)
    for key in counter_keys(cfg, scenario):
        addr = atk_regs.counter_addr(key[0], key[1], key[2])
        add("read_log", addr)
        add("read_log", addr + 4)
    for hist in hist_ids(cfg, scenario):
        for word in range(68):
            add("write", atk_regs.HIST_SELECT, word | hist << 8)
            add("read_log", atk_regs.HIST_DATA_LO)
            add("read_log", atk_regs.HIST_DATA_HI)
    # Producers last, compared with the memory log after the run. A match can be dropped at a full
    # source FIFO, so the model's count without drops is no expected value.
    if axi_reset or scenario.get("check_producers"):
        for ring in range(4):
            add("read_log", atk_regs.ring(ring, 0x14))
    return commands, final_phase


def during_traffic(scenario, cfg, add):
    """Host accesses at given traffic cycles: writes, snapshots with counter reads, a consumer."""
    for step in scenario.get("during", []):
        add("wait_until", 0, int(step["cycle"]))
        if step["op"] == "snapshot":
            snapshot_writes(add, step)
            if step.get("cells"):
                cell_reads(add, scenario)
            for key in counter_keys(cfg, scenario):
                addr = atk_regs.counter_addr(key[0], key[1], key[2])
                add("read_early", addr)
                add("read_early", addr + 4)
            for hist in hist_ids(cfg, scenario) if step.get("hists") else []:
                for word in range(68):
                    add("write", atk_regs.HIST_SELECT, word | hist << 8)
                    add("read_early", atk_regs.HIST_DATA_LO)
                    add("read_early", atk_regs.HIST_DATA_HI)
        elif step["op"] == "consume":
            add("consume", int(step["ring"]), int(step["until"]))
        elif step["op"] == "cells":
            cell_reads(add, scenario)
        else:
            add(step["op"], int(step["addr"]), int(step["data"]))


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


def hist_ids(cfg, scenario):
    if "hists" in scenario:
        return [int(hist) for hist in scenario["hists"]]
    hists = sorted(set(cfg.pairmap.values()))
    skews = [64 + feed for feed, entry in enumerate(cfg.feeds) if entry["enable"]]
    return hists + skews


# Counters the model predicts. Others are read and printed but not compared. WRITTEN and DROPPED
# of every ring are compared with the host view of the rings.
RING_TOTALS = ("WRITTEN", "DROPPED")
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
                "+allow_stall_on_stats_hold=%d" % int(scenario.get("allow_stall_on_stats_hold", 0)),
                "+final_phase=%d" % final_phase,
                "+reset_levels=%d" % int(scenario.get("reset_levels", 0))]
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
    if result.returncode != 0:
        text += "\nsimulator exit %d\n" % result.returncode
    return text, None


# COMPARISON
def ring_writes(cfg, outdir, final_phase, go_cycle, rings):
    """Records written to the given rings, keyed by ring, burst and slot in the order of the memory
    log, each with its value and the traffic cycle of its last beat."""
    written = collections.OrderedDict()
    with open(os.path.join(outdir, "mem.log")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 7 or parts[0] != "W" or int(parts[1]) != final_phase:
                continue
            addr = int(parts[3], 16)
            ring = ring_of(cfg, addr)
            if ring not in rings:
                continue
            base = cfg.rings[ring]["base"]
            half = written.setdefault((ring, int(parts[2]), (addr - base) // 32), [0, 0])
            half[0] |= int(parts[4], 16) << (128 * ((addr - base) % 32 // 16))
            half[1] = max(half[1], int(parts[6]) - go_cycle)
    return written


def sequence_records(cfg, model, outdir, final_phase, text):
    """Gap, lost and reorder-drop records of both sides in the order they were made."""
    go_cycles = [int(line.split()[3].rstrip(",")) for line in text.splitlines()
                 if line.startswith("go at cycle")]
    go_cycle = go_cycles[-1] if go_cycles else 0
    written = ring_writes(cfg, outdir, final_phase, go_cycle, (2, 3))

    def label(fields):
        reason = fields["flags"] >> REASON_LSB & 7
        kind = {4: "gap", 5: "lost", 7: "reorder"}.get(fields["kind"], str(fields["kind"]))
        return "%s feed %d line %d %d-%d%s" % (kind, fields["feed"], fields["feed2"],
                                               fields["seq_first"], fields["seq_last"],
                                               " reason %d" % reason if fields["kind"] == 5 else "")
    got = ["cycle %6d %s" % (cycle, label(atk_model.decode_record(value)))
           for _, (value, cycle) in sorted(written.items())]
    want = [label(dict({name: 0 for name in atk_model.RECORD_FIELDS}, **record))
            for ring in (2, 3) for record in model.rings[ring]]
    for index in range(max(len(got), len(want))):
        print("  %3d  written %-44s model %s" % (index, got[index] if index < len(got) else "-",
                                                 want[index] if index < len(want) else "-"))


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
            return None
        low, high = csr_values[position][1], csr_values[position + 1][1]
        counters[key] = low | (high & 0xFFFF) << 32
        position += 2
    compared = 0
    skip = set(tuple(k) for k in scenario.get("uncompared_counters", []))
    for key, value in counters.items():
        # A held sink must cost no output drop, which the model never predicts.
        names = COMPARED_COUNTERS[key[0]]
        names += tuple(name for block, name in scenario.get("extra_counters", []) if block == key[0])
        if key[0] == "feed" and scenario.get("sink_holds"):
            names += ("OUT_DROP",)
        if key[0] == "feed" and scenario.get("reorder_counters"):
            names += ("HELD", "REORDER", "LATE_RECOV")
        if key[2] not in names or (key[0], key[2]) in skip:
            continue
        if key[0] == "ring" and key[2] in RING_TOTALS:
            continue
        want = model.counters.get(key, 0)
        compared += 1
        if value != want:
            failures.add("counter %s %d %s = %d, model %d" % (key[0], key[1], key[2], value,
                                                             want))
    print("counters: %d compared" % compared)

    # Sums over units that the scenario states from its own stimulus, such as every bank's AGED
    for (block, name), want in sorted((tuple(key.split()), value)
                                      for key, value in scenario.get("counter_sums", {}).items()):
        total = sum(value for key, value in counters.items() if key[0] == block and key[2] == name)
        if total != int(want):
            failures.add("counter %s %s summed over every unit = %d, the scenario needs exactly %d"
                         % (block, name, total, int(want)))

    hist_values = csr_values[position:]
    if any(step.get("hists") for step in scenario.get("during", [])):
        print("histograms: compared over the snapshot periods")
        return
    for index, hist in enumerate(hist_ids(cfg, scenario)):
        words = []
        for word in range(68):
            slot = (index * 68 + word) * 2
            if slot + 1 >= len(hist_values):
                failures.add("histogram reads missing")
                return None
            words.append(hist_values[slot][1] | hist_values[slot + 1][1] << 32)
        skew = hist >= 64
        samples = model.skew_hist[hist - 64] if skew else model.join_hist[hist]
        want = atk_model.histogram_words(samples, skew)
        names = ["bin %d" % n for n in range(64)] + ["count", "minimum", "maximum", "sum"]
        wrong = [(names[n], words[n], want[n]) for n in range(68) if words[n] != want[n]]
        if wrong:
            failures.add("histogram %d: %d words differ, first %s = %d, model %d"
                         % (hist, len(wrong), *wrong[0]))
    print("histograms: %d compared" % len(hist_ids(cfg, scenario)))
    return counters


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
        if hold.get("mid_packet") and not any(
                first < spans[0][0] <= last for first, last in packets.get(int(hold["feed"]), [])):
            failures.add("feed %d: the hold at cycle %d did not start inside a packet's stream"
                         % (hold["feed"], spans[0][0]))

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


def first_cycle_response(outdir, failures):
    """The host memory must have held a response for the first cycle after rst."""
    with open(os.path.join(outdir, "mem.log")) as handle:
        ends = [line.split() for line in handle if line.startswith("F ")]
    if not ends:
        failures.add("rst alone: the host memory saw no end of reset")
    elif ends[-1][3] != "1":
        failures.add("rst alone: no write response was offered in the first cycle after reset")
    else:
        print("rst alone: write response offered in the first cycle after reset, cycle %s"
              % ends[-1][2])


# STREAMS BY PACKET
def packet_label(payload, first, count, flags):
    session = payload[:10].rstrip(b"\0").decode(errors="replace")
    seq = int.from_bytes(payload[10:18], "big") if len(payload) >= 18 else -1
    announced = int.from_bytes(payload[18:20], "big") if len(payload) >= 20 else -1
    delivered = "%d-%d" % (seq + first, seq + first + count - 1) if count else "none"
    marks = "".join(letter for letter, bit in zip("GRT", flags) if bit)
    return "%s %d+%d delivers %s%s" % (session, seq, announced, delivered,
                                       " [%s]" % marks if marks else "")


def streamed_packets(outdir, final_phase, raw=False):
    """Packets each sink took, from the beat lines of the stream log, as labels or, with raw, as
    (payload, first index, count, [gap, recovered, truncated])."""
    packets = collections.defaultdict(list)
    partial = {}
    with open(os.path.join(outdir, "stream.log")) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] != "B" or int(parts[1]) != final_phase:
                continue
            feed, last, keep = int(parts[2]), parts[4] == "1", int(parts[5], 16)
            tuser, data = int(parts[6], 16), int(parts[7], 16)
            if feed not in partial:
                partial[feed] = [tuser, b""]
            width = len(parts[7]) // 2
            chunk = data.to_bytes(width, "little")
            partial[feed][1] += bytes(chunk[i] for i in range(width) if keep >> i & 1)
            if last:
                tuser, payload = partial.pop(feed)
                flags = [tuser >> 32 & 1, tuser >> 33 & 1, tuser >> 34 & 1]
                first, count = tuser & 0xFFFF, tuser >> 16 & 0xFFFF
                packets[feed].append((payload, first, count, flags) if raw else
                                     packet_label(payload, first, count, flags))
    return packets


def compare_stream_packets(cfg, model, outdir, final_phase, failures):
    """Name the first packet of each stream that differs from the model."""
    seen = streamed_packets(outdir, final_phase)
    for feed in range(cfg.num_feeds):
        want = [packet_label(p["payload"], p["first"], p["count"],
                             [p["gap"], p["recovered"], p["truncated"]])
                for p in model.streams[feed]]
        got = seen.get(feed, [])
        if got == want:
            if want:
                print("feed %d: %d streamed packets equal the model" % (feed, len(want)))
            continue
        index = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b),
                     min(len(got), len(want)))
        failures.add("feed %d stream: %d packets, model %d, first difference at packet %d"
                     % (feed, len(got), len(want), index))
        for offset in range(max(0, index - 2), index + 6):
            print("  %3d  streamed %-52s model %s" % (
                offset, got[offset] if offset < len(got) else "-",
                want[offset] if offset < len(want) else "-"))


# NUMBER ACCOUNTING
def check_accounting(scenario, outdir, final_phase, states, failures):
    """The numbers of one session's range, from the block's outputs alone: each is streamed or inside
    exactly one lost record, every lost record there lies inside a gap record written before it and
    has the scenario's reason, and the packets the scenario names carry the gap marker. A scenario can
    also give the lost records in ring order with their reasons, and every packet the feed streams with
    its gap marker."""
    rule = scenario["accounting"]
    feed, session = int(rule["feed"]), rule["session"].encode()
    low, high = (int(value) for value in rule["numbers"])
    held = collections.Counter()
    markers = {}
    order = []
    for payload, first, count, flags in streamed_packets(outdir, final_phase, raw=True).get(feed, []):
        seq = int.from_bytes(payload[10:18], "big")
        markers[(payload[:10].rstrip(b"\0"), seq)] = flags[0]
        order.append((payload[:10].rstrip(b"\0").decode(errors="replace"), seq, flags[0]))
        if payload[:10].rstrip(b"\0") == session:
            held.update(range(seq + first, seq + first + count))

    gaps, lost = [], []
    for value in states[2]["records"] if states else []:
        fields = atk_model.decode_record(value)
        if fields["feed"] != feed or fields["seq_last"] < low or fields["seq_first"] > high:
            continue
        span = (fields["seq_first"], fields["seq_last"])
        if fields["kind"] == atk_model.VALUES["ATK_RK_GAP"]:
            gaps.append(span)
        elif fields["kind"] == atk_model.VALUES["ATK_RK_LOST"]:
            held.update(range(span[0], span[1] + 1))
            reason = fields["flags"] >> REASON_LSB & 7
            lost.append(span + (reason,))
            if "lost_reason" in rule and reason != int(rule["lost_reason"]):
                failures.add("accounting: lost record %d..%d has reason %d, the scenario needs %d"
                             % (span + (reason, int(rule["lost_reason"]))))
            if not any(first <= span[0] and span[1] <= last for first, last in gaps):
                failures.add("accounting: lost record %d..%d with no gap record before it that covers it" % span)

    wrong = [number for number in range(low, high + 1) if held[number] != 1]
    if wrong:
        runs = []
        for number in wrong:
            if runs and number == runs[-1][1] + 1 and held[number] == held[runs[-1][0]]:
                runs[-1][1] = number
            else:
                runs.append([number, number])
        failures.add("accounting: feed %d %s numbers %s" % (feed, session.decode(), ", ".join(
            "%d..%d %s" % (first, last, "neither streamed nor lost" if held[first] == 0 else
                           "streamed or lost %d times" % held[first]) for first, last in runs[:6])))
    if len(lost) < int(rule.get("lost_at_least", 0)):
        failures.add("accounting: %d lost records in %d..%d, the scenario needs at least %d"
                     % (len(lost), low, high, int(rule["lost_at_least"])))
    for name, seq in rule.get("gap_marker", []):
        flag = markers.get((name.encode(), int(seq)))
        if flag != 1:
            failures.add("accounting: packet %s %d %s" % (
                name, int(seq), "not streamed" if flag is None else "streamed without the gap marker"))

    # Exact lost records and stream, where the scenario states them
    if "lost_records" in rule:
        want = [(int(first), int(last), atk_model.VALUES[reason])
                for first, last, reason in rule["lost_records"]]
        if lost != want:
            failures.add("accounting: lost records %s, the scenario needs %s" % (lost, want))
    if "stream" in rule:
        want = [(name, int(seq), int(flag)) for name, seq, flag in rule["stream"]]
        if order != want:
            failures.add("accounting: feed %d streamed %s, the scenario needs %s" % (feed, order, want))
    if not wrong:
        print("accounting: feed %d %s %d..%d each streamed or lost once, %d lost records"
              % (feed, session.decode(), low, high, len(lost)))


def write_model_summary(model, outdir):
    report = dict(matches=len(model.matches))
    with open(os.path.join(outdir, "model_summary.json"), "w") as handle:
        json.dump(dict(report, counters={"%s.%d.%s" % k: v for k, v in model.counters.items()},
                       rings=[len(r) for r in model.rings]), handle, indent=1)
    with open(os.path.join(outdir, "model_trace.log"), "w") as handle:
        handle.write("".join(line + "\n" for line in model.trace))


# HOST VIEW OF THE RINGS
RING_CTRL, RING_CONS = 0x0C, 0x10


def ring_of(cfg, addr):
    for ring, entry in enumerate(cfg.rings):
        if entry["base"] <= addr < entry["base"] + (32 << entry["size_log2"]):
            return ring
    return None


def settle_burst(cfg, burst, state, failures):
    """Take the records of a burst answered OKAY at the ring's producer index."""
    ring = burst["ring"]
    base = cfg.rings[ring]["base"]
    size = 1 << cfg.rings[ring]["size_log2"]
    for slot in sorted({(addr - base) // 32 for addr in burst["beats"]}):
        low = burst["beats"].get(base + 32 * slot)
        high = burst["beats"].get(base + 32 * slot + 16)
        if low is None or high is None:
            failures.add("ring %d slot %d has only half a record" % (ring, slot))
            continue
        index = state["producer"]
        if slot != index % size:
            failures.add("ring %d: record %d written to slot %d, producer slot %d"
                         % (ring, index, slot, index % size))
        if index - burst["consumer"] >= size:
            failures.add("ring %d: record %d overwrote slot %d while the host had read only up to %d"
                         % (ring, index, slot, burst["consumer"]))
        state["records"].append(low | high << 128)
        state["producer"] = index + 1


def stop_ring(state):
    if not state["stopped"]:
        state["stopped"] = True
        state["stops"].append([state["producer"], None])


def ring_history(cfg, outdir, final_phase, go_cycle, failures):
    """Replay the memory log in order as the host sees it.

    A burst answered OKAY moves the producer, an error response stops the ring until its restart,
    and the consumer index is the last one the host wrote before a burst's data. A reset of the
    AXI stage alone stops every ring with a burst issued and not answered. Each ring's stops (the
    producer at the stop and the traffic cycle of the restart) and consumer moves are kept for
    the model's prediction.
    """
    states = [dict(producer=0, consumer=0, stopped=False, records=[], errors=0, ignored=0,
                   stops=[], moves=[], axi_stops=0, taken=[]) for _ in range(4)]
    bursts = {}
    issued = {}
    taken = {}
    path = os.path.join(outdir, "mem.log")

    # A response taken in the last cycle before axi_rst rose has not reached the core, so its
    # burst fails with the others although the memory holds its data.
    with open(path) as handle:
        cut = {int(parts[2]) - 1 for parts in (line.split() for line in handle)
               if len(parts) > 2 and parts[0] == "A" and int(parts[1]) == final_phase
               and int(parts[2]) > go_cycle}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] not in "ABCQW" or int(parts[1]) != final_phase:
                continue
            if parts[0] == "C":
                addr, data, cycle = int(parts[2], 16), int(parts[3], 16), int(parts[4])
                ring, offset = (addr - 0x0100) // 0x40, (addr - 0x0100) % 0x40
                if not 0 <= ring < 4:
                    continue
                state = states[ring]
                if offset == RING_CONS:
                    state["consumer"] = data
                    state["moves"].append((cycle, data))
                elif offset == RING_CTRL and data & 2:
                    state["stopped"] = False
                    if state["stops"] and state["stops"][-1][1] is None:
                        state["stops"][-1][1] = cycle
            elif parts[0] == "Q":
                ring = ring_of(cfg, int(parts[3], 16))
                if ring is not None and len(parts) > 5:
                    issued[int(parts[2])] = ring
                    states[ring]["taken"].append(dict(cycle=int(parts[4]),
                                                      count=(int(parts[5]) + 1) // 2, beats={}))
                    taken[int(parts[2])] = states[ring]["taken"][-1]
            elif parts[0] == "A":
                # The initial reset comes before traffic and stops nothing.
                if int(parts[2]) <= go_cycle:
                    continue
                pending = set(issued.values())
                if len(parts) > 6 and parts[5] == "1":
                    pending.add(ring_of(cfg, int(parts[6], 16)))
                for ring in pending - {None}:
                    states[ring]["axi_stops"] += 1
                    stop_ring(states[ring])
                issued.clear()
                bursts.clear()
            elif parts[0] == "W":
                number, addr = int(parts[2]), int(parts[3], 16)
                if number in taken:
                    taken[number]["beats"][addr] = int(parts[4], 16)
                burst = bursts.setdefault(number, dict(beats={}, ring=None, consumer=0))
                if burst["ring"] is None:
                    burst["ring"] = ring_of(cfg, addr)
                    if burst["ring"] is None:
                        failures.add("m_axi write at %x is outside every ring" % addr)
                        bursts.pop(number)
                        continue
                    burst["consumer"] = states[burst["ring"]]["consumer"]
                burst["beats"][addr] = int(parts[4], 16)
            elif parts[0] == "B":
                if len(parts) > 4 and int(parts[4]) in cut:
                    bursts.pop(int(parts[2]), None)
                    continue
                issued.pop(int(parts[2]), None)
                burst = bursts.pop(int(parts[2]), None)
                if burst is None:
                    continue
                state = states[burst["ring"]]
                if state["stopped"]:
                    state["ignored"] += 1
                elif int(parts[3]) != 0:
                    state["errors"] += 1
                    stop_ring(state)
                else:
                    settle_burst(cfg, burst, state, failures)
    return states


def counter_values(cfg, scenario, csr_values):
    values = {}
    for position, key in enumerate(counter_keys(cfg, scenario)):
        if 2 * position + 1 >= len(csr_values):
            break
        low, high = csr_values[2 * position][1], csr_values[2 * position + 1][1]
        values[key] = low | (high & 0xFFFF) << 32
    return values


def go_cycle_of(text):
    cycles = [int(line.split()[3].rstrip(",")) for line in text.splitlines()
              if line.startswith("go at cycle")]
    return cycles[-1] if cycles else None


def nearest_record(candidates, fields, value):
    """The model record of the same kind that differs from a written one in the fewest fields."""
    best = None
    for record in candidates:
        if record["kind"] != fields["kind"]:
            continue
        count = len(atk_model.record_differences(record, fields, value))
        if best is None or count < best[0]:
            best = (count, record)
    return best[1] if best else None


def compare_ring(ring, outcome, written, making, failures):
    """Written records against the model's prediction, field by field.

    Records of one sequencer or one port keep their order on the ring, so those are compared as
    sequences per source. Join records from several banks are compared as a multiset, because
    the model knows the order of records a few cycles apart only roughly.
    """
    wrong = []                  # (written fields, value, what)
    missing = []

    # ORDERED SOURCES
    ordered = collections.defaultdict(list)
    for record, status in outcome:
        source = atk_model.record_source(record)
        if source is not None:
            ordered[source].append([record, status, False])
    unordered_written = []
    sequences = collections.defaultdict(list)
    for value in written:
        fields = atk_model.decode_record(value)
        source = atk_model.record_source(fields)
        if source is None:
            unordered_written.append((fields, value))
        else:
            sequences[source].append((fields, value))
    for source in sorted(set(ordered) | set(sequences)):
        model_list = sorted(ordered.get(source, []), key=lambda entry: making[id(entry[0])])
        position = 0
        for fields, value in sequences.get(source, []):
            found = next((index for index in range(position, len(model_list))
                          if atk_model.record_matches(model_list[index][0], fields, value)), None)
            if found is None:
                earlier = any(atk_model.record_matches(entry[0], fields, value)
                              for entry in model_list[:position])
                wrong.append((fields, value, "out of order" if earlier else None))
                continue
            missing += [record for record, status, _ in model_list[position:found]
                        if status == "written"]
            if model_list[found][1] == "dropped":
                wrong.append((fields, value, "the model drops it"))
            position = found + 1
        missing += [record for record, status, _ in model_list[position:] if status == "written"]

    # UNORDERED SOURCES
    candidates = collections.defaultdict(list)
    for record, status in outcome:
        if atk_model.record_source(record) is None:
            candidates[atk_model.identity_key(record)].append([record, status, False])
    rank = {"written": 0, "either": 1, "dropped": 2}
    for fields, value in unordered_written:
        options = sorted((entry for entry in candidates.get(atk_model.identity_key(fields), [])
                          if not entry[2] and atk_model.record_matches(entry[0], fields, value)),
                         key=lambda entry: rank[entry[1]])
        if not options:
            wrong.append((fields, value, None))
            continue
        options[0][2] = True
        if options[0][1] == "dropped":
            wrong.append((fields, value, "the model drops it"))
    missing += [entry[0] for entries in candidates.values() for entry in entries
                if not entry[2] and entry[1] == "written"]

    # REPORT
    # A wrong record is shown beside the missing model record nearest to it, field by field.
    reported = 0
    for fields, value, what in wrong:
        label = atk_model.record_label(fields)
        if what is not None:
            text = "written %s, but %s" % (label, what)
        else:
            nearest = nearest_record(missing, fields, value)
            if nearest is not None:
                missing.remove(nearest)
                text = "written %s differs from the model's %s in %s" % (label, atk_model.record_label(
                    nearest), ", ".join("%s (model %s, written %s)" % (
                        name, atk_model.describe_field(want), atk_model.describe_field(got))
                        for name, want, got in atk_model.record_differences(nearest, fields, value)))
            else:
                text = "written %s, which the model does not have" % label
        reported += 1
        if reported <= 6:
            failures.add("ring %d: %s" % (ring, text))
    for record in missing[:6]:
        failures.add("ring %d: model record %s not written" % (ring, atk_model.record_label(record)))
    if wrong or missing:
        failures.add("ring %d: %d written records wrong, %d model records missing, %d written"
                     % (ring, len(wrong), len(missing), len(written)))
    return not wrong and not missing


def queue_open_records(outcome, taken, go_cycle):
    """Records that may have found the DMA's queue of one ring full.

    Every record the ring accepted left the queue in a burst, whose address the memory log gives
    with its cycle, and answered or not its data is in the log. The queue therefore holds at most
    the records of later bursts that may already have arrived, each from the earliest cycle it can
    reach the ring. A record that may arrive while that bound is at the queue's size may have been
    dropped, unless its source holds it until there is room.
    """
    candidates = collections.defaultdict(list)
    for record, _ in outcome:
        candidates[atk_model.identity_key(record)].append(record)
    steps = []
    for burst in taken:
        values = []
        for addr in sorted(burst["beats"]):
            if addr % 32 == 0 and addr + 16 in burst["beats"]:
                values.append(burst["beats"][addr] | burst["beats"][addr + 16] << 128)
        for index in range(burst["count"]):
            earliest = burst["cycle"] - 2 * atk_model.RECORD_LAG
            if index < len(values):
                fields = atk_model.decode_record(values[index])
                cycles = [atk_model.earliest_arrival(record)
                          for record in candidates.get(atk_model.identity_key(fields), [])
                          if atk_model.record_matches(record, fields, values[index])]
                if cycles:
                    earliest = min(cycles) + go_cycle
            steps += [(earliest, 1), (burst["cycle"], -1)]
    steps.sort(key=lambda step: (step[0], -step[1]))
    times, levels = [], []
    level = 0
    for cycle, change in steps:
        level += change
        if times and times[-1] == cycle:
            levels[-1] = max(levels[-1], level)
        else:
            times.append(cycle)
            levels.append(level)
    result = set()
    for record, status in outcome:
        if status == "dropped" or atk_model.waits_for_room(record):
            continue
        first = atk_model.earliest_arrival(record) + go_cycle
        last = record.get("latest", record["cycle"]) + go_cycle + atk_model.RECORD_LAG
        start = max(bisect.bisect_right(times, first) - 1, 0)
        end = len(times) if last == float("inf") else bisect.bisect_right(times, last)
        if any(value >= atk_model.DMA_QUEUE for value in levels[start:end]):
            result.add(id(record))
    return result


def check_rings(cfg, scenario, model, outdir, final_phase, counters, text, failures):
    """Every record of every ring against the model's prediction of what each ring takes."""
    go_cycle = go_cycle_of(text)
    if go_cycle is None:
        failures.add("rings: no traffic start in the simulation log")
        return None
    states = ring_history(cfg, outdir, final_phase, go_cycle, failures)
    rules = scenario.get("ring_rules", {})
    for ring in range(4):
        rule = rules.get(ring, rules.get(str(ring), {}))
        state = states[ring]
        before = len(failures.items)
        declared = int(rule.get("axi_stops", 0))
        if state["axi_stops"] != declared:
            failures.add("ring %d: %d stops at axi_rst seen in the memory log, the scenario expects %d"
                         % (ring, state["axi_stops"], declared))
        if state["records"] and not state["taken"]:
            failures.add("ring %d: records written but no burst address with its length in the memory "
                         "log" % ring)
        prediction = dict(follows=rule.get("consumer") == "follows", moves=state["moves"],
                          segments=[tuple(stop) for stop in state["stops"]])
        outcome, _ = model.ring_outcome(ring, **prediction)
        queue_open = queue_open_records(outcome, state["taken"], go_cycle)
        outcome, (low, high) = model.ring_outcome(ring, queue_open=queue_open, **prediction)
        making = {id(record): index for index, record in enumerate(model.rings[ring])}
        compare_ring(ring, outcome, state["records"], making, failures)
        count = len(state["records"])
        total = len(model.rings[ring])
        if not low <= count <= high:
            failures.add("ring %d: %d records written, model %s" % (
                ring, count, low if low == high else "%d to %d" % (low, high)))
        # With more records written than the model has, DROPPED has no expected value left.
        for name, want in (("WRITTEN", count), ("DROPPED", total - count)):
            if want < 0:
                continue
            value = counters.get(("ring", ring, name)) if counters else None
            if value != want:
                failures.add("counter ring %d %s = %s, expected %d" % (ring, name, value, want))
        # Totals the scenario states from its own stimulus
        found = counters or {}
        exact = (("records written", count, rule.get("written")),
                 ("counter WRITTEN", found.get(("ring", ring, "WRITTEN")), rule.get("written")),
                 ("counter DROPPED", found.get(("ring", ring, "DROPPED")), rule.get("dropped")))
        for label, seen, want in exact:
            if want is not None and seen != int(want):
                failures.add("ring %d: %s %s, the scenario needs exactly %d" % (ring, label, seen, int(want)))
        if len(failures.items) == before and (count or total):
            either = sum(1 for _, status in outcome if status == "either")
            print("ring %d: written %d, dropped %d, as the model predicts (%d of its %d records "
                  "open), %d stops, %d bursts answered after a stop"
                  % (ring, count, total - count, either, total, len(state["stops"]),
                     state["ignored"]))
    return states


# HOLE RECORD TIMING
RECORD_DUE_SLACK = 24           # cycles a due gap or lost record may wait in the sequencer


def check_record_timing(cfg, model, outdir, final_phase, text, failures):
    """Every gap and lost record reaches ring 2 between the earliest cycle its sequencer can make it and
    its model cycle plus the sequencer's 24 cycles and the ring's lag. A written record is paired with
    the model record of its kind and range, preferring one that matches in every field."""
    go_cycle = go_cycle_of(text)
    if go_cycle is None:
        failures.add("record timing: no traffic start in the simulation log")
        return
    written = ring_writes(cfg, outdir, final_phase, go_cycle, (2,))

    kinds = (atk_model.VALUES["ATK_RK_GAP"], atk_model.VALUES["ATK_RK_LOST"])
    unused = [record for record in model.rings[2] if record["kind"] in kinds]
    lags = []
    for value, cycle in written.values():
        fields = atk_model.decode_record(value)
        if fields["kind"] not in kinds:
            continue
        same = [record for record in unused if all(record.get(name, 0) == fields[name]
                                                   for name in ("kind", "feed", "seq_first", "seq_last"))]
        if not same:
            failures.add("record timing: written %s at cycle %d has no model record of its range"
                         % (atk_model.record_label(fields), cycle))
            continue
        record = next((item for item in same if atk_model.record_matches(item, fields, value)), same[0])
        unused.remove(record)
        earliest = atk_model.earliest_arrival(record)
        latest = record["latest"] + RECORD_DUE_SLACK + atk_model.RECORD_LAG
        lags.append(cycle - record["cycle"])
        if not earliest <= cycle <= latest:
            failures.add("record timing: %s written at cycle %d, the model makes it at %d, so it must reach "
                         "the ring in %d..%d" % (atk_model.record_label(fields), cycle, record["cycle"],
                                                 earliest, latest))
    if lags:
        print("record timing: %d gap and lost records written %d to %d cycles after their model cycles"
              % (len(lags), min(lags), max(lags)))
    else:
        print("record timing: no gap or lost record written")


# SNAPSHOTS UNDER TRAFFIC
def check_snapshots(cfg, scenario, model, frames, outdir, final_phase, failures):
    """Snapshots taken during traffic: totals never fall or pass the model's, and a snapshot in a
    quiet gap equals the model run on the frames before the gap. Returns what the clearing
    snapshots took away from the live counters."""
    keys = counter_keys(cfg, scenario)
    reads = []
    with open(os.path.join(outdir, "csr.log")) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "E" and int(parts[1]) == final_phase:
                reads.append(int(parts[3], 16))
    steps = [step for step in scenario.get("during", []) if step["op"] == "snapshot"]
    hist_reads = 2 * 68 * len(hist_ids(cfg, scenario))
    sizes = [2 * len(keys) + (hist_reads if step.get("hists") else 0) for step in steps]
    if len(reads) != sum(sizes):
        failures.add("snapshots: %d reads logged, %d expected" % (len(reads), sum(sizes)))
        return {}
    skip = set(tuple(k) for k in scenario.get("uncompared_counters", []))
    compared = [key for key in keys if key[2] in COMPARED_COUNTERS[key[0]]
                and (key[0], key[2]) not in skip]
    cleared = collections.defaultdict(int)
    previous = collections.defaultdict(int)
    periods = collections.defaultdict(list)
    for number, step in enumerate(steps):
        chunk = reads[sum(sizes[:number]): sum(sizes[:number + 1])]
        values = {key: chunk[2 * i] | (chunk[2 * i + 1] & 0xFFFF) << 32 for i, key in enumerate(keys)}
        if step.get("hists"):
            words = chunk[2 * len(keys):]
            for index, hist in enumerate(hist_ids(cfg, scenario)):
                block = words[index * 136: (index + 1) * 136]
                periods[hist].append([block[2 * n] | block[2 * n + 1] << 32 for n in range(68)])
        prefix = None
        if step.get("quiet"):
            before = [frame for frame in frames if frame["phase"] == final_phase
                      and frame["beat_cycles"][-1] < int(step.get("quiet_from", step["cycle"]))]
            prefix = atk_model.Model(cfg).run(before).counters
        wrong = 0
        for key in compared:
            total = cleared[key] + values[key]
            problem = None
            if total < previous[key]:
                problem = "fell from %d" % previous[key]
            elif total > model.counters.get(key, 0):
                problem = "passes the model's final %d" % model.counters.get(key, 0)
            elif prefix is not None and total != prefix.get(key, 0):
                problem = "model %d for the traffic before the gap" % prefix.get(key, 0)
            if problem:
                wrong += 1
                if wrong <= 4:
                    failures.add("snapshot %d at cycle %d: %s %d %s = %d, %s"
                                 % (number, step["cycle"], key[0], key[1], key[2], total, problem))
            previous[key] = total
            if step.get("clear"):
                cleared[key] = total
        print("snapshot %d at cycle %d%s%s: %d counters, %d wrong, %d events so far"
              % (number, step["cycle"], " with clear" if step.get("clear") else "",
                 ", quiet" if prefix is not None else "", len(compared), wrong,
                 sum(previous.values())))
    if any(step.get("hists") for step in steps):
        if all(step.get("hists") for step in steps):
            check_hist_periods(cfg, scenario, model, periods, outdir, final_phase, failures)
        else:
            failures.add("histogram periods: every snapshot must read the histograms")
    return cleared


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


def check_hist_periods(cfg, scenario, model, periods, outdir, final_phase, failures):
    """Every swap starts a period. Periods read after each snapshot and after the last one must
    add up to the model's histogram: counts, bins and sums add, the minimum and maximum are taken
    over the periods with samples."""
    csr_values = read_csr(outdir, final_phase)
    start = 2 * len(counter_keys(cfg, scenario))
    for index, hist in enumerate(hist_ids(cfg, scenario)):
        block = csr_values[start + index * 136: start + (index + 1) * 136]
        if len(block) != 136:
            failures.add("histogram %d: final reads missing" % hist)
            return
        final = [block[2 * n][1] | block[2 * n + 1][1] << 32 for n in range(68)]
        skew = hist >= 64
        convert = signed64 if skew else int
        used = [words for words in periods[hist] + [final] if words[64]]
        combined = [sum(words[n] for words in used) & ((1 << 64) - 1) for n in range(65)]
        if used:
            combined.append(min(convert(words[65]) for words in used) & ((1 << 64) - 1))
            combined.append(max(convert(words[66]) for words in used) & ((1 << 64) - 1))
            combined.append(sum(words[67] for words in used) & ((1 << 64) - 1))
        else:
            combined += [0, 0, 0]
        samples = model.skew_hist[hist - 64] if skew else model.join_hist[hist]
        want = atk_model.histogram_words(samples, skew)
        names = ["bin %d" % n for n in range(64)] + ["count", "minimum", "maximum", "sum"]
        wrong = [(names[n], combined[n], want[n]) for n in range(68) if combined[n] != want[n]]
        print("histogram %d: %d periods with samples, counts %s, model %d" % (
            hist, len(used), [words[64] for words in periods[hist] + [final]], want[64]))
        if wrong:
            failures.add("histogram %d over the periods: %d words differ, first %s = %d, model %d"
                         % (hist, len(wrong), *wrong[0]))


# HELD SNAPSHOTS
def snapshot_writes(add, step):
    """TAKE, with CLEAR when asked, then a poll until SNAPSHOT_PENDING reads 0 and a read of the
    number of snapshots taken. With join_after a second TAKE follows, which carries the CLEAR."""
    clear = int(step.get("clear", False)) << 1
    if "join_after" in step:
        add("write", atk_regs.SNAPSHOT, 1)
        add("read_note", atk_regs.STATUS)
        add("wait_until", 0, int(step["cycle"]) + int(step["join_after"]))
    add("write", atk_regs.SNAPSHOT, 1 | clear)
    add("poll_clear", atk_regs.STATUS, atk_regs.STATUS_SNAPSHOT_PENDING)
    add("read_note", atk_regs.SNAPSHOT)


def snapshot_logs(outdir, final_phase):
    polls, notes, early = [], [], []
    with open(os.path.join(outdir, "csr.log")) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] not in ("S", "N", "E") or int(parts[1]) != final_phase:
                continue
            if parts[0] == "S":
                polls.append(dict(first=int(parts[3], 16), reads=int(parts[4]),
                                  start=int(parts[5]), end=int(parts[6])))
            elif parts[0] == "N":
                notes.append(dict(addr=int(parts[2], 16), value=int(parts[3], 16),
                                  cycle=int(parts[4])))
            else:
                early.append(int(parts[3], 16))
    return polls, notes, early


def model_before(cfg, frames, final_phase, cut):
    return atk_model.Model(cfg).run([frame for frame in frames if frame["phase"] == final_phase
                                     and frame["beat_cycles"][-1] < cut])


def period_words(samples, taken, skew):
    rest = collections.Counter(samples) - collections.Counter(taken)
    return atk_model.histogram_words(sorted(rest.elements()), skew)


def compare_period(label, hist, got, want, failures):
    names = ["bin %d" % n for n in range(64)] + ["count", "minimum", "maximum", "sum"]
    wrong = [(names[n], got[n], want[n]) for n in range(68) if got[n] != want[n]]
    if wrong:
        failures.add("%s, histogram %d: %d words differ from the model's period, first %s = %d, "
                     "model %d" % (label, hist, len(wrong), *wrong[0]))
    return not wrong


def check_held_snapshots(cfg, scenario, model, frames, outdir, final_phase, failures):
    """Every snapshot under traffic waits for SNAPSHOT_PENDING to clear. A step can require the bit
    seen set or clear after its write, and each one must count once in the SNAPSHOT register. A
    quiet step must see no frame from its cut to the end of its poll, and its histogram period
    must equal the model run between its cut and the previous quiet cut. A step with quiet_from
    must also carry events between its write and the cut, or the check could not tell a snapshot
    taken at the write from one taken at the swap."""
    steps = [step for step in scenario["during"] if step["op"] == "snapshot"]
    polls, notes, early = snapshot_logs(outdir, final_phase)
    notes = [note for note in notes if note["addr"] in (atk_regs.STATUS, atk_regs.SNAPSHOT)]
    want_notes = len(steps) + 1 + sum(1 for step in steps if "join_after" in step)
    if len(polls) != len(steps) + 1 or len(notes) != want_notes:
        failures.add("held snapshots: %d polls and %d notes logged, %d and %d expected"
                     % (len(polls), len(notes), len(steps) + 1, want_notes))
        return
    keys = counter_keys(cfg, scenario)
    hists = hist_ids(cfg, scenario)
    compared = [key for key in keys if key[2] in COMPARED_COUNTERS[key[0]]]
    sizes = [2 * len(keys) + (2 * 68 * len(hists) if step.get("hists") else 0) for step in steps]
    if len(early) != sum(sizes):
        failures.add("held snapshots: %d reads logged, %d expected" % (len(early), sum(sizes)))
        return
    pending_bit = atk_regs.STATUS_SNAPSHOT_PENDING
    notes = iter(notes)
    taken = {hist: [] for hist in hists}
    exact = True

    for number, (step, poll) in enumerate(zip(steps, polls)):
        label = "snapshot %d at cycle %d" % (number, step["cycle"])
        first_status, write_bound = poll["first"], poll["start"]
        if "join_after" in step:
            status = next(notes)
            first_status, write_bound = status["value"], status["cycle"]
            if not poll["first"] & pending_bit:
                failures.add("%s: taken before the joining TAKE, SNAPSHOT_PENDING read 0 after it"
                             % label)
        count = next(notes)["value"]
        seen = bool(first_status & pending_bit)
        print("%s: pending %s after the write, clear at cycle %d after %d reads, %d snapshots taken"
              % (label, "set" if seen else "clear", poll["end"], poll["reads"], count))
        if "pending" in step and bool(step["pending"]) != seen:
            failures.add("%s: SNAPSHOT_PENDING read %d after the write, the scenario needs %d"
                         % (label, int(seen), int(bool(step["pending"]))))
        if count != number + 1:
            failures.add("%s: SNAPSHOT reads %d snapshots taken, expected %d" % (label, count,
                                                                                 number + 1))
        if not step.get("quiet"):
            exact = False
            continue

        # QUIET CUT
        cut = int(step.get("quiet_from", step["cycle"]))
        inside = [frame for frame in frames if frame["phase"] == final_phase
                  and any(cut <= beat <= poll["end"] for beat in frame["beat_cycles"])]
        if inside:
            failures.add("%s: %d frames between the cut at cycle %d and the end of the poll at %d"
                         % (label, len(inside), cut, poll["end"]))
        prefix = model_before(cfg, frames, final_phase, cut)
        if "quiet_from" in step:
            written = model_before(cfg, frames, final_phase, write_bound)
            moved = [key for key in compared
                     if written.counters.get(key, 0) != prefix.counters.get(key, 0)]
            samples = sum(len(prefix.join_hist[hist]) - len(written.join_hist[hist])
                          for hist in hists if hist < 64)
            print("%s: %d counters and %d join samples move between cycle %d and the cut at %d"
                  % (label, len(moved), samples, write_bound, cut))
            if not moved or not samples:
                failures.add("%s: no counter or no join sample moves between the write and the "
                             "cut, so a snapshot taken at the write would pass" % label)

        # HISTOGRAM PERIOD
        if step.get("hists") and exact:
            chunk = early[sum(sizes[:number]) + 2 * len(keys): sum(sizes[:number + 1])]
            for index, hist in enumerate(hists):
                block = chunk[index * 136: (index + 1) * 136]
                got = [block[2 * n] | block[2 * n + 1] << 32 for n in range(68)]
                skew = hist >= 64
                samples = prefix.skew_hist[hist - 64] if skew else prefix.join_hist[hist]
                if compare_period(label, hist, got, period_words(samples, taken[hist], skew),
                                  failures):
                    print("%s, histogram %d: period of %d samples equals the model"
                          % (label, hist, got[64]))
                taken[hist] = list(samples)
        exact = exact and bool(step.get("hists"))

    # FINAL SNAPSHOT
    count = next(notes)["value"]
    print("final snapshot: %d snapshots taken, clear at cycle %d after %d reads"
          % (count, polls[-1]["end"], polls[-1]["reads"]))
    if count != len(steps) + 1:
        failures.add("final snapshot: SNAPSHOT reads %d snapshots taken, expected %d"
                     % (count, len(steps) + 1))
    if not exact:
        return
    values = read_csr(outdir, final_phase)
    start = 2 * len(keys)
    for index, hist in enumerate(hists):
        block = values[start + index * 136: start + (index + 1) * 136]
        if len(block) != 136:
            failures.add("final snapshot: histogram %d reads missing" % hist)
            return
        got = [block[2 * n][1] | block[2 * n + 1][1] << 32 for n in range(68)]
        skew = hist >= 64
        samples = model.skew_hist[hist - 64] if skew else model.join_hist[hist]
        if compare_period("final snapshot", hist, got, period_words(samples, taken[hist], skew),
                          failures):
            print("final snapshot, histogram %d: period of %d samples equals the model"
                  % (hist, got[64]))


# BUFFER OCCUPANCY
def cell_reads(add, scenario):
    """CELLS and then CELLS_PEAK of the checked feed, so the peak read covers the count read."""
    feed = int(scenario["cell_checks"]["feed"])
    add("read_note", atk_regs.feed(feed, atk_regs.FEED_CELLS))
    add("read_note", atk_regs.feed(feed, atk_regs.FEED_CELLS_PEAK))


# A stalled feed's lane frees up to four cells into its output slots (architecture, Reader lane).
STALLED_SLOTS = 4


def held_cells_window(cfg, scenario, frames, final_phase, feed, cycle):
    """Cells the feed must and may hold at a cycle of its sink's hold. Every packet admitted well
    inside the hold is still there, less the cells its lane has moved into output slots. No packet
    admitted well before the hold can still be there."""
    hold = [entry for entry in scenario.get("sink_holds", []) if int(entry["feed"]) == feed][0]
    start = int(hold["from_cycle"])
    lower, upper = 0, 0
    for frame in frames:
        if frame["phase"] != final_phase:
            continue
        parsed = atk_model.parse_frame(cfg, frame)
        if parsed.feed != feed or parsed.kind != "packet":
            continue
        cells = max(1, -(-parsed.payload_len // atk_config.CELL_BYTES))
        arrival = frame["beat_cycles"][0]
        if start + 200 <= arrival <= cycle - 200:
            lower += cells
        if start - 1000 <= arrival <= cycle:
            upper += cells
    return max(0, lower - STALLED_SLOTS), upper


def check_cell_reads(cfg, scenario, frames, outdir, final_phase, failures):
    """CELLS and CELLS_PEAK of one feed against the occupancy rules. During the sink's hold CELLS
    rises and stays inside the window the model's packets give. A peak never reads below a count
    read before it since the last snapshot, and never falls between snapshots. The first peak after
    a snapshot under traffic must restart below the peak before it, from a count above zero, and
    after the final snapshot, which follows a full drain, both read 0."""
    feed = int(scenario["cell_checks"]["feed"])
    addrs = (atk_regs.feed(feed, atk_regs.FEED_CELLS), atk_regs.feed(feed, atk_regs.FEED_CELLS_PEAK))
    polls, notes, _ = snapshot_logs(outdir, final_phase)
    reads = [note for note in notes if note["addr"] in addrs]
    pairs = [(reads[n], reads[n + 1]) for n in range(0, len(reads) - 1, 2)]
    steps = scenario.get("during", [])
    want = sum(1 for step in steps if step["op"] == "cells" or step.get("cells")) + 2
    if len(reads) != 2 * want or any(count["addr"] != addrs[0] or peak["addr"] != addrs[1]
                                     for count, peak in pairs):
        failures.add("feed %d cells: %d reads logged, %d pairs of CELLS and CELLS_PEAK expected"
                     % (feed, len(reads), want))
        return
    swaps = [poll["end"] for poll in polls]
    hold = [entry for entry in scenario.get("sink_holds", []) if int(entry["feed"]) == feed]
    hold_end = int(hold[0]["from_cycle"]) + int(hold[0]["cycles"]) if hold else 0

    rising = []
    period_counts, period_peak, last_peak, period = [], None, None, 0
    for index, (count, peak) in enumerate(pairs):
        cycle = count["cycle"]
        taken = sum(1 for end in swaps if end <= cycle)
        final = index == len(pairs) - 1
        label = "feed %d cells at cycle %d" % (feed, cycle)
        print("%s: CELLS %d, CELLS_PEAK %d, after %d snapshots" % (label, count["value"],
                                                                  peak["value"], taken))
        if taken != period:
            # FIRST READ AFTER A SNAPSHOT
            if final:
                if count["value"] or peak["value"]:
                    failures.add("%s: CELLS %d and CELLS_PEAK %d after the drain and the final "
                                 "snapshot, both must read 0" % (label, count["value"],
                                                                peak["value"]))
            elif last_peak is not None and not 0 < count["value"] <= peak["value"] < last_peak:
                failures.add("%s: CELLS %d and CELLS_PEAK %d after a snapshot, the peak must "
                             "restart below %d from a count above 0" % (label, count["value"],
                                                                       peak["value"], last_peak))
            period, period_counts, period_peak = taken, [], None
        period_counts.append(count["value"])
        if peak["value"] < max(period_counts):
            failures.add("%s: CELLS_PEAK %d below CELLS %d read since the last snapshot"
                         % (label, peak["value"], max(period_counts)))
        if period_peak is not None and peak["value"] < period_peak:
            failures.add("%s: CELLS_PEAK fell from %d to %d between snapshots"
                         % (label, period_peak, peak["value"]))
        period_peak = last_peak = peak["value"]
        if hold and cycle < hold_end:
            lower, upper = held_cells_window(cfg, scenario, frames, final_phase, feed, cycle)
            print("%s: the model's packets give %d to %d cells" % (label, lower, upper))
            if not lower <= count["value"] <= upper:
                failures.add("%s: CELLS %d outside %d to %d" % (label, count["value"], lower, upper))
            rising.append(count["value"])
    if hold and (len(rising) < 2 or rising != sorted(set(rising))):
        failures.add("feed %d cells: CELLS read %s during the hold, it must rise over at least two "
                     "reads" % (feed, rising))


# FIRST CYCLE AFTER RESET
def check_abandon_polls(cfg, scenario, model, frames, outdir, final_phase, failures):
    """Each poll of STATUS.ABANDONING must first see the bit set, must not end before the last
    payload beat of the packets the disable cut off, and must end early enough that no frame of
    the feed starts between the real enable and the cycle the model gives it."""
    polls, _, _ = snapshot_logs(outdir, final_phase)
    addresses = []
    with open(os.path.join(outdir, "csr.log")) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "S" and int(parts[1]) == final_phase:
                addresses.append(int(parts[2], 16))
    for entry in scenario.get("feed_control", []):
        if not entry.get("after_poll"):
            continue
        feed, enable = int(entry["feed"]), int(entry["cycle"])
        status = atk_regs.feed(feed, atk_regs.FEED_STATUS)
        found = [poll for poll, addr in zip(polls, addresses) if addr == status]
        if not found:
            failures.add("feed %d: no poll of STATUS.ABANDONING was logged" % feed)
            continue
        poll = found.pop(0)
        ends = [end for other, disable, end, _ in model.abandoned
                if other == feed and disable < enable]
        print("feed %d: STATUS %x at the first of %d reads, ABANDONING clear at cycle %d, last "
              "payload beat of a cut-off packet at %d" % (feed, poll["first"], poll["reads"],
                                                          poll["end"], max(ends or [-1])))
        if not poll["first"] & atk_regs.FEED_STATUS_ABANDONING:
            failures.add("feed %d: STATUS.ABANDONING already clear at the first read (cycle %d)"
                         % (feed, poll["start"]))
        if ends and poll["end"] < max(ends):
            failures.add("feed %d: ABANDONING clear at cycle %d, before the last payload beat of a "
                         "cut-off packet at %d" % (feed, poll["end"], max(ends)))
        starts = []
        for frame in frames:
            if frame["phase"] != final_phase:
                continue
            parsed = atk_model.parse_frame(cfg, frame)
            if parsed.feed == feed and poll["end"] <= parsed.pkt_cycle + 8 <= enable + 8:
                starts.append(parsed.pkt_cycle)
        if poll["end"] + 16 > enable or starts:
            failures.add("feed %d: enable after the poll at cycle %d and in the model at %d, "
                         "frames of the feed starting between: %s" % (feed, poll["end"], enable,
                                                                      starts))


def check_first_access(scenario, outdir, failures):
    with open(os.path.join(outdir, "csr.log")) as handle:
        lines = [line.split() for line in handle if line.startswith("F ")]
    if len(lines) != 1:
        failures.add("first access: %d results logged, 1 expected" % len(lines))
        return
    addr, data = int(lines[0][2], 16), int(lines[0][3], 16)
    aw, w, b, bresp, ar, r, rresp = (int(value) for value in lines[0][4:11])
    rdata = int(lines[0][11], 16)
    print("first access to %04x: aw %d, w %d, b %d (resp %d), ar %d, r %d (resp %d), read %08x"
          % (addr, aw, w, b, bresp, ar, r, rresp, rdata))
    if aw != 0 or w != 0:
        failures.add("first access: write address and data taken in cycles %d and %d, not in the "
                     "first cycle after reset" % (aw, w))
    if bresp != 0 or rresp != 0:
        failures.add("first access: bresp %d, rresp %d" % (bresp, rresp))
    if not 0 <= b < r:
        failures.add("first access: read answered in cycle %d, write in cycle %d, but the write "
                     "goes first after reset" % (r, b))
    if rdata != data:
        failures.add("first access: read %08x, written %08x" % (rdata, data))


# BANKS DECIDING TOGETHER
def check_coincidence(cfg, scenario, model, outdir, counters, failures):
    """Coverage of the stimulus: cycles in which enough of the given banks decided a match."""
    rule = scenario["coincidence"]
    decided = collections.defaultdict(set)
    for bank in range(cfg.num_banks):
        path = os.path.join(outdir, "bank%d.log" % bank)
        if not os.path.exists(path):
            failures.add("coincidence: bank %d wrote no decision log" % bank)
            return
        with open(path) as handle:
            for line in handle:
                decided[int(line.split()[0])].add(bank)
    banks, need = set(rule["banks"]), int(rule["need"])
    cycles = sum(1 for group in decided.values() if len(group & banks) >= need)
    holds = [counters.get(("bank", bank, "STATS_HOLD"), 0) for bank in range(cfg.num_banks)]
    samples = sum(len(values) for values in model.join_hist.values())
    print("banks %s: %d cycles with %d or more matches, STATS_HOLD per bank %s, %d join samples "
          "in the model" % (sorted(banks), cycles, need, holds, samples))
    if cycles < int(rule.get("min_cycles", 1)):
        failures.add("banks %s: %d cycles with %d matches, the stimulus needs %d"
                     % (sorted(banks), cycles, need, int(rule.get("min_cycles", 1))))

# STIMULUS COVERAGE
def check_stimulus(cfg, scenario, model, frames, final_phase, failures):
    """Count what the frames of one feed exercise, and fail when a needed item is missing."""
    rule = scenario["stimulus_needs"]
    feed = int(rule.get("feed", 0))
    seen = collections.Counter()
    last_first = {}
    for frame in frames:
        if frame["phase"] != final_phase:
            continue
        parsed = atk_model.parse_frame(cfg, frame)
        if parsed.feed != feed or parsed.kind not in ("packet", "heartbeat"):
            continue
        if parsed.kind == "heartbeat":
            seen["heartbeats"] += 1
            continue
        seen["packets"] += 1
        seen["truncated"] += int(parsed.truncated)
        seen["recovery"] += int(parsed.line == 2)
        key = (parsed.line, parsed.session)
        if key in last_first and parsed.seq < last_first[key]:
            seen["reordered"] += 1
        last_first[key] = max(parsed.seq, last_first.get(key, parsed.seq))
    for name in ("HELD", "SESSIONS", "LOST", "GAPS"):
        seen[name.lower()] = model.counters.get(("feed", feed, name), 0)
    print("stimulus of feed %d: %s" % (feed, ", ".join("%s %d" % item for item in sorted(seen.items()))))
    for name, need in sorted(rule.items()):
        if name != "feed" and seen[name] < int(need):
            failures.add("stimulus: %d %s on feed %d, the scenario needs %d" % (seen[name], name, feed,
                                                                              int(need)))


# STARTS IN ONE CYCLE
def check_same_cycle_starts(scenario, outdir, failures):
    """Coverage of the stimulus: cycles in which the first message of a packet of the feed came on
    every listed port."""
    rule = scenario["same_cycle_starts"]
    feed, ports = int(rule["feed"]), [int(port) for port in rule["ports"]]
    starts = collections.defaultdict(set)
    for port in ports:
        path = os.path.join(outdir, "events%d.log" % port)
        if not os.path.exists(path):
            failures.add("same-cycle starts: port %d wrote no event log" % port)
            return
        with open(path) as handle:
            for line in handle:
                cycle, kind, event_feed, _, index = (int(value) for value in line.split()[:5])
                if kind == 1 and event_feed == feed and index == 0:
                    starts[cycle].add(port)
    cycles = sorted(cycle for cycle, seen in starts.items() if seen == set(ports))
    print("same-cycle starts of feed %d on ports %s: cycles %s" % (feed, ports, cycles))
    if len(cycles) < int(rule.get("min_cycles", 1)):
        failures.add("same-cycle starts: %d cycles with a first message on ports %s, the stimulus "
                     "needs %d" % (len(cycles), ports, int(rule.get("min_cycles", 1))))


# STARTS SHARING THE START GRANT
def check_start_grant(scenario, cfg, outdir, text, failures):
    """Starts of every port in distinct cycles, and coverage of the stimulus: heartbeats that started
    within a cycle of another port's packet start, so that the two met at the grant."""
    rule = scenario["start_grant"]
    events = read_port_events(cfg, outdir, go_cycle_of(text))
    starts = collections.defaultdict(list)
    for port, rows in events.items():
        for cycle, kind, _, _, _, heartbeat, _ in rows:
            if kind in (0, 3):
                starts[cycle].append((port, kind == 0 and heartbeat == 1))
    crowded = sorted(cycle for cycle, items in starts.items() if len(items) > 1)
    if crowded:
        failures.add("start grant: %d cycles with more than one PKT, heartbeat or REFUSED event, "
                     "first at cycle %d" % (len(crowded), crowded[0]))
    met = 0
    for cycle, items in starts.items():
        for port, beat in items:
            if not beat:
                continue
            near = starts.get(cycle - 1, []) + starts.get(cycle + 1, [])
            if any(other != port and not other_beat for other, other_beat in near):
                met += 1
    beats = sum(1 for items in starts.values() for _, beat in items if beat)
    print("start grant: %d starts, %d heartbeats, %d heartbeats a cycle from another port's packet "
          "start" % (sum(len(items) for items in starts.values()), beats, met))
    if met < int(rule.get("min_met", 1)):
        failures.add("start grant: %d heartbeats met another port's packet start, the stimulus needs %d"
                     % (met, int(rule.get("min_met", 1))))


# MESSAGES OF ONE NUMBER IN ONE CYCLE
def check_same_cycle_messages(scenario, model, failures):
    """Coverage of the stimulus: numbers of the feed whose MSG events came on lines A and B in one port
    cycle, so that the sequencer had to decide the race by line order."""
    rule = scenario["same_cycle_messages"]
    feed = int(rule["feed"])
    if model.port_timing is None:
        failures.add("same-cycle messages: the model has no port event cycles")
        return
    cycles = collections.defaultdict(lambda: collections.defaultdict(set))
    for parsed in model.parsed:
        if parsed.feed != feed or parsed.port_cycles is None or parsed.line == 2:
            continue
        for cycle, kind, msg in parsed.port_cycles:
            if kind == "message":
                cycles[(parsed.session, parsed.seq + msg["index"])][parsed.line].add(cycle)
    numbers = sorted(number for (_, number), lines in cycles.items() if lines[0] & lines[1])
    print("numbers of feed %d with A and B messages in one cycle: %d%s" % (
        feed, len(numbers), " (%s)" % " ".join(str(number) for number in numbers[:12]) if numbers else ""))
    if len(numbers) < int(rule.get("min_numbers", 1)):
        failures.add("same-cycle messages: %d numbers of feed %d came on A and B in one cycle, the stimulus "
                     "needs %d" % (len(numbers), feed, int(rule.get("min_numbers", 1))))


# PORT EVENT TIMING
def read_port_events(cfg, outdir, go_cycle):
    """Events of the final phase on every port's event bus, with cycles counted from its traffic start."""
    events = {}
    for port in range(cfg.num_ports):
        path = os.path.join(outdir, "events%d.log" % port)
        if not os.path.exists(path):
            raise RuntimeError("port %d wrote no event log" % port)
        rows = []
        with open(path) as handle:
            for line in handle:
                values = [int(value) for value in line.split()]
                if len(values) != 7:
                    raise RuntimeError("events%d.log: unparsed line %r" % (port, line))
                if values[0] >= go_cycle:
                    rows.append(tuple([values[0] - go_cycle] + values[1:]))
        events[port] = rows
    return events


def timed_control(cfg, scenario, outdir, final_phase, go_cycle):
    """The feed writes, a disable with the cycle of its response (cycle D), counted from the traffic
    start as the event buses are. Another write is placed at the cycle the scenario gives it, or in
    the cycle after the response of the write ahead of it when that is later, because the slave
    executes one access at a time."""
    responses = []
    with open(os.path.join(outdir, "csr.log")) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "D" and int(parts[1]) == final_phase:
                if len(parts) != 6:
                    return None, "csr.log: unparsed write response %r" % line
                if int(parts[4]) >= go_cycle:
                    responses.append((int(parts[2], 16), int(parts[4]) - go_cycle))
    control = []
    position = 0
    previous = None
    for entry in scenario.get("feed_control", []):
        feed = int(entry["feed"])
        offset = atk_regs.FEED_LINES if entry.get("reg") == "lines" else atk_regs.FEED_CTRL
        addr = atk_regs.feed(feed, offset)
        while position < len(responses) and responses[position][0] != addr:
            position += 1
        if position == len(responses):
            return None, "no write response logged for the write of %04x at cycle %s" % (addr, entry["cycle"])
        timed = dict(entry)
        disable = entry.get("reg") != "lines" and not int(entry["ctrl"]) & 1
        if disable and not entry.get("after_poll"):
            timed["cycle"] = responses[position][1]
        elif previous is not None and not entry.get("after_poll"):
            timed["cycle"] = max(int(entry["cycle"]), previous + 1)
        print("feed %d: write of %04x started at cycle %s, response at cycle %d, model cycle %s"
              % (feed, addr, entry["cycle"], responses[position][1], timed["cycle"]))
        previous = responses[position][1]
        control.append(timed)
        position += 1
    return control, None


def port_timed_model(args, scenario, cfg, frames, final_phase, model, outdir, text, failures):
    """Run the model again with every event in the cycle its port sent it. When that changes what the
    testbench checks during the simulation, the simulation runs again with the new expectations, and
    its event buses must repeat the first run's exactly."""
    go_cycle = go_cycle_of(text)
    if go_cycle is None:
        return text, "no traffic start in the simulator log", model
    try:
        events = read_port_events(cfg, outdir, go_cycle)
    except RuntimeError as problem:
        return text, str(problem), model
    control, problem = timed_control(cfg, scenario, outdir, final_phase, go_cycle)
    if problem:
        return text, problem, model
    timed = atk_model.Model(cfg).run([f for f in frames if f["phase"] == final_phase],
                                     control=control, port_events=events)
    for problem in timed.port_timing[:20]:
        failures.add("event bus: " + problem)
    if len(timed.port_timing) > 20:
        failures.add("event bus: %d more differences" % (len(timed.port_timing) - 20))
    write_model_summary(timed, outdir)
    expected = {feed: timed.stream_beats(feed) for feed in range(cfg.num_feeds)}
    commands, _ = command_list(scenario, cfg, timed, frames)
    if expected == {feed: model.stream_beats(feed) for feed in range(cfg.num_feeds)} and \
            commands == command_list(scenario, cfg, model, frames)[0]:
        print("model with port event cycles: same expectations")
        return text, None, timed
    print("model with port event cycles: %d stream packets, %d matches, rings %s" % (
        sum(len(s) for s in timed.streams), len(timed.matches), [len(r) for r in timed.rings]))
    if args.compare_only:
        return text, "the simulation ran with other expectations than the port-timed model", timed
    expect_files(cfg, timed, outdir)
    write_hex(os.path.join(outdir, "cmds.hex"), commands, 16)
    print("simulation runs again with the port-timed expectations")
    text, error = sim_run(args, scenario, outdir, build_of(scenario), final_phase)
    if error:
        return text, error, timed
    again = go_cycle_of(text)
    try:
        repeat = read_port_events(cfg, outdir, again) if again is not None else None
    except RuntimeError as problem:
        return text, str(problem), timed
    if repeat != events:
        return text, "the event buses differ between the two simulations", timed
    return text, None, timed


def build_of(scenario):
    return scenario.get("build", "large")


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
    parser.add_argument("--netlist", action="store_true",
                        help="the simulator runs a netlist, which has no bound monitors, so the checks of "
                             "the event buses and the bank logs do not run and those that need them fail")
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
    if scenario.get("stimulus_needs"):
        check_stimulus(cfg, scenario, model, frames, final_phase, failures)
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
    if not error and args.netlist:
        print("netlist: no event bus logs, the model keeps the beat cycles of the events")
    elif not error:
        text, error, model = port_timed_model(args, scenario, cfg, frames, final_phase, model, outdir,
                                              text, failures)
    if error:
        failures.add(error)
    else:
        tail = [line for line in text.splitlines() if line.strip()]
        errors = [line for line in tail if "%Error" in line or "Error:" in line
                  or line.startswith("ERROR:") or line.startswith("MISMATCH")]
        for line in errors[:20]:
            print("sim: " + line)

        # A bound checker or assertion that fires fails the run, whatever the testbench printed.
        fired = [line for line in errors if not line.startswith("MISMATCH")]
        if fired:
            failures.add("%d simulator errors, %d from bound checkers, first: %s" % (
                len(fired), sum("dv/checkers/" in line for line in fired), fired[0].strip()))
        exits = [line for line in tail if line.startswith("simulator exit ")]
        if exits:
            failures.add(exits[-1])
        verdicts = [line.strip() for line in tail
                    if line.strip() == "PASS" or line.strip().startswith("FAIL")]
        if verdicts != ["PASS"]:
            failures.add("testbench verdict %s" % (verdicts or "missing"))
        for line in tail:
            if line.startswith("port ") or line.startswith("cycles "):
                print("sim: " + line)
        cells = [line for line in tail if line.startswith("cells after drain:")]
        if len(cells) != 1:
            failures.add("cell leak check: %d reports after the drain, 1 expected" % len(cells))
        else:
            print("sim: " + cells[0])
        csr_values = read_csr(outdir, final_phase)
        cleared = {}
        if scenario.get("during") and any(s["op"] == "snapshot" for s in scenario["during"]):
            cleared = check_snapshots(cfg, scenario, model, frames, outdir, final_phase, failures)
            for key, value in cleared.items():
                model.counters[key] -= value

        # RINGS
        # Counters cleared by a snapshot under traffic are added back for the ring totals.
        totals = counter_values(cfg, scenario, csr_values)
        for key, value in cleared.items():
            if key in totals:
                totals[key] += value
        before = len(failures.items)
        states = check_rings(cfg, scenario, model, outdir, final_phase, totals, text, failures)
        if scenario.get("reorder_counters") and any(
                item.startswith(("ring 2", "ring 3")) for item in failures.items[before:]):
            sequence_records(cfg, model, outdir, final_phase, text)
        if scenario.get("axi_reset") or scenario.get("check_producers"):
            producers = [value for _, value in csr_values[-4:]]
            if len(producers) != 4 or states is None:
                failures.add("producer reads missing or no memory log to compare them with")
            else:
                for ring, value in enumerate(producers):
                    if value != states[ring]["producer"]:
                        failures.add("ring %d: PROD %d, host view ends at %d"
                                     % (ring, value, states[ring]["producer"]))
                    elif scenario.get("check_producers"):
                        print("ring %d: PROD %d equals the records answered OKAY in the memory log"
                              % (ring, value))
        if scenario.get("record_timing"):
            check_record_timing(cfg, model, outdir, final_phase, text, failures)
        compare_stream_packets(cfg, model, outdir, final_phase, failures)
        if scenario.get("accounting"):
            check_accounting(scenario, outdir, final_phase, states, failures)
        counters = compare_counters(cfg, scenario, model, csr_values, failures)
        if "first_access" in scenario:
            check_first_access(scenario, outdir, failures)
        if any(entry.get("after_poll") for entry in scenario.get("feed_control", [])):
            check_abandon_polls(cfg, scenario, model, frames, outdir, final_phase, failures)
        if scenario.get("same_cycle_starts"):
            check_same_cycle_starts(scenario, outdir, failures)
        if scenario.get("same_cycle_messages"):
            check_same_cycle_messages(scenario, model, failures)
        if scenario.get("start_grant"):
            check_start_grant(scenario, cfg, outdir, text, failures)
        if scenario.get("coincidence"):
            check_coincidence(cfg, scenario, model, outdir,
                              counter_values(cfg, scenario, csr_values), failures)
        if scenario.get("reset", {}).get("alone") == "core":
            first_cycle_response(outdir, failures)
        if scenario.get("measure_latency"):
            latency_measure(cfg, model, outdir, text, failures)
        if scenario.get("sink_holds"):
            stream_timing(scenario, cfg, model, frames, outdir, text, final_phase, failures)
        if scenario.get("during") and any(s["op"] == "snapshot" for s in scenario["during"]):
            check_held_snapshots(cfg, scenario, model, frames, outdir, final_phase, failures)
        if scenario.get("cell_checks"):
            check_cell_reads(cfg, scenario, frames, outdir, final_phase, failures)

    if failures.items:
        print("%s: FAIL (%d mismatches)" % (scenario["name"], len(failures.items)))
        return 1
    print("%s: PASS" % scenario["name"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
