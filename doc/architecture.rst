Microarchitecture
=================

atka-fh is one synchronous block on ``clk`` with the synchronous reset ``rst``. The only other reset,
``axi_rst``, belongs to the host interconnect and holds nothing but the ring DMA's burst-completion stage, so a
burst the interconnect has accepted is always finished. There is no clock crossing.

Every message takes the live path. A port's parser releases a message event as soon as the message's last byte
has arrived, the port's key extractor and hasher turn it into a join operation, and the operation waits in a
short delay line until the feed's sequencer has decided whether this copy is the first one. Delivered copies of
lines A and B go through the crossbar to the bank that owns their key. The packet buffer keeps every admitted
packet until the feed's output lane has streamed it.

.. code-block:: text

   s_axis[p] -> parser[p] -> key extract[p] -> hash[p] -> verdict delay[p] -> join crossbar -> bank[b]
                   |  \-> event bus[p] -> sequencer[f] -> verdicts ----/                        |  \-> statistics
                   \-> buffer writer[p] -> packet buffer -> output lane -> m_axis[f]            \-> records -> DMA

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``atk_port_ingress``
     - one a port
     - parser (``atk_ingress_parser`` with ``atk_ingress_header`` and ``atk_ingress_walker``), key extractor
       (``atk_key_extract``), hasher (``atk_key_hash``) and verdict delay line (``atk_verdict_delay``)
   * - ``atk_timebase``
     - one
     - block time anchored to the frame starts of every port
   * - ``atk_sequencer``
     - one a feed
     - line arbitration, sequencing, gap and lost records, skew samples, packet outcomes
   * - ``atk_pkt_buffer``
     - one
     - admission, cell storage, descriptors, delivery lists and the output lanes (``atk_out_lane``)
   * - ``atk_join_xbar``
     - one
     - per-bank queues in exact arrival order
   * - ``atk_join_bank``
     - one a bank
     - two-table hash join with a forwarding read-modify-write pipeline and a sweeper
   * - ``atk_record_writer``, ``atk_ring_dma``
     - one each
     - record filters, per-source FIFOs, reserve indices and the AXI4 write master
   * - ``atk_delay_stats``
     - one
     - join and skew histograms in two update lanes
   * - ``atk_csr``
     - one
     - AXI4-Lite registers, configuration tables, counters and snapshot

Shared definitions
------------------

Every unit includes ``atk_defs.vh``. Internal buses carry identifiers at the large build's widths (feed 5 bits,
port 3, bank 3, bucket 11, domain 6, cell 10), so one field layout serves every build and a smaller build only
leaves upper bits at zero. The include file holds the event bus, the verdict codes, the packet outcome bus, the
join operation, the statistics samples, the record layout and the configuration table entries that the CSR
exports as flat vectors.

.. list-table:: Internal buses
   :header-rows: 1

   * - bus
     - from, to
     - flow control
   * - event bus (packet, message, end)
     - port, every sequencer
     - none, one event a cycle
   * - verdicts, ``ATK_SEQ_LAT`` = 4 cycles after a message event
     - sequencer, every port
     - none, fixed latency
   * - admission request and response
     - port, buffer
     - valid/ready request, in-order response
   * - payload beats (UDP payload realigned to byte 0)
     - port, buffer
     - valid/ready
   * - packet outcome (first delivered index, count)
     - sequencer, buffer
     - valid/ready, one a packet
   * - join operation
     - port, crossbar, bank
     - valid/ready
   * - records
     - bank, sequencer, port to the record writer
     - none, dropped and counted when full
   * - join and skew samples
     - bank and sequencer to statistics
     - join samples valid/ready (a full FIFO holds the bank), skew samples none

Reset and initialization
------------------------

``rst`` resets every control register. RAMs are not reset. After reset each bank clears its rows one a cycle,
the buffer fills its free list and the statistics unit clears its RAMs. The top level registers the AND of the
three done flags as ``init_done``. Until it is set, every port holds ``s_axis_tready`` low, the DMA issues
nothing and the output streams are idle. The CSR answers from the first cycle after reset.

Budgets
-------

The live path from a message's last beat to the bank's decision has 32 cycles. The figures of each stage are in
the unit sections below.

Port ingress microarchitecture
------------------------------

The port group is a chain of fixed-latency pipelines with three buffers in front of the message walker.
Accepted beats go straight into the beat FIFO and, in parallel, into the header capture. The header checks
run on their own and push one descriptor per frame, and the walker consumes descriptors, beats and
admission responses in frame order. Everything after the walker has a fixed latency, which is what lets the
port pick up each verdict at exactly ATK_SEQ_LAT cycles after its MSG event.

.. list-table:: Units
   :header-rows: 1

   * - module
     - job
   * - ``atk_ingress_parser``
     - input control (``tready``, frame and beat counts), the FIFOs, counter merge
   * - ``atk_ingress_header``
     - header capture and the five-stage check pipeline
   * - ``atk_ingress_walker``
     - packet state, message walk, event time pipeline, payload realigner, refusal records
   * - ``atk_key_extract``
     - template match and key capture from the walker's message steps
   * - ``atk_key_hash``
     - CRC-64 and CRC-32C as XOR matrices in two stages
   * - ``atk_verdict_delay``
     - message delay line, verdict pick-up, join queue and its credit count
   * - ``atk_timebase``
     - newest-sof selection tree, anchor compare and the ``now`` loop

Header pipeline
~~~~~~~~~~~~~~~

The first 112 bytes of a frame are kept in a capture register, enough for two tags, a 60-byte IPv4 header,
the UDP header and the 20-byte sequenced-UDP header. The decision is taken from registered state in the
cycle after the beat that completes the headers, so the next frame may already be writing the capture
register in that cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - eval
     - tags and ethertype, header end, shift by the layer-2 length (three choices) into an 88-byte register
   * - 1
     - IPv4 fields at fixed places, UDP and sequenced-UDP block selected by IHL (11 choices), checksum as five
       partial sums of six words
   * - 2
     - checksum sum, length checks, 64 group compares
   * - 3
     - checksum fold, group priority
   * - 4
     - feed table lookup, drop class, descriptor and request push

The request reaches ``m_adm`` 6 cycles after the beat that completes the headers.

Message walker
~~~~~~~~~~~~~~

The walker sees a window of two beats: the current beat in a register and the beat FIFO head behind it,
plus the last byte of the beat before for a length field split across beats. Each cycle it either ends
one message, or pops a beat that no message ends in. A message that ends in the next beat still takes one
cycle, and the current beat is popped in that cycle, so the walker costs about max(1, message ends) cycles
a beat. At 25GbE a 16-byte beat arrives every 1.97 cycles, and 9-byte messages end 1.78 times a beat. Header
beats are popped while the packet still waits for its descriptor or its admission response.

The walk loop is the length mux, an 18-bit add and the compares against the window end and the payload
end. Packet overhead is about four cycles (descriptor load, response, PKT, END).

A heartbeat descriptor and an admission response wait for the start grant before the walker takes them. The
grant is one round-robin arbiter (``atk_rr_arb``) at the top level over the ports' ``start_request``, with
its grant registered so that no path runs from one port through the arbiter into another. The port being
granted is left out of the next pick, so no slot is lost to a request that is being taken. A port can wait up
to eight cycles in the large build. Minimum frames on all eight ports at 25GbE need 0.78 grants a cycle, and the beat FIFO covers the
wait, so the grant does not cost line rate.

The message time is computed behind the walker in two stages: the 16 x 24 product as two 16 x 12 halves,
then their sum with sof[39:0]. The carry into sof[53:40] is added in the event register.

Feed disable
~~~~~~~~~~~~

The parser keeps a copy of the descriptor FIFO's order with the feed of every waiting packet or heartbeat and
a cut bit, set in any cycle in which that feed's ENABLE is clear. The walker takes the bit with the
descriptor and keeps setting it from ENABLE while the packet is in admission or in the walk. A cut packet
with no message released ends at the next walk step with INDEX 0, and the walker marks it to the buffer by
its head cell one cycle later. The cut bit travels with the events through the time pipeline, so the port
shows the feed as abandoning until the last event of a cut packet has left. We read ENABLE straight from
the table here, without a register, so that the host can read ABANDONING in the first access after the
disable.

Key path and verdict
~~~~~~~~~~~~~~~~~~~~

Every message gets one step per beat it covers, and the key extractor captures key bytes from the step's
two-beat window. The type byte can lie one beat past the length field, so the template is looked up at the
first step that sees it. Key bytes never come before the type byte.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - type byte, compare with every template
   * - 2
     - lowest matching template, held for the rest of the message
   * - 3
     - field placement (one offset a field into the window), body length check, seed select
   * - 4
     - key byte capture, zero fill past the fields
   * - hash 1
     - parity of each result bit over 42-bit chunks of {data, seed}
   * - hash 2
     - fold of the chunks

Both CRCs are linear in {data, seed}, so each result bit is the XOR of a fixed set of input bits. The sets
are computed at elaboration by a constant function that runs the register on bit masks. Only the 62 bits of
H64 and 11 bits of H32 that are used are built. A bit-serial loop written directly did not become balanced
XOR trees in synthesis and missed the clock by about 3.4 ns.

The hash of a message is ready exactly ATK_SEQ_LAT cycles after its MSG event, in the same cycle as its
verdict, so the delay line only holds feed, line and time for four cycles and no hash entry waits.

Latency
~~~~~~~

.. list-table:: Live path, message not first in its packet, no stall
   :header-rows: 1

   * - cycle
     - step
   * - t
     - last beat of the message accepted on ``s_axis``
   * - t + 1
     - beat at the FIFO head, walker ends the message
   * - t + 4
     - MSG event on ``m_ev``
   * - t + 8
     - verdict and hash meet, join operation queued
   * - t + 9
     - ``m_jop_valid``

So a live message reaches ``m_jop_valid`` 9 cycles after its last beat is accepted, against 8 in the
budget (parser 3, key and hash 3, verdict delay 2). The first message of a packet also waits for the header
decision and the admission response. In the line-rate tests with a one- or two-cycle admission response,
first messages took up to 18 cycles. Each further cycle of admission latency adds one, so the buffer's
response latency must stay small for the 32-cycle total.

.. list-table:: Measured, last beat accepted to m_jop_valid (large build, seed 1)
   :header-rows: 1

   * - traffic at line rate
     - min
     - mean
     - max
   * - 1,440-byte frames of 53 messages of 24 bytes
     - 9
     - 9.3
     - 17
   * - 1,439-byte frames of 153 messages of 9 bytes
     - 9
     - 11.1
     - 18
   * - 88-byte frames of one 24-byte message
     - 15
     - 15.6
     - 17

Buffers
~~~~~~~

.. list-table::
   :header-rows: 1

   * - buffer
     - entries
     - bits
   * - beat FIFO
     - 24
     - DATA_W + DATA_W/8 + 1
   * - descriptor FIFO
     - 8
     - 246
   * - request and response FIFOs
     - 8 each
     - 23, 12
   * - payload FIFO
     - 6
     - DATA_W + DATA_W/8 + 1
   * - join queue
     - 16
     - 127

The beat FIFO holds 22 entries in its RAM (the other two sit in its output registers), 3,190 bits in the
large build, which stays below the 4,096 bits where the RAM wrapper would need a macro.

Timebase
~~~~~~~~

The sofs of all ports are registered, then reduced by a tree of pairwise newest-picks. Each level takes two
cycles: the low 32-bit halves are compared first and the borrow registered, then the high halves give the
sign. The candidate is then compared with the anchor and with the candidate one stage ahead, again in two
halves, and the decision stage takes the second compare when the candidate ahead has loaded. The loop
carries only that one bit.

