"""A new session starts while a held packet of the old session is still arriving."""

from reorder_feed import copy, packet, scenario

# Message 130 of A's held packet is 400 bytes long, so B's new-session packet starts while A has
# received 110-129 and not 130.


def build():
    old, new = "SESSION-01", "SESSION-02"
    held = [20] * 51
    held[20] = 400
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)], session=old),
        packet(110, 51, [copy("A", 1000)], session=old, length=held),
        packet(1, 10, [copy("B", 1180)], session=new),
        packet(11, 10, [copy("A", 3000), copy("B", 3300)], session=new),
        packet(21, 10, [copy("A", 4000), copy("B", 4300)], session=new),
    ]
    return scenario("ro_session_arriving", 45, packets, window=8, reorder_ns=20000,
                    recover_ns=20000)
