"""A truncated A packet with B's copy in shorter messages ahead of it: B's rest is received at arrival and streamed after A's part."""

from reorder_feed import copy, packet, scenario

# B carries the keys of A's messages in 11 bytes instead of 42, so it passes A in numbers while A's
# messages still come first. Message 191 is long, so A's END falls between B's messages 190 and 191
# with about 30 ns either side.
SHORT = 9
LONG = 40


def build():
    b_lengths = [SHORT] * 120
    b_lengths[91] = 200
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        packet(100, 120, [copy("A", 1000, keep=30, length=LONG)], length=LONG),
        packet(100, 120, [copy("B", 1050)], length=b_lengths),
        packet(220, 5, [copy("A", 3000), copy("B", 3300)]),
    ]
    return scenario("ro_takeover_truncated_owner", 41, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
