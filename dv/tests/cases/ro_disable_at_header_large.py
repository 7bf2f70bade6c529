"""The disable at a packet's header decision in the large build."""

import ro_disable_at_header


def build():
    return ro_disable_at_header.build("ro_disable_at_header_large", "large")
