"""Long B packets across two held packets each, so every number is received once, joined once and streamed once."""

from reorder_feed import copy, packet, scenario


def build():
    packets = [
        packet(150, 3, [copy("A", 0), copy("B", 300)]),
        packet(161, 3, [copy("A", 1000), copy("B", 1300)]),
        packet(166, 3, [copy("A", 1600), copy("B", 1900)]),
        packet(153, 23, [copy("B", 3000)]),
        packet(176, 5, [copy("A", 4000), copy("B", 4300)]),
        packet(184, 2, [copy("A", 6000), copy("B", 6300)]),
        packet(188, 8, [copy("A", 6600), copy("B", 6900)]),
        packet(181, 10, [copy("B", 8000)]),
        packet(196, 5, [copy("A", 9000), copy("B", 9300)]),
    ]
    return scenario("ro_t4_two_held", 40, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
