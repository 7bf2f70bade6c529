"""The sweeper burst with other keys and domain seeds."""

import sweep_records_burst


def build():
    return sweep_records_burst.build(name="sweep_records_burst_2", seed=62)
