"""Reset of 2 cycles while port 0 walks a packet of 300 short messages, then the smoke traffic again."""

import reset_one_cycle


def build():
    return reset_one_cycle.build("reset_two_cycles", 2)
