"""A session that runs past 2^32 numbers from its start, with held packets on both sides of that point."""

from reorder_feed import copy, heartbeat, packet, scenario

# Four heartbeats of at most 2^30 numbers each take E to 2^32 - 20, each hole declared lost after the
# timeouts while the lines are idle. Held packets then sit on both sides of 2^32 + 1, where a number's
# distance from the session's first number no longer fits in 32 bits. Keys are the numbers themselves,
# so no two numbers share one.
TOP = 1 << 32
MARKS = (1 << 30, 1 << 31, (1 << 31) + (1 << 30), TOP - 20)


def numbered(entry):
    for index, msg in enumerate(entry["msgs"]):
        msg["key"] = "%016x" % (entry["seq"] + index)
    return entry


def build():
    packets = [numbered(packet(1, 10, [copy("A", 0), copy("B", 300)]))]
    for number, mark in enumerate(MARKS):
        start = 1000.0 + 5000.0 * number
        packets.append(heartbeat(mark, [copy("A", start), copy("B", start + 300)]))
    packets += [numbered(entry) for entry in (
        packet(TOP + 10, 10, [copy("A", 22000)]),
        packet(TOP - 10, 10, [copy("A", 22500)]),
        packet(TOP - 20, 10, [copy("B", 23000)]),
        packet(TOP, 10, [copy("B", 23500)]),
        packet(TOP + 20, 5, [copy("A", 25000), copy("B", 25300)]),
    )]
    return scenario("ro_session_long", 50, packets, window=8, reorder_ns=2000, recover_ns=2000)
