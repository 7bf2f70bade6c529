"""The final packet is lost on both lines, a heartbeat reveals it, and the loss falls in the idle time."""

from reorder_feed import copy, heartbeat, packet, scenario


def build():
    packets = [
        packet(1, 2, [copy("A", 0), copy("B", 300)]),
        packet(3, 2, [copy("A", 1000), copy("B", 1300)]),
        heartbeat(7, [copy("A", 3000), copy("B", 3300)]),
        packet(7, 1, [copy("A", 60000), copy("B", 60300)]),
    ]
    return scenario("ro_heartbeat_idle", 23, packets, window=8, reorder_ns=10000,
                    recover_ns=10000)
