"""Random feed protocol with independent losses, reordering, truncations, heartbeats and a session change."""

from reorder_random import build_random


def build():
    return build_random("ro_random_1", 1)
