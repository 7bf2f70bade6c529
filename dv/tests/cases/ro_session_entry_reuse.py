"""A held packet of the first session is released, and after a session change a held packet of the new
session takes the same index entry with the same key (number minus the session's first number). Its hole
takes the reveal time of the new packet, so the fill 300 cycles later closes it and nothing is lost."""

from reorder_feed import at, copy, feed_entry, packet, scenario

OLD, NEW = "SESSION-01", "SESSION-02"


# S1's 111 held and released, then S2's 12 held alone on the same entry and key
def held_on_reused_entry():
    return [
        packet(100, 1, [copy("A", at(0))], session=OLD),
        packet(111, 1, [copy("B", at(300))], session=OLD),
        packet(101, 10, [copy("A", at(600))], session=OLD),
        packet(1, 1, [copy("A", at(1000))], session=NEW),
        packet(12, 1, [copy("A", at(5000))], session=NEW),
    ]


def stimulus():
    return held_on_reused_entry() + [packet(2, 10, [copy("A", at(5300))], session=NEW)]


def reuse_feed():
    return feed_entry(8, 2000, 2000, lines=["A", "B"], start_seq=1, drain_to_ns=1000,
                      silence_to_ns=100000)


def expect(result):
    # 12 is held with nothing above it, so the hole 2-11 is due at 5000 + 768 cycles, long after the fill
    result["accounting"] = {
        "feed": 0, "session": NEW, "numbers": [1, 12],
        "lost_records": [],
        "stream": [[OLD, 100, 0], [OLD, 101, 0], [OLD, 111, 0], [NEW, 1, 0], [NEW, 2, 0], [NEW, 12, 0]],
    }
    result["ring_rules"] = {2: {"written": 0, "dropped": 0}, 3: {"written": 0, "dropped": 0}}
    result["counter_sums"] = {"feed REORDER": 0, "feed HELD": 2, "feed GAPS": 0, "feed LOST": 0,
                              "feed SESSIONS": 2, "feed STALE": 0}
    return result


def build(name="ro_session_entry_reuse", build="small", seed=131):
    return expect(scenario(name, seed, stimulus(), feed=reuse_feed(), build=build))