The ``now`` loop is a 32-bit add on the low half with its carry registered, and the high half adds the
carry a cycle later. The output pairs the high half with the low half of the cycle before, so the two
always agree. A load sets the low half to sof + tick, which the compare stage computes ahead.

The top level copies ``now_ts`` into one register at the input of each sequencer. A single net from the
timebase into all 32 sequencers missed the clock, and so did one copy for each group of eight, because the
sequencer uses the value in the cycle it arrives. The copies carry the ``keep`` attribute, so synthesis does
not merge them back into one register.

Verification and timing
~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench drives frames from a Python frame builder and checks every event, admission request,
payload beat, join operation, refusal record, sof pulse and counter total against a reference model written
from the interface description, including a bit-serial CRC. The sequencer is replaced in the testbench by
a model that returns scripted verdicts exactly ATK_SEQ_LAT cycles after each MSG event, with random noise on
the other lines. The timebase has its own testbench with a cycle-exact model.

.. list-table:: Runs, both builds, seeds 1 to 4 in the simulator and seed 1 in Verilator
   :header-rows: 1

   * - case
     - content
     - result
   * - directed
     - VLAN variants, IHL 6, 10, 15, padding, heartbeats, recovery line, every truncation case, every
       drop class, far key offsets, short and empty bodies, every length-field alignment, back-to-back
       frames
     - pass
   * - random
     - 400 random frames with damaged and cut frames, 20% stalls on every handshake
     - pass
   * - random-stalls, rate1442-stalls
     - 50 to 70% stalls, admission responses up to 30 cycles late
     - pass
   * - rate64, rate92, rate9, rate1442
     - line rate, ``tready`` must never fall (rate64 mixes minimum-size heartbeats, ignored, malformed and
       one-message frames)
     - pass
   * - jop-stall
     - ``m_jop_ready`` low 95% of the time, so the join queue fills and the walker holds messages back
     - pass
   * - reset
     - ``rst`` in the middle of a frame with packets in flight, then the directed set driven from the
       first cycle after reset
     - pass
   * - timebase
     - first sof 10 ms below 2^64 after reset, eight ports across the wrap, time steps up to 2^63, tick 1%
       fast (``now`` stays behind the MAC clock, by 22.8 ns at most), slow tick with random steps
     - pass

.. list-table:: Design review findings covered here
   :header-rows: 1

   * - finding
     - fix in this design
     - covered by
   * - R1, block time drifts ahead
     - ``now`` is loaded from every newer sof and only advances by the tick between anchors
     - timebase test, tick 1% fast over 20,000 cycles of sofs
   * - R2, no lock after a first sof with bit 63 set
     - the first sof after reset loads unconditionally, and a sof further back than the step loads and
       is counted
     - timebase test, first sof 10 ms below 2^64 right after reset, and steps back of up to 2^63
   * - R3, timebase loop too slow
     - selection and compares in a pipeline, loop is a split add
     - synthesis of ``atk_timebase`` at the slow corner
   * - R4, header check waits for tlast
     - decision from header fields only, early ``tlast`` truncates, bytes past the IP length are padding
     - directed truncation and padding cases, latency measured on line-rate traffic
   * - R5, parser side
     - message offsets and times follow each copy's own header length
     - directed case with the same packet on A with one tag and on B with none

Line and branch coverage in Verilator over the large-build cases of seed 1:

.. list-table::
   :header-rows: 1

   * - module
     - lines
     - branches
   * - ``atk_ingress_parser``
     - 100%
     - 100%
   * - ``atk_ingress_header``
     - 99.5%
     - 100%
   * - ``atk_ingress_walker``
     - 100%
     - 100%
   * - ``atk_key_extract``
     - 100%
     - 100%
   * - ``atk_verdict_delay``
     - 100%
     - 100%
   * - ``atk_key_hash``
     - 52%
     - 15%

The one header line not reached is the default arm of the line-enable case, which line 3 would need, and
group entries with line 3 never match. The lines of ``atk_key_hash`` not reached are the two constant
functions, which run at elaboration and never during simulation. Everything that simulates is reached.

Synthesis at the slow corner (ASAP7 RVT, SS) with a 2.60 ns clock met the clock for both units by the
estimate before place and route. The large-build port group has 74,000 cells, and its worst path runs from
the walker's message pointer through the pop decision into the beat FIFO. ``atk_timebase`` at eight ports
has 5,400 cells, and its worst path is the ``now`` loop. A build for speed was estimated to leave about
0.6 ns on the port group and 1.1 ns on the timebase.

Sequencer microarchitecture
---------------------------

The sequencer decides every message by first arrival and forwards packets in
number order through an index. It is split into fourteen units. The top level
wires the lines, the sessions, the coverage list, the verdicts and the order
path, and keeps the counter pulses. The order path wires the start stage and
the units that hold, release and record the packets.

.. list-table::
   :header-rows: 1

   * - unit
     - work
   * - ``atk_seq_lines``
     - port select per line, feed, line and enable filter, registered
   * - ``atk_seq_session``
     - session classes, the two contexts, drain and silence timers, keys, the
       open packet of each line
   * - ``atk_seq_coverage``
     - received intervals as a linked list, three search ports, spare slots,
       the first interval of each context
   * - ``atk_seq_verdicts``
     - line cursors, verdicts, list changes, packet ends
   * - ``atk_seq_reorder``
     - start stage, packet ends into the index, and the wiring of the index,
       run, holes, release, records, skew and outcome units
   * - ``atk_seq_index``
     - packet entries, the revealing entry of a loss, packet ends
   * - ``atk_seq_window``
     - key-order and start-order bits of every pair of entries, the lowest and
       the first held entry, window slots by first number
   * - ``atk_seq_starts``
     - start decisions (held, copy, window, quota), the copy and received
       searches a cycle ahead
   * - ``atk_seq_scan``
     - scan trees over the entries: head, an entry to pass
   * - ``atk_seq_run``
     - R of each context, the settled run from each entry's first number
   * - ``atk_seq_release``
     - expected numbers, releases, passes, skips over lost ranges
   * - ``atk_seq_holes``
     - hole at R + 1, its timer, cuts of a loss, heartbeat marks, gap and lost
       records, the flush of an old session
   * - ``atk_seq_records``
     - gap, lost and reorder-drop records
   * - ``atk_seq_skew``
     - 16-deep history of A and B starts, skew samples
   * - ``atk_seq_outcomes``
     - outcome queues and ``m_po``

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - PKT
     - MSG and END
   * - c
     - event on the bus
     - event on the bus
   * - c + 1
     - line stage
     - line stage
   * - c + 2
     - session class, 33-bit key, range class
     - key of the message (first key plus index)
   * - c + 3
     - search compare, start decision, index insert
     - registered
   * - c + 4
     - cursor installed from the search
     - verdict, list change, packet end
   * - c + 5
     -
     - ``m_vd`` registered

A MSG can follow its PKT in the next cycle, so its verdict is taken in cycle
c + 4 of the PKT, the first cycle the installed cursor is there. This is why
each line has its own search port: a search shared by the three lines would
install the third line's cursor two cycles late.

Keys
~~~~

Every number inside a context is kept as a 33-bit key, the low bits of the
number minus the context's base (the number the context started at). All
orders are taken from the sign of a 33-bit difference, so keys wrap freely and
a session of any length sorts correctly without a rebase. This holds because
every live key lies between E - 2^16 and E + 2^31. A start more than 2^16
below E is marked far (every message is a duplicate) and one 2^31 or more
above E is a session fault. The range class needs the full numbers: the
session unit takes the first number against the context's full E in two
halves, the high half computed with and without the low half's borrow, so no
carry runs through 64 bits. The release unit keeps the full E beside the key
and adds a move to it in a 33-bit step with the carry into the high half a
cycle later.

Coverage list and cursors
~~~~~~~~~~~~~~~~~~~~~~~~~

The list holds the received numbers at or above E as disjoint intervals
``[lo, hi]`` in a slot table with a link per slot. A pseudo-interval (the
head) stands for everything below E, so its end is E - 1 and its link is the
context's first interval, which the coverage unit keeps in registers.

Each line's cursor is the interval holding its last number (or the head) and
the interval after it, with both ends in registers. A message with key s gets:

- DUP when s is below E, or at or below the cursor's end;
- DUP when s is the next interval's lo and that interval is not empty, and the
  cursor walks onto it;
- otherwise a first copy, which extends the cursor's interval when s is its end
  plus one and makes a new interval after it in every other case;
- DUP when an earlier line (A, B, R) takes s as a first copy in the same cycle,
  and the line then follows that line's cursor;
- DUP when s lies between the cursor's intervals and below R + 1 as the index
  left it at the end of the last cycle, or below the end of a loss that a start
  or a refusal declares in this cycle. Such a number was declared lost and E
  has not yet skipped it. The cursor stays.

A start is decided a cycle after the messages of its own port cycle, in the
cycle of the next port cycle's messages, so the loss of a start counts for the
messages of its cycle. For example, the first message of B's packet is a DUP
when A's window-full loss of the same port cycle covers B's first number.

Intervals are never merged. Two intervals that touch stay apart, and a cursor
that reaches the end of one walks onto the next with a DUP. A new interval is
taken from a spare slot that each line keeps reserved, so making one never
waits for an allocation. The spares are picked by ``atk_seq_free_pick``, the
lowest free slots in line order, which the index uses for its free entries as
well. When two lines make intervals after the same
predecessor in one cycle, they are chained in number order. Every change of a
cycle (growth, new interval) is applied to every cursor and to the first
interval as it is registered, so the next verdict again needs only the
registered ends. A walk reads the interval after the walk target through a
read port of the slot table.

An interval is dead once its end is below E - 1. A cursor in a dead interval
is read as the head, and a dead slot is freed when no cursor, search or first
interval refers to it. A release makes the interval holding the released run's
end the first interval and trims its lo to the new E, which may leave it empty
(``hi = lo - 1``); a walk onto an empty interval is a first copy. A loss that
leaves such an interval dead moves the first interval to its link, or to an
interval made after it in the same cycle, whose link is not yet written.
Releases and losses move one context's first interval a cycle, so both
contexts share one read port for the interval after it.

The search at a start finds, in one compare of every slot, the interval whose
lo is at or below the first number and whose next interval's lo is above it.
The compare of the next interval is read back through each slot's link, so a
slot keeps no copy of its next interval's lo. A start at or below E gets the
head. Intervals made in the search cycle are followed by the search, and those
made from the install cycle until the packet's first message by the verdicts,
so the cursor stands before its first number when that message comes. Both
trace each made interval back to the predecessor it was chained after and
take the highest one at or below the first number in one step. A
release whose interval ends just below the next interval makes that one the
first interval, as an empty first interval in front of it would take the new
E as a first copy.

Run end
~~~~~~~

R is kept by its own unit from the messages, not from the list. Above R + 1
every settled number belongs to an early entry, because a ready entry never
runs ahead of R and a loss always starts at R + 1. So the unit keeps, for every
entry, the end of the settled run that starts at its first number (one below
the first number while that is not settled). Copies share their first number
and so their run.

A message that settles a new number s finds the entry runs that end at s - 1
and moves their end to the run from s + 1. That run is read from the entry
whose first number is s + 1, and followed through the other messages of the
cycle (at most two more joins). R grows in the same way when s is R + 1, and
after a loss it takes the run of the entry at the loss end. A new entry starts
from the run of the entries that already hold its first number.

The lookup of the entry whose first number is s + 1 runs a cycle ahead, on the
session unit's registered number, and the stage brings the run it found up to
date with the previous stage's messages.

Every change is taken in the message's stage (port cycle + 3), so R and the
entry runs are exact in the next cycle, in which the starts of the message's
own port cycle are decided. A start reads R from a register. A chain of touching
held entries is crossed in one cycle, whatever its length. The unit also gives
R + 1 of the next cycle, from which the index sets each entry's ready flag, so
the start cycle needs no compare of the entries against R.

