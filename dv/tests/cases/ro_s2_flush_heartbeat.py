"""A heartbeat shows a hole that both lines lost, its gap record goes out at the reorder timeout, and the
session changes before the recovery timeout: the flush declares the hole lost with the session reason."""

from reorder_feed import copy, heartbeat, packet, scenario


def build():
    old, new = "SESSION-01", "SESSION-02"
    packets = [
        packet(1000, 10, [copy("A", 0), copy("B", 300)], session=old),
        heartbeat(1053, [copy("A", 1000), copy("B", 1300)], session=old),
        packet(1, 10, [copy("A", 10000), copy("B", 10300)], session=new),
        packet(11, 10, [copy("A", 11000), copy("B", 11300)], session=new),
    ]
    return scenario("ro_s2_flush_heartbeat", 72, packets, window=8, reorder_ns=5000, recover_ns=20000)
