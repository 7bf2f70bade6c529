"""Reset in the middle of the smoke traffic, then the same traffic again.

After the reset a heartbeat is offered on port 0 in the first cycle, so it waits
on tready through initialization and is taken before the ports are enabled, which
makes it an ignored frame. The rest follows 40 us later.
"""

import copy
import os

import yaml


def build():
    with open(os.path.join(os.path.dirname(__file__), "smoke.yaml")) as handle:
        scenario = yaml.safe_load(handle)
    scenario["name"] = "reset_mid"
    scenario["seed"] = 11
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
    scenario["packets"] = before + [probe] + after
    scenario["reset"] = {"after_cycles": 900, "cycles": 3, "probe": True}
    return scenario