Packet index
~~~~~~~~~~~~

Every admitted start enters the index in cycle c + 3, in line order, into a
free entry. An entry holds its first key, its last key (announced, then valid
at its END), a 24-bit start stamp, the cell, line, packet time, arrival time
(``now``), flags, and at its END the slot of the interval that holds its last
message. Entries are not kept sorted. Instead two registered tree steps (groups
of eight, then the groups) find from the flags:

- the head, the earliest stamp among entries whose first key has reached E and
  whose last key has not been passed;
- one entry that has ended wholly below E, to pass;
- whether the front context has any entry, for a flush.

Two sticky flags per entry (first number reached, every number passed) are
compared against E every cycle. The scan trails the entries by three cycles.
The release step waits for it after a move of E, a change of the front context
or a disable, and reads entries inserted since as young, so inserts and ENDs
do not hold it back.

A start is decided in the cycle it enters. It is held when its first key is
above E and more than one past the received run at E (the first interval's
end when it covers E). A held start whose first key equals a held entry's, or
an earlier line's of the same cycle, is a copy and takes no window slot. A held
non-copy that finds the window full:

- declares R + 1 up to just below itself lost (reason window) and is at the
  run, when it starts below the lowest held entry or nothing is held;
- declares R + 1 up to just below the lowest held entry lost when that entry
  has ended (an END of the same cycle counts). R then also covers the settled
  run from that entry's first number, and the start is at the run when R + 1
  reaches its first number;
- is a reorder drop otherwise, or when a second window loss would be needed in
  the same cycle, or when the records, the skip queue or an unfinished cut
  cannot take the loss.

The window unit finds the lowest held entry L exactly in the start cycle. It
keeps two bits for each pair of entries, 3,160 pairs in a triangle each: whether
the lower-numbered entry sorts before the other by first key and then start
order, and whether it started first. Both are written when an entry is
inserted, with one compare of its first key against every entry and against
the earlier lines of its cycle. A new entry sorts after every entry whose key
is at or below its own and before the others, and it started after all of them.
L is then the held entry of the front context that no other held entry
precedes, an AND-OR over the registered bits and the current used, ready and
context flags. The entry that started first, which reveals a loss, is found the
same way from the start-order bits. An entry freed at its END in the start cycle
is left out of both, because ends act before starts. The held inserts of the
earlier lines of the cycle are compared in the start decision.

A window slot is a first number. Each entry has a counted flag, set at its
insert when it is early and not a copy, and the count sums the flags of the
waiting entries. Each line keeps a mask of the entries that share the first key
and context of the entry open on it, from the copy search at the start and the
later inserts. A counted entry can leave in three ways, and each hands the flag
on to the lowest-numbered entry of its first number that stays:

- freed at its END, through its line's mask. The count of that cycle already
  holds the number, and a start of the same key in that cycle is a copy only
  when such an entry waits;
- removed by the release step, which during a disable passes entries that are
  not ready. The entries of its key are found by a compare of the removed
  entry's key against every entry in the removal cycle, off the start path;
- dropped at a disable while it arrives, through its line's mask.

When no entry of the number stays, a copy that starts in the same cycle takes
the flag, because it saw the leaving entry and did not count itself.

A loss at a start or a REFUSED event frees, for the later lines of its cycle,
the slots of the first numbers it makes ready. When R runs over L's settled run,
these are the first numbers up to one past the run's end, and each of them has
a run that ends where L's does. The window unit counts the slots outside that
run with one compare of run ends per entry. It takes the run from the lowest
waiting entry whose first number is settled, from registered flags, because an
END never removes the last entry of a settled run, so the count does not wait
for the ends and L of the cycle. A REFUSED event at an L that has received
nothing frees L's number alone, and a held insert of an earlier line is freed
when its run end equals L's.

A start that finds the index full is a reorder drop. A packet that received no
first copy is freed at its END with an outcome of count 0, unless it is the
head.

Release step
~~~~~~~~~~~~

One action a cycle on the front context (the old context while it is open),
then a wait of a cycle, in this order: a loss, a skip, a release of the head, a
pass. A release takes the head once it has ended and its last key is at or
above E. Its outcome has first index ``E - first`` (zero when the head starts
at E) and count ``last - max(E, first) + 1``, and E becomes ``last + 1``.

Every loss runs from R + 1, either from a start or a refusal (decided by the
index) or from the hole timer. When it starts at E and the step did not act in
the cycle before, E moves to its end at once. Otherwise the range waits in a
queue of four skips, and E jumps over it when a release brings E to its first
number. The list sees a release a cycle late and takes one change of E a cycle,
so a loss or a skip right after an action of the step waits. The release step
sends no records.

Holes and timers
~~~~~~~~~~~~~~~~

The holes unit owns the gap and lost records. A hole is open in the front
context when no ready entry is arriving, R + 1 takes no step in the cycle, and
an entry that is not ready or the heartbeat mark lies above R + 1. It runs from
R + 1 to just below the lower of the two. Its item is the earlier of the
earliest waiting entry and the mark, an entry on a tie.

A loss at a start or a refusal is revealed by the held entry that started
first, from the window unit, or by the first held insert of the lines before it
in its own cycle. The hole takes its end and its item from the same unit: the
lowest held entry and the held entry that started first, both exact after the
ends of the cycle.

The timer registers the hole's end, item and age, and acts on them in the next
cycle while R + 1, both held entries, the mark and the front context are
unchanged and no truncating end comes in. It sends a gap record at ``4 *
REORDER_TO`` and a loss at ``4 * (REORDER_TO + RECOVER_TO)`` in ``tq`` units,
both at once when both are zero (reason ``ATK_LR_IMMEDIATE``). A timer loss is
one piece, cut at the end of a reported gap, and the rest is the next hole with
the same item. A gap stays reported while R + 1 is at or below its last number,
kept per context. During a flush the same loss is taken whatever the age, with
the session reason unless the timeouts are due.

Starts act after the timer, so the timer does not wait for them. A gap record
changes nothing a start reads. A loss moves R, so it waits for a heartbeat or
a refusal in its cycle, a loss of a start, and a start that the move would
decide otherwise. The starts unit marks each start that it decides alike after
the loss: a stale or duplicate packet, a start of the other context that is at
its run, a copy or finds room, and a held start of the front context that is a
copy or finds room, provided its first number lies above R + 1 after the loss.
That bound is the lowest held entry's settled run plus one when the hole ends
there, else the hole's end. Room is taken from the count registered in the last
cycle, which the starts since then raise by at most five. So copies that start
in every cycle do not hold a record back. A lost record can still be held back
past its bound when held starts at a nearly full window, heartbeats or refusals
come in every cycle.

A loss from a start or a refusal is cut into pieces at the mark, as the
heartbeats and truncating ends of its own cycle leave it, and at the end of a
reported gap. The first piece is sent in the loss cycle and the others, at
most two, follow one a cycle. A start that needs a loss while pieces wait is a
reorder drop. Each piece carries the earliest of the waiting entries, the mark
while it lies above the piece, and for a window loss the declaring packet. The
item of a piece below the mark and of one above it are both picked in the loss
cycle, because the order of the items' times cannot change while the pieces
wait. A later piece's first number is the loss's first number plus its
distance from it. A loss that declares nothing sends no record.

A heartbeat or a truncated end above R + 1 raises the mark to the higher
number and keeps the first reveal time. The mark clears when R + 1 reaches it.
The old session's flush ends when the context has no entry, no hole, no mark
and no waiting cut, and E has reached R + 1.

Timing of the start decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The start decision and R's step used to share one cycle. These changes were
built:

- R is kept by the run unit (see Run end) and read from a register. The start
  no longer steps R over the list or the entries.
- Each entry's ready flag is set from R + 1 of the next cycle, and the window
  count sums registered flags.
- The copy search and the search for entries that already hold the start's
  first number run in port cycle + 3, on the session stage's copy of the start.
  The start cycle masks the entries inserted since and adds the inserts and
  settled messages of that cycle.
- The lowest held entry is an AND-OR over registered order bits of every pair
  of entries and the current entry flags, with no compare in the start cycle.
- A loss of an earlier line ends above R + 1, so the later lines of the cycle
  take its run end without a compare.
- The run unit looks up the run after a message's number a cycle ahead.

Not built: the free-entry pick and the index-full test still run in the start
cycle (three chained picks over 80 entries), the loss is not registered (the
release step, the holes unit, the run unit and the verdicts take it in its own
cycle), and the window count is a sum, not a register kept by the changes.
Entries kept in key order and a list split by context were not tried.

.. list-table:: ``make synth-unit-atk_sequencer``, default effort, four threads of a loaded machine
   :header-rows: 1

   * - build
     - slack, layout estimate (ps)
     - slack, ideal clock (ps)
     - area (um2)
     - worst path (layout estimate)
   * - R stepped one interval a cycle, the rebuild as first merged
     - -7,059.9
     - -8,454.2
     - 58,332
     - ``u_release.key_reg`` to ``u_verdicts.nxt_hi_reg``, 279 cells
   * - exact run end from the run unit
     - -5,461.8
     - -6,785.2
     - 67,920
     - ``u_run.run_reg`` to ``u_verdicts.nxt_hi_reg``, 229 cells
   * - searches a cycle ahead, ready flags from the next run end
     - -4,994.7
     - -6,493.5
     - 68,514
     - ``u_index.recent_id_reg`` to ``u_verdicts.nxt_hi_reg``, 222 cells
   * - with the other units' fixes merged in, lowest held entry by a vote over registered keys
     - -2,662.1
     - -3,524.8
     - 66,727
     - ``u_run.msg_key_reg`` to ``u_index.ready_reg``, 132 cells
   * - run after a message's number looked up a cycle ahead
     - -2,974.6
     - -3,926.7
     - 65,415
     - ``u_index.used_reg`` to ``u_index.ready_reg``, 156 cells

An earlier run of the first build reported -5,046 ps and 54,762 um2. We did
not find why our run of the same sources differs. Until the vote, every worst
path ended at a cursor of the verdicts, because the start decision's outputs
(drop, held and the loss of the cycle) reach the cursors' next state in the
same cycle. After the vote the worst path ran from a message's number through the
run unit's lookup of the run after it, the joins and R + 1 of the next cycle
into the entries' ready flags. With that lookup a cycle ahead it runs from the
entries' used flags through the start decision and its loss into R + 1 of the
next cycle and the ready flags. That path was hidden behind the message path
before, and the 312 ps that the last row lost against the one above are within
what we saw between runs. The next step is to take the ready flags of a loss
from the loss's candidates (a start's first number or the lowest held entry's
run), which are known before the decision. The run of the merged sources between the third and
fourth rows was stopped by the machine running out of memory. The
run unit's per-entry runs (80 entries of 33 bits and their compares) cost
about 9,600 um2. The sequencer misses 2.60 ns, and its area is more than three
times that of the first held-index build (20,307 um2).

The same target run again on a loaded machine gave -7,060 ps and 58,332 um2
for the rebuild's first state, and -7,116 ps and 58,908 um2 with the list and
verdict changes below and the other units' changes merged with them. The worst
path still ends at ``u_verdicts.nxt_hi_reg`` through R's step and the start
decision. The two units alone, before and after those changes:

.. list-table::
   :header-rows: 1

   * - target
     - before
     - after
   * - ``make synth-unit-atk_seq_coverage``
     - 19,788 um2, -449 ps
     - 18,482 um2, -285 ps
   * - ``make synth-unit-atk_seq_verdicts``
     - 1,103 um2, -1,546 ps
     - 998 um2, -533 ps

The list lost its per-slot copy of the next interval's lo (3,168 flops), and
the search and the verdicts follow intervals made in the same cycle in one
step instead of three chained passes.

Sessions
~~~~~~~~

