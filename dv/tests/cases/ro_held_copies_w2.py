"""A and B copies of two held packets at window 2: the two packets take the two slots."""

from ro_held_copies import build_copies


def build():
    return build_copies("ro_held_copies_w2", 66, 2)
