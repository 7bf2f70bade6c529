"""A live copy runs past a held head still arriving at E, over numbers another held packet carries."""

from reorder_feed import copy, packet, scenario

# The head is recovery's 110-150 in 42-byte messages. A fills 100-109 and its 151-160 is held behind the
# head. B's copy of 100-170 in 11-byte messages passes the head at 151 while A's entry carries 151-160,
# so B is held from 161 only.
SHORT = 9
LONG = 40


def build():
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        packet(110, 41, [copy("R", 1000)], length=LONG),
        packet(100, 10, [copy("A", 1050)]),
        packet(151, 10, [copy("A", 1160)]),
        packet(100, 71, [copy("B", 1120)], length=SHORT),
        packet(171, 5, [copy("A", 3000), copy("B", 3300)]),
    ]
    return scenario("ro_m2_carried", 43, packets, window=8, reorder_ns=20000, recover_ns=20000)
