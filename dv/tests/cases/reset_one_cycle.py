"""Reset of one cycle while port 0 walks a packet of 300 short messages, then the smoke traffic again.

Each message is 9 bytes with its length field, the shortest average at which tready stays high at line
rate, so the walk makes a message event about every cycle. The reset removes messages whose verdicts are
still in the sequencer's pipeline, and the time base has been loaded before it. After the reset a heartbeat
is offered at once and is ignored before the ports are enabled, and the smoke traffic and the long packet
follow 40 us later and are compared with the model.
"""

import copy
import os

import yaml

WALK_NS = 4000.0
WALK_MESSAGES = 300
# The reset comes about 150 cycles into the walk of the long packet.
RESET_AFTER_CYCLES = 1700


def walk_packet(phase, start_ns):
    msgs = [{"type": 0x41, "key": "%016x" % (0x5A000000 + index), "len": 7}
            for index in range(WALK_MESSAGES)]
    return {"feed": 0, "seq": 8, "msgs": msgs, "phase": phase,
            "copies": [{"line": "A", "t": start_ns}]}


def build(name="reset_one_cycle", cycles=1):
    with open(os.path.join(os.path.dirname(__file__), "smoke.yaml")) as handle:
        scenario = yaml.safe_load(handle)
    scenario["name"] = name
    scenario["seed"] = 12
    before = copy.deepcopy(scenario["packets"])
    after = copy.deepcopy(scenario["packets"])
    for packet in before:
        packet["phase"] = 0
    for packet in after:
        packet["phase"] = 1
        for line_copy in packet["copies"]:
            line_copy["t"] = line_copy["t"] + 40000
    probe = {"feed": 0, "seq": 1, "count": 0, "msgs": [], "phase": 1,
             "copies": [{"line": "A", "t": 0, "before_enable": True}]}
    scenario["packets"] = before + [walk_packet(0, WALK_NS), probe] + after + \
        [walk_packet(1, 40000 + WALK_NS)]
    scenario["reset"] = {"after_cycles": RESET_AFTER_CYCLES, "cycles": cycles, "probe": True}
    return scenario
