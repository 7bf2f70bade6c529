"""The drain cut of the small build's case on the large build, with a packet of 120 messages that is still
arriving at 25GbE when the drain ends."""

import ro_drain_cut_announced


def build():
    return ro_drain_cut_announced.build(name="ro_drain_cut_announced_large", build="large", seed=84,
                                        long_count=120)
