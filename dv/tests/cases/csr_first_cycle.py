"""A register write and a read of the same register offered together in the first cycle after
reset, then the smoke traffic. The write goes first after reset, so the read returns the new value."""

import os

import yaml


def build():
    with open(os.path.join(os.path.dirname(__file__), "smoke.yaml")) as handle:
        scenario = yaml.safe_load(handle)
    scenario["name"] = "csr_first_cycle"
    scenario["seed"] = 21
    scenario["first_access"] = [0x0024, 0xA5C30F69]
    scenario["final_checks"] = [[0x0024, 0xA5C30F69]]
    return scenario
