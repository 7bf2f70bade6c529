"""Feed 0 is disabled on line A while its port decides the header of a 16-message packet and asks for its
admission, so the sequencer takes that packet's PKT after the disable and gives it its outcome."""

from reorder_feed import CLOCK_NS, copy, feed_entry, packet, scenario

# The second packet starts at 3 us. The write is started the given number of cycles after its first beat
# is due, and its response (cycle D) comes four cycles later, while the port still decides the header.
# The header decision takes longer in the small build.
PACKET_NS = 3000.0
WRITE_AFTER = {"small": 22, "large": 10}


def build(name="ro_disable_at_header", build_name="small", write_after=None):
    packets = [packet(1, 16, [copy("A", 0.0)]), packet(17, 16, [copy("A", PACKET_NS)])]
    feed = feed_entry(8, 20000, 20000)
    feed["lines"] = ["A"]
    result = scenario(name, 46, packets, feed=feed, build=build_name)
    if write_after is None:
        write_after = WRITE_AFTER[build_name]
    first_beat = int(PACKET_NS / CLOCK_NS)
    result["feed_control"] = [{"cycle": first_beat + write_after, "feed": 0, "ctrl": 2}]
    return result