Two contexts, each with its base, E, list and entries. A start whose session
is neither the current nor the previous one starts a new session in the other
context at ``START_SEQ`` (the first session after enable at its own first
number) and the current one becomes the old context, open for ``DRAIN_TO``.
Its packets are sequenced as usual during the drain. When the drain ends, its
open packets are cut at their messages so far, its remaining holes are
declared lost with the session reason, and its entries are released and
passed ahead of the new session's. A packet whose END falls in the drain-end
cycle is not cut. A cut packet's outcome has TRUNC clear. One that received
nothing leaves the index at the cut, and the index keeps its line's cell until
the END of the packet, which the session unit forwards, and only then sends
its count-0 outcome. Then the old context closes and its E and
base stay saved. A start of the previous session after the drain is stale,
unless the current session has been silent for ``SILENCE_TO``; then the
previous session is taken back at its saved E and base in the other context,
and the silent one drains and flushes in turn. A session change while the old
context is still open is dropped as stale.

Records, skew and outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The holes unit hands each hole to the records on one port, as a gap record, a
lost record or both. Holes wait in a queue of four and take up to four cycles
each (the low half of the last number, then the gap record and the lost
record, which both form the high half). Reorder drops have a queue of eight.
The skew history keeps the last 16 packet starts on A and B that are not
dropped (line, context, first key and the low 32 bits of the packet time). A
start looks up the latest entry of the other line with the same context and
first key and is then written in front. A is taken before B, so B finds A's
start of the same cycle. A found entry gives ``tq(B) - tq(A)``, and the entries
of a context leave when its flush ends. Outcomes of releases and passes wait in
one queue in stream order, and packets freed at their END in a queue per line,
which the output takes in turn after the release queue.

When the feed is disabled, the index keeps its ended entries and marks them
passed, so the release step passes them one at a time with a count of zero.
Entries still arriving leave at once and get their count-0 outcome at their
END. No head is released while the feed is disabled. The sequencer raises
``passing`` for STATUS.ABANDONING while a disabled feed's index holds any entry
or the release queue or ``m_po`` still holds a release or pass. Any used entry
counts, not only ended ones, because an entry whose END closes in the first
disabled cycle is marked ended only at the end of that cycle.

Bounds
~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - index entries
     - 80 (``INDEX_DEPTH``): a window of 64 and 16 for copies and starts at or
       below E
   * - list slots
     - 96 (``LIST_DEPTH``): an interval per entry, a spare per line and dead
       slots not yet freed
   * - skew history
     - 16 starts
   * - hole queue, drop queue
     - 4, 8
   * - outcome queues
     - 4 each

Verification
~~~~~~~~~~~~

``make test-sequencer`` runs the directed cases of the testbench, each worked
by hand: a copy a cycle behind, B overtaking A inside a packet, a held packet
released, a hole timed out, a truncated head with B's later copy, A truncated
with B's copy still arriving, three starts in one cycle, a recovery packet
across one-message held packets, a session across 2^32, a heartbeat 2^30
ahead, ``WINDOW`` 0 with a slow A, a window loss at ``WINDOW`` 0, a session
change with a drain, a window loss that covers another line's start of the same
cycle, and a loss that empties the first interval in the cycle a new interval
is made after it. The bound checker asserts the verdict latency, the
``m_po`` handshake, the window and list bounds, the drop queue, that no number
is joined twice on A and B, that no number is streamed or lost twice and that
streamed runs rise.

The sequencer proof in ``formal/sequencer`` drives these units from their
ports. Its properties, depths and the faults it has found are in the
verification notes, section "Sequencer proof".

Packet buffer microarchitecture
-------------------------------

The buffer is built from these modules:

- ``atk_buf_writer``, one a port, stages payload and writes it to the banks;
- ``atk_buf_alloc`` holds the free list, decides admission and keeps the
  per-feed cell counts;
- ``atk_buf_queue`` keeps the per-feed delivery lists and packet completion;
- ``atk_out_lane``, one a port index, pops packets, walks dropped ones and
  fetches cells. Its read window (``atk_out_window``) reads the cells' beats
  from the banks, and its stream scheduler (``atk_out_stream``) holds the
  output slots and streams them;
- ``atk_pkt_buffer`` holds the data banks, the link record drain and the
  per-feed output skids, and wires the rest.

Cells, stripes and banks
~~~~~~~~~~~~~~~~~~~~~~~~

A cell is 256 bytes, 16 beats of 128 bits in the large build and 32 beats of 64
bits in the small. The data sits in NUM_BUF_BANKS single-port banks, and a
stripe is NUM_BUF_BANKS consecutive beats, one in each bank, all at the same
bank address.

.. list-table::
   :header-rows: 1

   * - Build
     - Banks
     - Beats a cell
     - Stripes a cell
     - Bank depth
   * - large
     - 16 x 128 bit
     - 16
     - 1
     - 1,024
   * - small
     - 8 x 64 bit
     - 32
     - 4
     - 1,024
   * - proof size
     - 4 x 64 bit
     - 32
     - 8
     - 128

Stripe ``s`` of cell ``c`` is at bank address ``c * stripes + s``. A free-running
slot counter ``t`` gives writer ``p`` bank ``(t + p) mod NB`` and lane ``q`` bank
``(t + NUM_PORTS + q) mod NB`` every cycle, so each bank has at most one access a
cycle and nothing is arbitrated. This needs ``2 * NUM_PORTS <= NUM_BUF_BANKS``.

A stripe starts in whatever bank its writer owns when it has a stripe ready,
and that bank is its rotation. Beat ``j`` of the stripe lies in bank
``(rotation + j) mod NB``. We store the rotation of every stripe in the cell's
link entry (4 bits in the large build, 4 x 3 bits in the small). Starting in the
next bank instead of a fixed one removes the wait of up to NB - 1 cycles per
cell that made short packets fall behind line rate.

Writer
~~~~~~

The writer keeps two stripes of payload in a staging RAM, with the last flag
and byte count of each beat in flops beside it. A run starts when a whole
stripe or the packet's last beat is staged, the current cell is known and the
record queue has room. A run then moves one beat a cycle without a gap: the
staging read is issued in cycle ``k`` and the bank write follows in ``k + 1``,
in bank ``(t + 1 + p) mod NB``. A run ends at the stripe end or the last beat.

The head cell comes with the admission. When a cell fills and the packet goes
on, the writer asks the allocator for the next reserved cell and, once granted,
queues the finished cell's link record with its successor. The last cell's
record also carries the end of the packet: head cell, feed, truncation, the
reserved cells and the reserved cells it did not use.

The admitted queue holds up to four packets. A port is only granted admission
while fewer than two are waiting, which covers the two requests that may be in
the admission pipeline.

Link record drain
~~~~~~~~~~~~~~~~~

One link record a cycle is taken from the writers in round-robin order and
registered. In the next cycle it is written to every lane's link RAM copy, and a
final record marks the head cell complete in the queue manager and returns
unused cells to the allocator. A lane can read a link entry only after the
packet is complete, so the copies are always written first.

Allocator
~~~~~~~~~

The free list is a FIFO of cell numbers in a 1R1W RAM, filled with every cell
after reset (one a cycle, ``init_done`` at the end). Four prefetch registers in
front of it let a cell be handed out in the cycle it is needed. The prefetch
pops at most one cell a cycle, admission first, then the writers in round-robin
order. Freed cells come from the lanes through a round-robin arbiter, one a
cycle.

Admission takes one request a cycle. Stage A picks a port and works out the
cell count. Stage B compares the feed's cells plus the request with the quota,
and the request with the unreserved count, and answers in the next cycle. These
compares and the counter updates close in one cycle because both counters are
12 bits wide. Stage B waits only when it would admit and the prefetch is empty.

The unreserved count and every feed's count leave the allocator through one
register each, for FREE_CELLS and CELLS. The peak register of a feed compares
with the registered count, not with the next one, so it stays off the
admission path and never reads below its output. In a ``snapshot`` cycle it
loads the count instead. The outputs and peaks are 715 flops in the large
build.

Queue manager
~~~~~~~~~~~~~

Per feed the queue manager keeps the head and tail cell of the delivery list,
whether the list is empty, whether the head is complete, whether the head is
being replaced, and whether the head delivers nothing. The list links sit in a
1R1W RAM indexed by cell, and the outcome fields and reserved cells of each
packet in a second one.

- An outcome is registered, then appended: one write of ``next[tail]`` and one
  of the node. Appends use only the write ports.
- A lane's pop reads the node and ``next[head]`` in the same cycle. The node
  goes back to the lane one cycle later, and the head is updated from the read
  link in that cycle. Pops use only the read ports.

So one append and one pop are done every cycle, which covers the 0.58 of each a
cycle that back-to-back minimum packets on eight ports need. Completion is a bit
per cell, set by the drain and cleared in the cycle after the pop. The head's
completion is looked up with a bypass of the drain in the same cycle whenever
the head changes, so no feed needs a lookup of its own every cycle.

The pop requests come from registers in the lanes, and the queue manager grants
one without looking at the head again, because a lane only asks for a ready
head and nothing but its own pop can take that head away. The cycle of a pop
therefore holds only the arbiter over the lanes, the head select and the RAM
addresses. The truncation bit of a cell is read in the response cycle, from the
registered cell, next to the node.

The output backlog counts, per feed, the reserved cells of complete packets on
the list. A packet enters it one cycle after the later of its append and its
completion, because the two additions are registered ahead of the adders, and
leaves it in the cycle after its pop.

Each lane also has a discard list, built like a delivery list in the same RAMs.
A port's mark sets an abandoned bit for the packet's head cell and raises a
per-feed count. The outcome of a marked cell goes to the discard list of its
feed's lane instead of the delivery list, and the pop of a discard head clears
the bit and lowers the count. A cell is on at most one list, so the two kinds
of list share the single append and the single pop of every cycle.

Reader lane
~~~~~~~~~~~

Each lane serves the feeds whose lane field names it. It has five parts.

- Pop: one feed at a time in round-robin order. A head is popped when the
  feed's stream is idle, or when the head delivers nothing, the output quota is
  exceeded or the output is disabled. A popped packet that is not streamed goes
  to the drop walker. Eligibility and over-quota bits are formed a cycle ahead
  and registered, and the request to the queue manager is registered too. The
  feed of a request stays out of the eligibility until its response is in, and
  a new request may go out in the response cycle unless the response needs the
  walker. A lane can therefore pop every second cycle, and one feed every
  fourth.
- Drop walker: reads one link entry every second cycle and frees the cell.
- Discard: a ready head of the lane's discard list is popped ahead of the
  feeds and goes straight to the drop walker, which takes the feed from the
  response. While it frees such a packet the lane shows its feed as
  abandoning.
- Fetch: per feed the lane keeps the current cell of the packet being
  streamed. A feed with fewer than four output slots gets a free slot and a
  link RAM read, and one cycle later the slot learns its beat count and the
  stripe expander gets the cell's stripes.
- Read window: four stripes. Every cycle the oldest stripe with a beat in the
  lane's bank reads that beat, and it is written to the slot one cycle later, at
  its beat position. Stripes of different cells and feeds therefore share one
  rotation, and a run of short packets is read at up to four stripes a
  rotation. The oldest stripe retires when all its beats are read. The last
  stripe of a cell marks its slot ready and frees the cell.
- Stream: per feed a list of its slots in fetch order. One beat a cycle is read
  from the output RAM for a feed whose head slot is ready and whose skid has
  room, in round-robin order. A feed's skid has four entries and the lane
  counts the beat it read in the cycle before, so a single feed can take a beat
  every cycle. Each feed keeps a registered flag telling whether its next beat
  ends its head slot, so after the arbiter the scheduler only selects
  registered values.

