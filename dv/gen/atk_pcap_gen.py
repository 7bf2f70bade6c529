"""Scenario definitions to pcap frames with scapy, plus the sof and port side file."""

import importlib.util
import ipaddress
import json
import os
import random
import struct
import sys

import yaml
from scapy.all import Dot1AD, Dot1Q, Ether, IP, Raw, UDP, wrpcap

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import atk_config  # noqa: E402

SRC_MAC = "02:00:00:00:00:01"
DST_MAC = "01:00:5e:01:01:01"
SRC_IP = "10.0.0.1"


def load_scenario(path):
    if path.endswith(".py"):
        sys.path.insert(0, os.path.dirname(os.path.abspath(path)))
        spec = importlib.util.spec_from_file_location("case", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        scenario = module.build()
    else:
        with open(path) as handle:
            scenario = yaml.safe_load(handle)
    scenario.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    return scenario


def session_bytes(value):
    if isinstance(value, bytes):
        data = value
    elif isinstance(value, int):
        data = value.to_bytes(10, "big")
    else:
        data = str(value).encode()
    return (data + bytes(10))[:10]


def key_bytes(value):
    if isinstance(value, int):
        return value.to_bytes(8, "big")
    return bytes.fromhex(str(value))


def message_body(msg, seq):
    """Type byte, key bytes at offset 1, then a filler that names the sequence number."""
    length = int(msg.get("len", 24))
    body = bytearray([int(msg.get("type", 0x41)) & 0xFF])
    body += key_bytes(msg.get("key", 0))
    filler = struct.pack(">Q", seq & 0xFFFFFFFFFFFFFFFF)
    while len(body) < length:
        body += filler[: length - len(body)]
    return bytes(body[:length])


def sudp_payload(packet):
    seq = int(packet["seq"])
    msgs = packet.get("msgs", [])
    count = int(packet.get("count", len(msgs)))
    data = bytearray(session_bytes(packet.get("session", "SESSION-01")))
    data += struct.pack(">QH", seq, count)
    for index, msg in enumerate(msgs):
        body = message_body(msg, seq + index)
        length = int(msg.get("len_field", len(body)))
        data += struct.pack(">H", length) + body
    data += bytes.fromhex(packet.get("extra", ""))
    return bytes(data)


def find_group(cfg, feed, line, port):
    for entry in cfg.groups:
        if entry["feed"] == feed and entry["line"] == line and entry["port"] == port:
            return entry
    for entry in cfg.groups:
        if entry["feed"] == feed and entry["line"] == line:
            return entry
    raise KeyError("no group for feed %d line %d" % (feed, line))


def build_frame(cfg, packet, copy):
    """Return (scapy packet, raw bytes, intent) for one copy of a packet."""
    line = atk_config.LINES[copy.get("line", "A")]
    feed = int(copy.get("feed", packet.get("feed", 0)))
    port = int(copy.get("port", cfg.feed_port(feed, line)))
    group = find_group(cfg, feed, line, port)
    dst_ip = str(ipaddress.IPv4Address(copy.get("ip", group["ip"])))
    dst_udp = int(copy.get("udp", group["udp"]))
    payload = sudp_payload(dict(packet, **copy.get("override", {})))
    fault = copy.get("fault", "")

    frame = Ether(src=SRC_MAC, dst=DST_MAC)
    vlans = copy.get("vlan", [])
    if fault == "three_tags":
        vlans = [100, 200, 300]
    for depth, vid in enumerate(vlans):
        if depth == 0 and copy.get("outer_qinq", False):
            frame = frame / Dot1AD(vlan=vid)
        else:
            frame = frame / Dot1Q(vlan=vid)
    ip_args = dict(src=SRC_IP, dst=dst_ip, ttl=16, id=int(copy.get("ip_id", 1)))
    if fault == "ip_options":
        ip_args["options"] = [b"\x01\x01\x01\x00"]
    if fault == "fragment":
        ip_args["flags"] = "MF"
    if fault == "not_udp":
        ip_args["proto"] = 6
    udp_layer = UDP(sport=40000, dport=dst_udp)
    frame = frame / IP(**ip_args) / udp_layer / Raw(payload)
    raw = bytearray(bytes(frame))
    eth_len = 14 + 4 * len(vlans)
    ihl = (raw[eth_len] & 0xF) * 4

    # Header faults are applied after scapy fills lengths and checksums.
    def fix_ip_checksum():
        raw[eth_len + 10: eth_len + 12] = b"\x00\x00"
        total = 0
        for index in range(0, ihl, 2):
            total += (raw[eth_len + index] << 8) | raw[eth_len + index + 1]
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        raw[eth_len + 10: eth_len + 12] = struct.pack(">H", (~total) & 0xFFFF)

    if fault == "bad_checksum":
        raw[eth_len + 10] ^= 0x5A
    elif fault == "bad_version":
        raw[eth_len] = 0x60 | (raw[eth_len] & 0xF)
        fix_ip_checksum()
    elif fault == "bad_ihl":
        raw[eth_len] = 0x44
        fix_ip_checksum()
    elif fault == "udp_len_mismatch":
        udp_off = eth_len + ihl
        value = struct.unpack(">H", raw[udp_off + 4: udp_off + 6])[0] - 4
        raw[udp_off + 4: udp_off + 6] = struct.pack(">H", value)
    elif fault == "short_payload":
        # UDP payload below the 20-byte header: keep the frame, shrink both lengths.
        udp_off = eth_len + ihl
        new_udp = 8 + 12
        raw[udp_off + 4: udp_off + 6] = struct.pack(">H", new_udp)
        raw[eth_len + 2: eth_len + 4] = struct.pack(">H", ihl + new_udp)
        fix_ip_checksum()
        del raw[udp_off + new_udp:]
    elif fault == "not_ipv4":
        raw[eth_len - 2: eth_len] = b"\x86\xdd"

    if "truncate" in copy:
        del raw[int(copy["truncate"]):]
    pad = int(copy.get("pad", 0))
    if pad:
        raw += bytes(pad)
    while len(raw) < 60:
        raw += b"\x00"

    intent = dict(vlans=len(vlans), dst_ip=dst_ip, dst_udp=dst_udp,
                  udp_len=8 + len(payload), ip_len=ihl + 8 + len(payload), fault=fault,
                  truncated="truncate" in copy,
                  before_enable=bool(copy.get("before_enable", False)))
    return bytes(raw), intent, port


def generate(scenario, outdir):
    cfg = atk_config.Config(scenario.get("build", "large"), scenario["config"])
    frames = []
    for packet in scenario.get("packets", []):
        for copy in packet.get("copies", [{"line": "A", "t": packet.get("t", 0)}]):
            raw, intent, port = build_frame(cfg, packet, copy)
            base = int(scenario.get("sof_base", atk_config.ns_to_q16(1000000)))
            sof = (base + atk_config.ns_to_q16(float(copy.get("t", 0.0)))) & ((1 << 64) - 1)
            frames.append(dict(port=port, sof=sof, raw=raw, intent=intent,
                               order=float(copy.get("t", 0.0)),
                               phase=int(packet.get("phase", 0))))
    frames.sort(key=lambda f: (f["phase"], f["order"]))

    os.makedirs(outdir, exist_ok=True)
    scapy_frames = []
    for index, frame in enumerate(frames):
        packet = Ether(frame["raw"])
        # The pcap record time is only the file order; the sof is in the side file.
        packet.time = index * 1e-6
        scapy_frames.append(packet)
    pcap_path = os.path.join(outdir, "stimulus.pcap")
    wrpcap(pcap_path, scapy_frames)
    side = [dict(index=i, port=f["port"], sof=f["sof"], phase=f["phase"], intent=f["intent"])
            for i, f in enumerate(frames)]
    with open(os.path.join(outdir, "stimulus.json"), "w") as handle:
        json.dump(dict(name=scenario["name"], frames=side), handle, indent=1)
    return pcap_path, side


def main():
    import argparse
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("outdir")
    args = parser.parse_args()
    scenario = load_scenario(args.scenario)
    pcap_path, side = generate(scenario, args.outdir)
    print("%s: %d frames" % (pcap_path, len(side)))


if __name__ == "__main__":
    random.seed(1)
    main()
