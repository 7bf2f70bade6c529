"""The disable's response comes one cycle after the port's header checks read the feed table, so the
packet is admitted and abandoned."""

import ro_disable_at_header


def build():
    return ro_disable_at_header.build("ro_disable_after_decision", "small", write_after=20)
