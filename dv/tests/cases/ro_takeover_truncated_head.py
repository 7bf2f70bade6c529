"""A held packet at E truncates while B's copy in short messages runs past its cut, so B receives the numbers after the cut."""

from reorder_feed import copy, packet, scenario

# Recovery fills 100-109 while A's 110-200 is held, so the head carries E. B's copy, in 11-byte messages,
# then runs ahead of A, with DUP verdicts for the numbers A received. Message 142 of B is long, so A's END after 129 falls between
# B's messages 141 and 142.
SHORT = 9
LONG = 40


def build():
    b_lengths = [SHORT] * 101
    b_lengths[42] = 200
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        packet(110, 91, [copy("A", 1000, keep=20, length=LONG)], length=LONG),
        packet(100, 10, [copy("R", 1050)]),
        packet(100, 101, [copy("B", 1092)], length=b_lengths),
        packet(201, 5, [copy("A", 3000), copy("B", 3300)]),
    ]
    return scenario("ro_takeover_truncated_head", 42, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
