"""A and B copies of a held packet at window 1: B's copy is held as a copy and takes no slot."""

from ro_held_copies import build_copies


def build():
    return build_copies("ro_held_copies_w1", 65, 1)
