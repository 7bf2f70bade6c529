"""A heartbeat below a held head: two holes with their own ages, each declared lost once."""

from reorder_feed import copy, heartbeat, packet, scenario


def build():
    packets = [
        packet(47, 53, [copy("A", 0), copy("B", 400)]),
        heartbeat(153, [copy("A", 1000), copy("B", 1400)]),
        packet(206, 53, [copy("A", 4000), copy("B", 4400)]),
        packet(259, 53, [copy("A", 40000), copy("B", 40400)]),
    ]
    return scenario("ro_t2_heartbeat_below_head", 26, packets, window=8, reorder_ns=10000,
                    recover_ns=10000)
