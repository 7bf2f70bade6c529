"""Holes whose held packets arrive in the opposite order of their packet times."""

from reorder_feed import copy, packet, scenario

# A's early packet is queued behind a long duplicate frame on its port, so its PKT comes after B's
# early packet while its packet time is earlier. Each hole must age from A's time. In the second round
# recovery fills part of the hole before its gap record.


def build():
    packets = [
        packet(40, 60, [copy("B", 0), copy("A", 1000)]),
        packet(130, 10, [copy("A", 1100)]),
        packet(120, 10, [copy("B", 1300)]),
        packet(60, 40, [copy("A", 20000)]),
        packet(160, 10, [copy("A", 20100)]),
        packet(150, 10, [copy("B", 20250)]),
        packet(140, 5, [copy("R", 23000)]),
        packet(170, 5, [copy("A", 40000), copy("B", 40300)]),
    ]
    return scenario("ro_hole_age_falling", 46, packets, window=8, reorder_ns=5000,
                    recover_ns=5000)
