"""Early packets on A, B and recovery whose first messages arrive in one cycle, twice."""

from reorder_feed import copy, packet, scenario

# The ports are granted admission one a cycle, so their PKT events come in consecutive cycles in an order
# the model cannot know. A long first message lets every walker catch up, and the first MSG events of the
# three packets then come in one cycle. No packet of a group carries another's numbers, so the order of
# the starts changes no outcome.
FIRST_LENGTH = 400


def early(seq, line, t):
    entry = packet(seq, 5, [copy(line, t)])
    entry["msgs"][0]["len"] = FIRST_LENGTH
    return entry


def build():
    packets = [
        packet(90, 10, [copy("A", 0), copy("B", 300)]),
        early(120, "A", 1000),
        early(110, "B", 1000),
        early(130, "R", 1000),
        early(145, "A", 2500),
        early(140, "B", 2500),
        early(150, "R", 2500),
        packet(100, 10, [copy("A", 4000), copy("B", 4300)]),
        packet(115, 5, [copy("A", 5000), copy("B", 5300)]),
        packet(125, 5, [copy("R", 6000)]),
        packet(135, 5, [copy("A", 7000), copy("B", 7300)]),
        packet(155, 5, [copy("A", 8000), copy("B", 8300)]),
    ]
    result = scenario("ro_t5_same_cycle", 35, packets, window=8, reorder_ns=20000,
                      recover_ns=20000)
    result["same_cycle_starts"] = {"feed": 0, "ports": [0, 1, 2], "min_cycles": 2}
    return result
