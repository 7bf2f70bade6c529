"""Window of two: copies dropped from a message inside the packet, each with its reorder-drop record."""

from reorder_feed import copy, packet, scenario

# First a live copy in 11-byte messages runs past the head still arriving at E while the window is
# full, so it is dropped from 151. Then a packet whose first number a held packet carries finds the
# window full and is dropped above the covered number.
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