The output RAM has eight slots of one cell (2 KB in the large build). A stalled
feed holds at most four slots and four skid entries, and the other feeds of the
lane keep the rest.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - admission handshake to response, prefetch not empty
     - 2
   * - last payload beat staged to bank write
     - 2 (1 when a run is already going)
   * - last record queued to completion visible to the lanes
     - 3
   * - head ready to pop, lane idle
     - 2
   * - pop to first slot fetch
     - 2
   * - cell fetch to first stripe in the window
     - 3
   * - a stripe in the window to all its beats read
     - at most NB
   * - slot ready to first beat in the skid
     - 2

Measured in the unit testbench with every consumer ready, a packet starts
streaming 27 to 29 cycles after completion for back-to-back minimum packets
(30 to 31 in the large build), and at most about 115 cycles for line-rate
traffic of mixed sizes (145 in the large build).

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Large build
     - Kind
   * - data banks
     - 16 x 1,024 x 128
     - single port
   * - free list
     - 1,024 x 10
     - 1R1W
   * - link RAM, one copy a lane
     - 8 x 1,024 x 23
     - 1R1W
   * - list links, nodes, sizes
     - 1,024 x 10, x 44, x 9
     - 1R1W
   * - output RAM, one a lane
     - 8 x 128 x 128
     - 1R1W
   * - staging, one a writer
     - 8 x 32 x 128
     - 1R1W
   * - completion, truncation, zero, waiting bits
     - 4 x 1,024
     - flops

Verification
~~~~~~~~~~~~

