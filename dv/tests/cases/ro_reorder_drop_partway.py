"""Window of two: starts that meet a full window, each reorder drop with its record."""

from reorder_feed import copy, packet, scenario

# First a copy in 11-byte messages runs past the head still arriving at E while the window is full.
# Then packets whose first numbers lie inside held packets start against a full window.
SHORT = 9
LONG = 40


def build():
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        packet(200, 6, [copy("R", 600)]),
        packet(110, 41, [copy("A", 1000)], length=LONG),
        packet(100, 10, [copy("R", 1050)]),
        packet(100, 71, [copy("B", 1120)], length=SHORT),
        packet(151, 49, [copy("A", 3000), copy("B", 3300)]),
        packet(210, 5, [copy("A", 30000)]),
        packet(220, 5, [copy("A", 30500)]),
        packet(210, 10, [copy("B", 31000)]),
        packet(206, 4, [copy("R", 32000)]),
        packet(215, 5, [copy("R", 33000)]),
        packet(225, 5, [copy("A", 34000), copy("B", 34300)]),
    ]
    return scenario("ro_reorder_drop_partway", 44, packets, window=2, reorder_ns=20000,
                    recover_ns=20000)
