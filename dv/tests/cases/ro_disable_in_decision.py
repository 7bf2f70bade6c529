"""The disable's response comes in the cycle in which the port's header checks read the feed table,
so the packet counts as IGNORED."""

import ro_disable_at_header


def build():
    return ro_disable_at_header.build("ro_disable_in_decision", "small", write_after=19)