The unit testbench (``dv/buffer/tb_buffer.sv``) drives every port as the
ingress would and every outcome bus as the sequencers would, and checks each
feed's stream against a model kept in the testbench: packets in outcome order,
payload bytes, ``tkeep``, ``tuser`` and the counters. The testbench also keeps
the packet that owns every cell, from the admission response or the writer's
grant to the lane's free, and fails on a cell given to a packet while another
owns it or freed while no packet owns it. The bound checker
``atk_pkt_buffer_chk`` follows every cell through writing, stored (its
packet's last link record drained), taken by a lane and free, and asserts that
no cell is handed out twice, that only the lane that took a packet frees its
cells, that a packet is taken only once stored, that a chain holds its reserved
cells less those returned, that marked packets are taken only from a discard
list and get count 0 outcomes, that free and owned cells add up to the buffer,
and the AXI-Stream rules on every output. Every phase ends with a drain that
waits for all cells to come back and checks the free count, the unreserved
count, every feed's cell count and the testbench's cell owners.

The testbench also keeps its own cell count per feed, from the admissions it
sees answered and the frees and returns inside the buffer, and drives a
``snapshot`` pulse about every 512 cycles. Every cycle it checks
``feed_cells``, ``feed_cells_peak`` and ``free_cells`` against these counts,
and after each drain a snapshot must bring every peak to zero. The checker
asserts that the free cells and the feeds' cells add up to NUM_CELLS once
the fill is done, that no peak is below its count, and that a peak follows
its count between snapshots and restarts at one.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it covers
     - Result (small build, seeds 1 to 5)
   * - random
     - random sizes from 20 to 4,000 bytes, truncation, count 0, early and late
       outcomes, random valid and ready
     - pass
   * - full rate
     - the same with payload and consumers at one beat a cycle
     - pass
   * - admission quota
     - quota refusals, then a one-cell packet that still fits
     - pass, 4 refusals as expected
   * - no cells
     - every cell reserved, then refusals with the quota flag low
     - pass, 2 refusals as expected
   * - output disabled
     - discards counted, nothing streamed for the feed
     - pass
   * - output disabled mid-packet, feed disabled mid-packet
     - the last feed's consumer stalls after the first beat of a 4,000-byte
       packet, then the feed's output enable falls, or its later packets get
       count 0 outcomes straight after admission, while the other feeds run at
       line rate
     - pass, the started packet arrives whole, the later packets are freed
       during the stall, no cell comes back while its payload arrives, the
       next packet after the discards has no gap marker
   * - feed disabled, output kept; feed disabled, output cleared
     - the last feed's consumer stalls after the first beat of a 4,000-byte
       packet, a complete packet waits behind it and two packets a port
       arrive; at the disable every arriving packet without an outcome whose
       payload has not ended is cut off and marked, and gets a count 0
       outcome at least three cycles after its mark, before or after its last
       payload beat; one packet that had released messages keeps its count 4
       outcome; the feed is enabled again as soon as it shows no abandoned
       packet, while the other feeds run at line rate
     - pass, 8 packets cut off in each run, every one freed during the stall
       and never streamed, the feed shown as abandoning while any of them
       holds a cell (its last cells reach the free list within 4 * NUM_PORTS
       cycles), outcomes on both sides of the payload end, the old packets
       streamed or discarded as their output enable says and the new ones
       behind them
   * - feed 0 ready, feed 0 stalled
     - line-rate traffic, output quota 48 cells, consumer of feed 0 ready, then
       stalled for the whole run
     - pass, no drops when ready, 66 to 85 drops when stalled, other feeds
       start within about 115 cycles in both runs
   * - minimum packets
     - 92-byte frames back to back on every port at line rate, one feed a port
       and A/B pairs with count 0 copies
     - pass, admission wait at most 4 cycles, no payload stall, start latency
       27 to 29 cycles
   * - reset mid-traffic
     - reset during random traffic, ready checks in reset and straight after
     - pass

The large build passed every phase with seed 1 (admission wait at most 8
cycles and start latency 30 to 31 cycles for the minimum packets, at most 134
cycles for the other feeds with feed 0 ready or stalled, and at most 143
cycles for the other feeds in the mid-packet phases).

Proofs
~~~~~~

``formal/buffer`` holds a proof at the proof size (two ports, two feeds, 16
cells, four banks). The environment admits packets of one or two cells,
possibly truncated, sends their payload and outcomes in order, may abandon
any admitted packet and lets the consumers stall. Properties:

- a cell is never handed out while owned and never returned unless owned, and
  free plus owned cells always equal 16 (task ``own``, bounded, depth 40,
  abandoned packets included);
- after traffic stops and drains, a request for all 16 cells is admitted
  (task ``drain``, bounded, depth 57).

``make formal`` runs the ``own`` task, which passes in about four minutes. The ``drain`` task fails, because a lane may start a complete packet
up to 300 cycles after its completion and the task asks for the cells about
20 cycles after the last payload. A drain that long is beyond the solver, so
no leak after a drain is checked only in simulation (see the Verification
document, Crossbar, bank and buffer proofs).

Small arrays are mapped to flops before the proof, because the prover reported
a false logic loop through them when they were kept as memories.

Open points
~~~~~~~~~~~

- A held packet is on no list until the sequencer releases or frees it, so the
  buffer needs no held list. Its cells stay allocated meanwhile and count
  against the feed's admission quota.
- Count 0 packets stay on the delivery list, so one whose payload is still
  arriving holds back later packets of its feed.
- Each lane keeps per-feed state for every feed (about 50 bits a feed), because
  the lane field can name any lane.
- The fetch path, from the slot table through the fetch arbiter to the link RAM
  address, is the longest path between registers of the buffer with an ideal
  clock (see the synthesis results). Registering the free-slot search or the
  fetch eligibility would shorten it.

Join crossbar and bank microarchitecture
----------------------------------------

Crossbar
~~~~~~~~

Each port's operations pass a register slice (``atk_skid``), so
``s_jop_ready`` is a register output and the admission logic only sees
registered operations. The bank of an operation is decoded to a one-hot select
in front of the slice and travels with it. Each bank has its own queue, a flop
array of 2 x NUM_PORTS entries (2,032 bits in the large build) with a write
pointer, a read pointer, a count and a registered free count. An admitted
operation is written at the write pointer plus the number of lower-numbered
ports admitted to the same bank in that cycle. Consecutive positions never
collide, so every column of the queue needs one write port.

The path to watch is the admission rank: for every port, the number of
requesters ahead of it in rotation, compared with the free count. The
priority pointer is held as a mask of the ports at or after it, so whether
port j is ahead of port i is a few gates on two mask bits. At eight ports the
rank is a popcount of seven bits against the five-bit free count, and each
port's queue position is its own popcount of the admitted ports below it, so
the counts form trees rather than a chain.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - operation offered and taken into the slice
     - c
   * - admitted and written to the bank queue
     - c + 1
   * - ``m_jop_valid`` at the bank
     - c + 2

Bank pipeline
~~~~~~~~~~~~~

One operation enters every cycle. There is no stall once an operation is
issued, so the records keep issue order.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue (c)
     - choose lookup, sweep or relocation, read both table rows
   * - read (c + 1)
     - RAM output, row written in cycle c kept beside it
   * - load (c + 2)
     - row register, domain window and members looked up, both ends of the
       window formed
   * - compare (c + 3)
     - every way and stash entry against the operation, window bounds
       formed in the load stage, time differences, aging limits, pairwise
       age order of the two rows
   * - decide (c + 4)
     - forward from the write stage, choose the outcome, build new rows,
       stash and record
   * - write (c + 5)
     - rows written, record and sample registered
   * - output (c + 6)
     - ``m_rec_valid``, sample into the FIFO

The bank is two modules. ``atk_join_bank`` holds issue, the table RAMs, the
read, load and compare stages, the sweeper, the relocation flags, the record
register and the sample FIFO. ``atk_join_decide`` holds the decide and write
stages and the stash registers, and returns the written rows, the stash
contents and the record fields to the bank.

Forwarding
^^^^^^^^^^

The row written in the write stage is compared by address with the operation
in every earlier stage. The read stage keeps the row written in the issue
cycle because the RAM returns the old row. The load and compare stages take
the written row in place of their own. The compare stage compares against the
row as it stands after the write stage's operation.

The decide stage cannot wait for a compare on a row the operation one ahead
has just built, because that would put two 48-bit compares and a 40-bit
subtract in the loop. So the compare stage also compares the operation against
the operation then in the decide stage (key, time, window and aging limit).
The write stage marks every way and stash entry that it filled with its own key
or its own time. The decide stage takes the row or stash state of the
operation one ahead and, for each marked slot, the compare against that
operation instead of the stored compare. The loop is then a two-input mux per
slot, a priority pick of the hit and the new row.

A relocation moves a way in from a row that the next operation may not have
compared, so the cycle after a relocation issues nothing. Relocations only use
idle cycles, so this costs a lookup at most one cycle.

Rows and stash
^^^^^^^^^^^^^^

An entry is 106 bits plus one bucket index (117 bits in the large build). A
row is NUM_WAYS entries and a triangular age matrix (474 bits at four ways).
The stash is 2 x NUM_WAYS entries in flops, each with both home buckets, the
alternate bucket of every way of its two rows at push time, and the next way
to try. A relocation that finds a way has changed since the push takes the
way's current alternate for the next round.

Sweeper
^^^^^^^

A 16-bit timer forces a sweep when it reaches ``cfg_sweep_interval``. Cycles
with no lookup and no relocation to issue sweep too. The bucket index advances
after every sweep except a revisit, which a sweep requests when it found a
second expired entry.

Samples
^^^^^^^

Lookups are held while the eight-entry sample FIFO has fewer than six free
entries, enough for every lookup in flight and the one being issued.

Pipeline model
~~~~~~~~~~~~~~

The Murphi model (``dv/murphi/bank_pipeline.m``) runs one bank with two
buckets a table and two ways. Every cycle a lookup, a sweep of one bucket
index or nothing is issued. When an operation reaches the decide stage, the
model applies it to a one-at-a-time copy of the tables as well and checks
that the outcome, table, way, first time, delay, victim and both new rows
are the same. A drained pipeline must leave the tables of the one-at-a-time
copy, and the live count kept from the decisions must equal the entries in
the tables, so each entry leaves exactly once.

The model explores 56,988 states in a few seconds.
Its cover statements report that the capture beside the RAM, the forward of
both rows into the decide stage, duplicates, matches, inserts into table 1
and sweeps that age an entry are all reached. Removing either the decide
stage forward or the capture beside the RAM makes it fail with a result that
differs from the one-at-a-time model.

Reductions that lose nothing:

- The load and compare stages take the write stage's row exactly as the read
  stage does on its way out, so one stage stands for the three.
- The write stage keeps only its two addresses and rows.
- Slots are a two-value scalarset, because they are only compared for
  equality.
- The age bit of a row that is not full is held at one value, because it is
  only read to choose a victim in a full row.

What the model leaves out:

- Time. There is one tq value and the window is 0, so every copy is inside
  the window. A hit outside the window, an earlier copy that becomes first
  and a sweep that ages some entries and keeps others are not reached. A
  sweep empties both rows of its index.
- Eviction. There are three keys, with buckets (0, 0), (0, 1) and (1, 0), so
  key 0 shares a table 0 row with key 1 and a table 1 row with key 2. Both
  rows of one key never fill. Eviction at two ways needs five keys, four of
  them on one bucket pair.
- The stash, relocation and the bubble after it.
- The per-slot choice in the decide stage between the stored compare and the
  compare against the operation one ahead. The model decides on the
  forwarded rows directly.
- Domains, windows and masks. Every key has two members, so a match always
  completes and frees the entry.
- Record and sample fields beyond the ones listed above, the sample FIFO,
  backpressure, the row clear and reset.

The bank pipeline has no stall, so every rule is always enabled and the
deadlock check is satisfied trivially. The bank testbench covers the parts
left out against its own reference model.

Larger settings did not finish within five minutes on the shared machine:

.. list-table::
   :header-rows: 1

   * - Keys
     - Ways
     - tq values, window
     - Result
   * - 3
     - 2
     - 3, 1
     - 14.3 million states after ten minutes, 5.5 million queued
   * - 3
     - 2
     - 2, 0
     - 5.3 million states after 200 s, not finished
   * - 3
     - 1
     - 3, 1
     - 4.9 million states after 200 s, not finished
   * - 3
     - 1
     - 2, 0
     - 1.6 million states after 200 s, queue still 0.2 million
   * - 5
     - 2
     - 1, 0
     - 5.7 million states after 186 s, 0.9 million queued
   * - 2
     - 2
     - 3, 1
     - 1.24 million states after 300 s, not finished

No run found a counterexample, so no directed test came from the model.

Command (``make -C dv/murphi bank_pipeline`` runs the same)::

  rumur --output bank_pipeline.c bank_pipeline.m
  cc -std=c11 -O2 -mcx16 -o bank_pipeline bank_pipeline.c -lpthread
  ./bank_pipeline

Crossbar proof
~~~~~~~~~~~~~~

``formal/join/xbar.sby`` checks the crossbar at two ports and two banks with
tagged operations: every operation reaches its own bank, each bank sees each
port's operations in order with none doubled or skipped, and with every bank
ready a port waits at most NUM_PORTS + 2 cycles for ``s_jop_ready``. It is a
bounded check of 13 cycles from reset (``mode bmc``, depth 13), which takes
about two and a half minutes (``make formal-xbar-bmc``). Thirteen cycles
fill a bank queue from both ports but do not reach a long wait under
backpressure, and a loss of the last operations before the bound is not seen.

Bank proof
~~~~~~~~~~

``formal/join/bank.sby`` checks one bank of eight buckets of two ways
against a one-operation-at-a-time model in the harness. Three keys share
rows (buckets (0, 0), (0, 1) and (1, 0)), copies carry slot 0 or 1, a time of
0 to 3 and any feed, and the window is 1 with two members, so inserts,
duplicates, matches with and without the shift, completion and hits outside
the window are all reachable, back to back on one row. Time stands at zero,
so the sweeper never ages an entry, and no row fills, so the stash,
relocation and eviction are left out. Every record and sample must equal the
model's, six cycles after the lookup was taken, and the entries counted live
from the counter pulses must equal the model's live keys, so every inserted
entry leaves exactly once. It is a bounded check of 22 cycles from reset
(``mode bmc``, depth 22), which took 7 minutes 42 seconds on the shared
machine when first run and between 2 min 23 s and 3 min 31 s since. The row clear takes the first nine cycles, so only
about the first six cycles of lookups reach their outputs inside the bound.
One run at depth 25 also passed, in 24 minutes.

Command, from the top of the repository::

  make formal-bank-bmc

Record writer
-------------

The writer is split into ``atk_rec_filter`` (match filter of the bank sources), ``atk_rec_fifo`` (two-entry FIFO
of one source) and the merge in ``atk_record_writer``.

* The filter registers the bank records and then decides in one stage. The sampler test is written as
  ``((n ^ -rank) & mask) == 0`` so that only a 64-to-1 mux and a 30-bit compare sit on the path. The per-domain
  counters add the number of same-domain matches of the cycle.
* Sources are grouped by eight. Each group has a round-robin arbiter and a register, and a second round-robin
  arbiter picks one group a cycle into the output register that faces the DMA. The DMA takes or drops the record
  in that cycle, so nothing behind it ever waits on the ring.
* Drop, filter and DMA counts are registered, summed per ring in the next stage and added to 32-bit pending
  counts, which pay out one pulse a cycle.

Ring DMA
--------

``atk_ring_dma`` holds the per-ring state and the record queues. ``atk_ring_dma_axi`` owns the AXI outputs.

* The queues share one ``atk_ram_1r1w`` of 64 x 256 bits, 16 records a ring. Each ring has a write pointer, an
  issue pointer (first record not yet in a burst) and a read pointer (next record for W).
* The ring-open flags are registered. They are computed from the reserve and consumer copies with both the
  "one more record" and "no record" outcomes, and the take of the current cycle selects between them, so no
  32-bit add sits in front of the flag.
* Each ring recomputes ``base + 32 * slot`` of its issue index every cycle in two halves with a registered
  carry. A ring is eligible three cycles after its issue index moves.
* Selection registers one burst (ring, record count, address). The record count is the smallest of the queued
  records, 8, the records left before the end of the ring and the records left before the 4 KB boundary.
* A job list of up to four bursts (ring, count) serves both the W reader and the response side, each with its
  own head pointer. The W reader reads one record every other cycle into a two-record buffer and sends two beats
  of each.

The AXI stage holds the AW register, a list of the burst lengths it still owes on W, the W output register and
a count of outstanding responses. It is reset only by ``axi_rst``. While ``rst`` is high, and afterwards until
the outstanding count reaches zero, it sends the owed beats with zero strobes, absorbs responses and refuses new
bursts from the core. Its ``awvalid``, ``wvalid`` and ``bready`` are gated with ``axi_rst``, because the
registers behind them clear only at the end of the first cycle of that reset.

Outside a drain, the core's count of bursts handed to the stage equals the stage's outstanding count plus the
response waiting in its output register, which the DMA checker asserts. This lets the core handle ``axi_rst``
alone without a report from the stage:

* In a cycle with ``axi_rst`` high the stage takes no address or beat and passes on no response.
* Each ring counts the records of its bursts not yet answered. A ring with a nonzero count fails in that cycle
  as for an error response, and its records in flight and in the queue are counted as dropped in one step.
* ``axi_rst`` clears the job lists, the W reader and the counts, and moves each read pointer to the issue
  pointer. A burst selected for a ring that carries on stays selected and goes out after the reset.

Delay statistics
----------------

Two lanes (``atk_stats_lane``) each hold both copies of all ``NUM_HISTS + NUM_FEEDS`` rows:

* a bin RAM of ``rows * 64`` words of 33 bits (tag and count),
* a summary RAM of ``rows`` words of 161 bits (tag, sum high, sum low, maximum, minimum, count).

In the large build that is 4 x 6144 x 33 plus 4 x 96 x 161 bits, about 0.87 Mbit, all through ``atk_ram_1r1w``.

Lane pipeline
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - arbitration
     - pick a skew FIFO, else a bank FIFO of the lane
   * - map
     - pair map lookup, bin from the leading one
   * - issue
     - read the bin word and the summary row of the active copy
   * - compute
     - forward, increment, minimum, maximum, low sum with carry out
   * - write
     - high sum from the registered carry, write both RAMs

A read in the issue stage does not see the writes of the two samples ahead of it. The compute stage therefore
forwards from the write stage and from a register holding the previous write, matched on copy, row and bin. The
high half of the sum of the sample in the write stage is forwarded as it is computed. Back-to-back samples to one
histogram run at one a cycle with no stall.

Copies, tags and scrub
~~~~~~~~~~~~~~~~~~~~~~

Each copy has an epoch bit. Words are written with the epoch of their copy, and a word whose tag differs reads
as zero. A swap flips the epoch of the copy that becomes active, which clears it in one cycle. After the swap,
and after a four-cycle drain of the lane pipelines, the frozen copy is walked and every word with an old tag is
rewritten as zero with the current tag. Host reads take the frozen read ports ahead of the scrub. When the copy
becomes active again, all its words carry the one tag that the flip makes stale, so a single tag bit is enough.

The swap happens in the cycle of the ``snapshot`` pulse, and the unit never holds a pulse, because the CSR
sends one only in the cycle after ``swap_ready``. ``swap_ready`` is the idle condition (initialization done, no
drain, scrub or read in flight) with the cycles taken out in which a read is accepted or a pulse arrives. A
ready seen by the CSR in one cycle therefore still holds in the next.

Host reads use a three-stage merge: RAM read of both lanes, add and select (low sum, carry, minimum, maximum),
then the high half of the sum.

Synthesis estimate
------------------

Each unit was synthesized alone at the slow corner (RVT, 2.60 ns, the block's constraints with 40% of the
period on every port), the statistics RAMs mapped to register-file macros. These are estimates before placement.

.. list-table::
   :header-rows: 1

   * - unit (large build)
     - cells
     - registers
     - worst path
   * - ``atk_record_writer``
     - 117,275
     - 33,425
     - bank record domain to sampler counter, met
   * - ``atk_ring_dma``
     - 6,892
     - 1,961
     - record ring to reserve index, met
   * - ``atk_delay_stats``
     - 29,205
     - 6,581
     - forward compare to low sum, met

Most registers of the writer are the two-entry FIFOs of its 48 sources (about 25,000 bits). A build for speed
had about 1 ns to spare on each unit.

Unit tests
----------

Two testbenches cover these units, both self-checking against models written from the interface description.

.. list-table::
   :header-rows: 1

   * - testbench
     - cases
   * - ``dv/records/tb_rec.sv``
     - ring wrap on all four rings with a 4 KB crossing, ring full with slow responses (16 kept, 8 dropped, no
       slot overwritten), eight sources of one group every cycle, threshold and sampling filters, error response and restart, block reset in the
       middle of a burst with the memory model left running, interconnect reset alone in the middle of a burst
       with one ring stopped, one carrying on and a restart, then a single-cycle interconnect reset that cuts
       a queue read
   * - ``dv/records/tb_stats.sv``
     - one histogram in both lanes, 400 back-to-back samples with carries, four banks of one lane every cycle,
       skews of every sign, two snapshots under traffic with totals over the periods, ``swap_ready`` low through
       the drain and the scrub, a snapshot asked for during the scrub and one asked for while a read is in flight

The AXI memory model applies random ready, response delays of 1 to 200 cycles and injected SLVERR, and checks
burst shape, ``wlast``, stable payloads and 4 KB boundaries. Both testbenches pass in Verilator (40 seeds for
``tb_rec``) and in the team simulator, also from a random start state of each unit. ``tb_rec`` defaults to the
small build's parameters and ``tb_stats`` to the large build's, and each also passes at the other size.

CSR microarchitecture
---------------------

The CSR is split into five modules:

* ``atk_csr`` holds the AXI4-Lite slave, the access engine, the global, ring and histogram window registers and the interrupt logic.
* ``atk_csr_tables`` holds the port, feed, group, template, domain and pair map entries in flops, in the field layout of ``atk_defs.vh``, and the table write rules.
* ``atk_csr_counters`` registers every counter pulse vector once and instantiates one ``atk_csr_counter`` per counter.
* ``atk_csr_counter`` is a 48-bit saturating counter with its shadow.
* ``atk_csr_occupancy`` decodes FREE_CELLS and the feeds' CELLS and CELLS_PEAK and selects them from the buffer's outputs in the two read stages of the other regions. It has no write path, so every write to these words gets SLVERR.

The parameter ``NUM_CELLS`` (default 1024) was added to ``atk_csr`` to give the fair-share quota reset value and the BUILD1 register. The small build must pass 256.

Access engine
~~~~~~~~~~~~~

AW, W and AR each have a one-entry holding register. A ready is high while its holding register is empty and ``rst`` is low, so the slave takes an address or data beat in the first cycle after reset. The engine then runs one access at a time through these states:

.. list-table::
   :header-rows: 1

   * - state
     - read
     - write
   * - IDLE
     - pick the next access, load the address register
     - same
   * - SELECT
     - each region registers its entry or counter index
     - same
   * - PICK
     - each region registers its 32-bit word and hit flag
     - same
   * - DATA
     - the regions are ORed into the data register
     - the old word is captured
   * - MERGE
     -
     - old word and strobed write data are merged
   * - CHECK
     -
     - the write rule is evaluated on the merged word and registered
   * - COMMIT
     -
     - the register is written, side effects are started
   * - READ_RESP / WRITE_RESP
     - ``rvalid`` until ``rready``
     - ``bvalid`` until ``bready``

With no backpressure, ``rvalid`` rises four cycles after the AR handshake and ``bvalid`` seven cycles after the later of the AW and W handshakes. The read and the write of a register share one path, so the merge with ``wstrb`` and the write rules see exactly what a read would return.

When both a read and a write are ready in IDLE, a turn bit picks them alternately. An access that must wait for the statistics unit (HIST_DATA read, HIST_SELECT or SNAPSHOT write while HIST_BUSY) is not picked, and the other direction can go ahead.

Counters
~~~~~~~~

* Pulse inputs are registered once in ``atk_csr_counters`` before they reach the counters. This costs one cycle and is why the shadow holds pulses up to S - 2.
* The add is an increment of 0 to 3 into 48 bits. Its carry is an AND prefix over the count, so it fits one stage at 2.60 ns. Saturation takes the carry out of bit 47.
* A TAKE commit that finds ``stats_swap_ready`` low sets ``snapshot_pending_reg`` (STATUS.SNAPSHOT_PENDING), and the CLEAR bits of the TAKEs that join it are ORed into ``pending_clear_reg``. The pulse is registered from the first cycle with ``stats_swap_ready`` high. That input comes from registers of the statistics unit, the CSR's histogram request and the pulse itself, so the extra logic in front of ``snapshot_reg`` is a few gates.
* ``snapshot`` and ``clear`` are registered in ``atk_csr`` and drive every counter. In the large build that is 589 counters and 56,544 live and shadow flops, so synthesis must build a buffer tree for these two nets. Replicated copies of the two registers can be added if the tree does not close.
* The read side registers the counter index from the address in one cycle and selects the 48-bit shadow and its half in the next.

Tables
~~~~~~

Each table entry is its own register, written as a whole from a function that places the host word fields into the ``atk_defs.vh`` layout. The read path selects one entry per table with the registered address (SELECT) and formats the host word in the next cycle (PICK), so no mux spans more than one table.

The write rules look up the enable of the entry's old feed and of the feed in the new data. For a group write that is a 64-to-1 mux of the feed field followed by a 32-to-1 mux of the feed enables. The result is registered in CHECK before COMMIT uses it, so this path has a whole cycle.

Flop count
~~~~~~~~~~

.. list-table:: Large build
   :header-rows: 1

   * - part
     - flops
   * - counters, live and shadow
     - 56,544
   * - counter pulse registers
     - 653
   * - group, feed, template, domain, pair map and port tables
     - 26,120
   * - rings, global registers, histogram window, engine
     - about 900

Verification
~~~~~~~~~~~~

The unit testbench ``dv/csr/tb_csr.sv`` drives the slave with random delays on AW, W and AR and random ``bready``, ``rready`` and ``m_hrd_ready``. It holds a register model written from the register map and checks:

* the reset value of every mapped register, and DECERR with zero data at holes of every region;
* every write response, and every read value after random writes with random strobes (3000 accesses);
* the ``cfg_*`` outputs rebuilt field by field from the model;
* refused writes for each table rule, read-only registers and out-of-range values;
* interrupt set and clear timing, the set winning over a clear in the same cycle, and ``init_done``;
* the histogram window, including reads that must wait for a slow answer and HIST_BUSY;
* counters under random pulses at several snapshots, with and without CLEAR, against a model that uses the S - 2 rule, and saturation after the live counts are loaded close to the top;
* snapshots held while a model of the statistics unit is not ready, with a cycle model of the hold that checks the pulse and SNAPSHOT_PENDING in every cycle: two TAKEs joined with CLEAR on either, a TAKE right after a snapshot waiting for the modelled scrub, readiness that returns in the CHECK or the COMMIT cycle of a second TAKE, and 40 rounds of random readiness, scrub lengths and TAKE bursts;
* a read and a write that meet on one register, where the read must return the new value exactly when the B response came first;
* FREE_CELLS, CELLS and CELLS_PEAK of every feed while each input changes every cycle, so each read must return the input of the third cycle before ``rvalid`` rose, and refused writes to them;
* an access in the first cycle after reset, at the start and after a reset in mid-traffic.

``dv/checkers/atk_csr_chk.sv`` is bound to ``atk_csr`` and checks the AXI4-Lite rules on both sides, reset behaviour, the one-cycle pulses and the snapshot hold (a pulse only after ``stats_swap_ready``, at the first chance, and SNAPSHOT_PENDING kept until it).

Common library
--------------

The common library holds the RAM wrappers, the FIFO, the register slice and
the round-robin arbiter that every unit builds on. All of them are clocked by
``clk``. The FIFO, the slice and the arbiter take the synchronous active-high
``rst``. The RAM wrappers have no reset and their contents are undefined until
written.

Two-port RAM (atk_ram_1r1w)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAM has one write port and one read port. A read returns its word on
``rd_data`` in the cycle after ``rd_en``, and the port keeps that word until
the next read.

=========== ===== ============== ==========================================
Port        Dir   Width          Meaning
=========== ===== ============== ==========================================
wr_en       in    1              write ``wr_data`` to ``wr_addr``
wr_addr     in    clog2(DEPTH)
wr_data     in    WIDTH
rd_en       in    1              read ``rd_addr``
rd_addr     in    clog2(DEPTH)
rd_data     out   WIDTH          registered, valid the cycle after ``rd_en``
=========== ===== ============== ==========================================

- A read and a write to the same address in the same cycle return the old
  word. The new word is seen by reads from the next cycle on.
- An address at or above ``DEPTH`` with its enable asserted is a caller
  error. The write may land anywhere or nowhere and the read returns an
  undefined word. The bound checker flags it.
- Reading a word that was never written returns an undefined value.

Single-port RAM (atk_ram_1rw)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========== ===== ============== ==========================================
Port        Dir   Width          Meaning
=========== ===== ============== ==========================================
en          in    1              access this cycle
we          in    1              with ``en``, write, otherwise read
addr        in    clog2(DEPTH)
wr_data     in    WIDTH
rd_data     out   WIDTH          registered, valid the cycle after a read
=========== ===== ============== ==========================================

``rd_data`` keeps the last word read through write cycles and idle cycles.
Address errors are handled as for the two-port RAM.

FIFO (atk_fifo)
~~~~~~~~~~~~~~~

The FIFO is first-word fall-through with registered outputs. ``m_data`` is
the oldest word whenever ``m_valid`` is high. ``DEPTH`` must be at least 2.

=========== ===== ================= =======================================
Port        Dir   Width             Meaning
=========== ===== ================= =======================================
s_valid     in    1
s_ready     out   1                 registered
s_data      in    WIDTH
m_valid     out   1                 registered
m_ready     in    1
m_data      out   WIDTH             registered
count       out   clog2(DEPTH+1)    words held, registered
=========== ===== ================= =======================================

- A word is taken on a cycle with ``s_valid`` and ``s_ready`` high and leaves
  on a cycle with ``m_valid`` and ``m_ready`` high.
- ``count`` is the number of words taken minus the number delivered, as of
  the start of the cycle. It moves by exactly the push minus the pop of the
  previous cycle.
- ``m_valid`` is high exactly when ``count`` is not zero. A word pushed into
  an empty FIFO is on ``m_data`` the next cycle.
- ``s_ready`` is high exactly when ``count`` is below ``DEPTH``, except
  during reset and the first cycle after it, when it is low.
- With ``s_valid`` and ``m_ready`` held high the FIFO moves one word a cycle.
- ``s_valid`` while ``s_ready`` is low does nothing. The word must be held
  until it is taken.

Register slice (atk_skid)
~~~~~~~~~~~~~~~~~~~~~~~~~

The slice holds up to two words and moves one word a cycle when neither side
stalls. ``s_ready``, ``m_valid`` and ``m_data`` come straight from registers,
so the slice cuts every path between its two sides. The ports are those of
the FIFO without ``count``.

- ``m_valid`` is high exactly when the slice holds a word. A word taken into
  an empty slice is on ``m_data`` the next cycle.
- ``s_ready`` is low only while two words are held, during reset, and in the
  first cycle after reset.

Round-robin arbiter (atk_rr_arb)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========== ===== ====== ==================================================
Port        Dir   Width  Meaning
=========== ===== ====== ==================================================
req         in    N      one bit a requester
advance     in    1      the current grant is taken this cycle
grant       out   N      one-hot, combinational from ``req`` and the pointer
grant_valid out   1      ``req`` is not zero
=========== ===== ====== ==================================================

The arbiter keeps a priority pointer, which is 0 after reset. ``grant``
selects the first requester found scanning upward from the pointer and
wrapping past ``N-1`` to 0. When ``advance`` is high the pointer moves to the
requester after the one granted, so a requester that keeps its request up
waits for at most ``N-1`` taken grants.

- With no request, ``grant`` is zero and ``grant_valid`` is low.
- ``advance`` without ``grant_valid`` is a caller error. The pointer does not
  move and the bound checker flags it. Every caller in the block gates
  ``advance`` with ``grant_valid``, so the rule is checked at the top level
  too.
- The pointer moves only on ``advance``. A grant that is not taken can change
  in the next cycle if ``req`` changes.

Bound checkers
~~~~~~~~~~~~~~

Every instance of the library carries a checker through ``bind``. A failed
check reports an error and fails the run.

================== =========================================================
Unit               Checks
================== =========================================================
atk_ram_1r1w       enabled write and read addresses below ``DEPTH``
atk_ram_1rw        enabled address below ``DEPTH``
atk_fifo           ``count`` never above ``DEPTH``, no ``s_ready`` when full,
                   no ``m_valid`` when empty, ``count`` follows push and pop,
                   ``m_data`` and ``m_valid`` held while stalled on either side
atk_skid           at most two words held, ``s_ready`` high whenever one
                   register is free, ``m_valid`` tracks occupancy, data held
                   while stalled on either side
atk_rr_arb         grant one-hot and only to requesters, ``grant_valid``
                   equal to any request, ``advance`` only with a grant, no
                   requester passed over ``N`` times
================== =========================================================

Note that the FIFO and slice checkers also check the upstream side. A unit
that drops ``s_valid`` or changes ``s_data`` before the word is taken will
fail them, because the contract requires AXI-Stream behaviour on every
valid/ready bus.

Common library microarchitecture
--------------------------------

RAM wrappers
~~~~~~~~~~~~

In simulation and in any build without ``ATK_SYNTH_MACROS`` both wrappers are
a plain register array with a registered read port. The array is not reset.
Arrays of 4,096 bits or less stay in flops in every build.

With ``ATK_SYNTH_MACROS`` defined, an array over 4,096 bits is tiled onto one
type of ASAP7 macro, chosen when the wrapper is elaborated:

- ``atk_ram_1rw`` uses the single-port macros (``fakeram7_*`` and
  ``fakeram_*``, 15 sizes).
- ``atk_ram_1r1w`` uses the register files (``fakeregfile_32x46``,
  ``fakeregfile_64x64`` and ``fakeregfile_128x64``).

For each macro in the list we count the tiles, ``ceil(DEPTH/depth)`` rows by
``ceil(WIDTH/width)`` columns, and multiply by the macro outline grown by the
2 um placement halo. The smallest total wins, and on a tie the one with fewer
tiles. Without the halo term the choice drifts towards dozens of the smallest
macros. The outlines were taken from the LEF files of the platform.

Tiling
^^^^^^

- The upper address bits pick the row and the lower bits address inside the
  macro. Only the selected row is enabled.
- Columns past ``WIDTH`` are written with zeros and their read data is
  dropped.
- Macro depths are powers of two, so a ``DEPTH`` that is not leaves the top
  words of the last row unused.
- The read row is registered with the read and selects the row on the way
  out. The select is padded to a power of two with zero rows, so it never
  indexes past its end.

Read data
^^^^^^^^^

The macros register their read data on the clock edge (the Liberty timing of
``rd_out`` and ``rdata_out`` is ``rising_edge``), so no extra pipeline stage
is needed for the one-cycle latency. We do not rely on the macro output
holding between reads, because a single-port macro may change it on a write.
The wrapper therefore keeps a copy of the last word read and drives it
whenever the previous cycle was not a read. This costs ``WIDTH`` flops and one
2:1 multiplexer a wrapper, and it makes the macro build behave the same as the
flop build cycle for cycle.

Two-port mapping
^^^^^^^^^^^^^^^^

No register file is deeper than 128 words, so deeper 1R1W arrays are banked in
depth on register files. Every bank keeps its own read and write port, so a
read and a write never compete for a bank and no stall is needed.

Limits of this mapping:

- The old-data rule for a read and a write to the same address relies on the
  register file returning the old word in that case. The Liberty files do not
  state this, and our macro models are written that way. If the real macro
  returns new or undefined data, the wrapper needs a bypass that it does not
  have today.
- The write mask of the register file is tied high, which assumes a mask bit
  high enables its bit.
- Deep arrays take many macros. A 2048 x 424 array needs 16 rows by 7
  columns, 112 register files. The whole large build elaborated with macros
  holds 2,364 ``fakeregfile_128x64``, of which 2,048 are the join rows
  (128 a table).
- The read select after the macros grows with the row count (16:1 for 2048
  words), which sits after the macro clock-to-output delay.

Defining ``ATK_RAM_1R1W_COPIES`` as well switches every 1R1W array deeper
than 128 words to two copies of a single-port array (each an
``atk_ram_1rw``) and a one-bit table per word that records which copy holds
the latest value. A read goes to the copy the table names, and a write goes
to the other copy whenever a read is present (to copy 0 otherwise), so the two
never meet on one macro. A read in the cycle of a write to its address returns
the old word without relying on any macro collision behaviour. The costs:

- twice the storage, plus ``2^clog2(DEPTH)`` table flops and their read
  multiplexer,
- the table sits between ``rd_addr`` and the macro enables, which is the
  latest path in synthesis (69 ps of slack at 2.60 ns with 0.5 ns input delay
  for 2048 x 424),
- the table has no reset. Any start value is consistent, and it is cleared
  by an ``initial`` block inside ``translate_off`` so that four-state
  simulation does not lose a write next to a read of a never-written word.

For a 2048 x 424 array this trades 112 register files for 22
``fakeram7_2048x39``, at about 2.4 times the synthesized area. Which mapping
the layout wants is a decision for the floorplan. The register file banks
stay the default.

Chosen mappings
^^^^^^^^^^^^^^^

The sizes below are the ones the testbench runs with macros, plus the arrays
named for the large build. Synthesis of each size alone gave the same macro
counts.

============ ============= ========================= ======
Wrapper      Depth x width Macro                     Tiles
============ ============= ========================= ======
atk_ram_1rw  300 x 100     fakeram7_128x64           3 x 2
atk_ram_1rw  1024 x 64     fakeram_256x64            4 x 1
atk_ram_1rw  1024 x 128    fakeram_256x128           4 x 1
atk_ram_1rw  2048 x 39     fakeram7_2048x39          1 x 1
atk_ram_1rw  64 x 256      fakeram_64x22             1 x 12
atk_ram_1rw  256 x 130     fakeram7_256x34           1 x 4
atk_ram_1r1w 128 x 64      fakeregfile_128x64        1 x 1
atk_ram_1r1w 300 x 100     fakeregfile_128x64        3 x 2
atk_ram_1r1w 2048 x 40     fakeregfile_128x64        16 x 1
atk_ram_1r1w 2048 x 424    fakeregfile_128x64        16 x 7
atk_ram_1r1w 50 x 90       fakeregfile_64x64         1 x 2
atk_ram_1r1w 32 x 138      fakeregfile_32x46         1 x 3
============ ============= ========================= ======

Macro models
^^^^^^^^^^^^

``syn/macros/`` holds our own simulation models, one file a macro, with the
module and pin names of the Liberty files. A single-port model writes on
``ce_in`` and ``we_in``, reads on ``ce_in`` alone, and leaves ``rd_out``
unknown after a write so that a wrapper depending on it fails. A register file
model writes under the mask on ``wclk`` and reads on ``rclk``, returning the
old word on a same-address collision. The models are for simulation only and
are never read by synthesis, which takes the macros from their Liberty files.

FIFO
~~~~

The FIFO stores words in three places, in order of age: two output registers
(head and tail), one read in flight from the RAM, and an ``atk_ram_1r1w`` of
``DEPTH-2`` words (2 words for ``DEPTH`` 3 and 4, none for ``DEPTH`` 2).

- A push goes straight to the output registers when the RAM is empty and the
  output registers, counting the read in flight, have room after this cycle's
  pop. Otherwise it is written to the RAM.
- A RAM read is issued whenever the RAM holds a word and the output registers
  will have room for it when it lands.
- While the RAM holds anything, the output registers and the read in flight
  hold two words between them, so the RAM never needs more than ``DEPTH-2``
  words and never sees a read and a write to one address.

Latency from a push into an empty FIFO to ``m_valid`` is one cycle. The
second output register absorbs the read that lands while the head is
stalled, which keeps the rate at one word a cycle. ``count``, ``s_ready`` and
``m_valid`` are registers computed from next-state values. The latest path
runs from ``m_ready`` through the count update into ``s_ready`` and the RAM
count.

Register slice
~~~~~~~~~~~~~~

``atk_skid`` is the usual two-register slice: an output register and a skid
register that catches the word accepted in the cycle the output stalls.
``s_ready`` is a register set to the inverse of the next skid occupancy and is
held low by reset.

Arbiter
~~~~~~~

The pointer is kept as a mask of the requesters at and above it. The grant is
the lowest set bit of the masked requests, or of all requests when the masked
set is empty, found with ``x & (~x + 1)``. On ``advance`` the mask becomes
every bit above the grant, which is empty after the top requester and so
wraps to 0. The path from ``req`` to ``grant`` is one ``N``-bit add and a
few gates. The mask enable is ``advance`` and ``grant_valid`` already, so a
caller's own gate with ``grant_valid`` adds no logic.

Timing
~~~~~~

We synthesized the units alone at 2.60 ns with 0.5 ns of input and output
delay on every port. All met timing: a 512 x 64 FIFO (four register files), a
16 x 32 FIFO, a 4 x 128 FIFO, a 32-bit slice, a 32-way arbiter and the RAM
sizes in the table above. The arbiter is the tightest, because ``grant`` is
combinational from ``req`` and so the path crosses the unit inside one
cycle.

Verification
~~~~~~~~~~~~

The testbench ``dv/lib/tb_lib.sv`` (file list ``dv/lib/lib.f``) runs 27 cases
side by side, each checked against its own model:

- Seven FIFOs (depth 2, 3, 4, 5, 16, 100 and 512) and two slices against a
  queue model. Every cycle it compares ``count``, ``m_valid`` and ``s_ready``
  with the model and every popped word with the queue head. Each case runs
  random rates, then 300 cycles at full rate with exactly 200 pops required
  in the last 200 of them, then fills to full and drains.
- Five arbiters (``N`` of 1, 2, 3, 5 and 8) against a cyclic scan from a model
  pointer, ending with every request held to check strict rotation.
- Thirteen RAMs against an array model, with about a fifth of two-port reads
  hitting the address being written. ``rd_data`` is compared every cycle, so
  holding between reads is checked too.

Each case draws from its own xorshift generator seeded from ``+seed=N``
(default 1), so the stimulus does not depend on the simulator's process order.
The RAM cases also fold every read word into a signature. The same testbench
compiled with ``ATK_SYNTH_MACROS`` and the models in ``syn/macros/`` must
print the same RAM signature as the flop build, and so must the build with
``ATK_RAM_1R1W_COPIES`` added. This shows that both macro mappings give the
same read data as the behavioural wrapper for the same stimulus. A
watchdog ends the run after 100,000 cycles. The last line is ``PASS`` or
``FAIL``. A failed bound checker reports an error and the run exits with a
failure status.

Truncated packets on the outcome bus
------------------------------------

The parser marks every truncation on the packet's END event (``ATK_EV_TRUNC``),
including the cases where the frame itself ends on time: a message that runs
past the UDP payload end, a payload that ends before COUNT messages, and COUNT
messages that end before the payload end. Only the first kind shortens the
payload stream, so the buffer cannot see the others from the payload alone. We
carry the flag to the buffer on the packet outcome.

Sequencer
~~~~~~~~~

The packet outcome gains one field, added to the outcome table:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ATK_PO_TRUNC`` (bit 47)
     - the packet's END event carried ``ATK_EV_TRUNC``

``ATK_PO_W`` is 48. The bit is taken from the END event that closes the
packet, so it is set on the outcome of a truncated packet whether or not the
packet delivered any message. A duplicate copy with count 0 is marked too,
which the buffer ignores because such a packet is never streamed.

Packet buffer
~~~~~~~~~~~~~

Bit 34 of the first beat's ``tuser`` is set when fewer bytes arrived than were
admitted, or when the packet's outcome has ``ATK_PO_TRUNC`` set. The two
sources are ORed, so a packet cut short by an early ``tlast`` is marked even if
its outcome is not, and the outcome may arrive before or after the last payload
beat. The table row for bit 34 becomes:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 34
     - truncated: fewer bytes arrived than were admitted, or ``ATK_PO_TRUNC``

Verification
~~~~~~~~~~~~

- The sequencer testbench builds the truncated bit in its reference model from
  the END event and compares it on every outcome. Its truncation test adds a
  packet whose count is below the messages present (every counted message
  delivered, flag set) on both lines, and a truncated duplicate that delivers
  nothing. The random tests set the flag on 3 % of complete packets, and every
  test checks that the number of marked outcomes matches the model.
- The buffer testbench sets ``ATK_PO_TRUNC`` on one outcome in eight and
  expects bit 34 from either source. The random phase fails if no packet was
  marked by its outcome alone.
