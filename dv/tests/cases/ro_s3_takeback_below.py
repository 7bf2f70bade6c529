"""Takeback of a session whose E is below 2^31."""

from ro_s3_takeback import build_takeback


def build():
    return build_takeback("ro_s3_takeback_below", 74, 1000)
