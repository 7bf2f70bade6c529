"""Forty matches into a match ring of sixteen records whose consumer never moves."""

import matched_keys


def build():
    return matched_keys.matches("ring_full", 9, 40)
