"""Random feed protocol as in ro_random_1 with a window of 3, so that packets often find the window full."""

from reorder_random import build_random


def build():
    return build_random("ro_random_7", 7, window=3)
