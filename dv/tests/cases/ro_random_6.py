"""Random feed protocol as in ro_random_1, with B's copies 1.0 to 1.4 us behind A's."""

from reorder_random import build_random


def build():
    return build_random("ro_random_6", 6, skew=(1000.0, 400.0))
