"""Session change while two holes are open with held packets on both sides of each."""

from reorder_feed import copy, packet, scenario


def build():
    old, new = "SESSION-01", "SESSION-02"
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)], session=old),
        packet(110, 10, [copy("A", 1000), copy("B", 1300)], session=old),
        packet(130, 10, [copy("A", 2000), copy("B", 2300)], session=old),
        packet(1, 10, [copy("A", 4000), copy("B", 4300)], session=new),
        packet(11, 10, [copy("A", 5000), copy("B", 5300)], session=new),
    ]
    return scenario("ro_session_two_holes", 24, packets, window=8, reorder_ns=30000,
                    recover_ns=30000)
