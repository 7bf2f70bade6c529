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
   * - verdicts, ``ATK_SEQ_LAT`` = 5 cycles after a message event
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
     - input control (``tready``, frame and beat counts), the descriptor, request and response FIFOs, counter
       merge
   * - ``atk_ingress_header``
     - header capture and the five-stage check pipeline
   * - ``atk_ingress_walker``
     - beat FIFO, packet state, message walk, event time pipeline, payload realigner and payload FIFO,
       refusal records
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

The sequencer is three steps that meet only in registers. The message path
gives each line's message its verdict from the line's cursor and moves R. The
event engine takes the starts (PKT, heartbeat and REFUSED), the ENDs and the
internal steps one a cycle, and keeps the index. The release step releases or
passes one entry a cycle. The engine and the release step read registered
summaries of the index, and each forwards its own results that the summaries
do not show yet, so neither needs a bubble between dependent actions. Numbers
are 33-bit keys, the number minus its context's base, and every order is the
sign of a 33-bit difference (``atk_seq_key.vh``).

Units
~~~~~

The units fall into three groups that exchange the buses of
``atk_seq_defs.vh``. Every unit has at most 40 ports and about 400 lines of
logic.

.. list-table::
   :header-rows: 1

   * - group
     - unit
     - work
   * - event path
     - ``atk_seq_events``
     - start lane, END queue of 8, step request, issue stage and its compares
   * - event path
     - ``atk_seq_engine``
     - decide stage, forwarding, line packets, loss posts, count-0 outcomes at END
   * - event path
     - ``atk_seq_index``
     - 80 entries of keys and flags in flops, compare port, age matrix, free picks,
       count, per-entry flags
   * - event path
     - ``atk_seq_summary``
     - L, window slots, arriving, head and pass picks, empty contexts
   * - event path
     - ``atk_seq_slots``
     - slot table behind ``atk_ram_1r1w``, its write pipeline and read arbitration
   * - message path
     - ``atk_seq_cursors``
     - line cursors, verdicts, list changes, packet closes (replaces ``atk_seq_verdicts``)
   * - message path
     - ``atk_seq_coverage``
     - 80 intervals shared by the contexts and tagged, one search port
   * - message path
     - ``atk_seq_run``
     - R of each context, posted losses applied as a fourth line
   * - message path
     - ``atk_seq_holes``
     - hole, timers, heartbeat mark, reveal, gap and lost records, loss requests
   * - message path
     - ``atk_seq_records``
     - gap, lost and reorder-drop records (kept, one drop a cycle)
   * - sessions and release
     - ``atk_seq_lines``
     - port select per line (kept)
   * - sessions and release
     - ``atk_seq_session``
     - session classes, contexts, drain with its early end, flush, takeback, silence
   * - sessions and release
     - ``atk_seq_release``
     - E of each context, releases, passes, masking, skips over lost ranges
   * - sessions and release
     - ``atk_seq_outcomes``
     - release queue of 4, count-0 queue of 4 a line, ``m_po``
   * - sessions and release
     - ``atk_seq_skew``
     - 16-deep history of A and B starts (kept, one start a cycle)
   * - sessions and release
     - ``atk_sequencer``
     - top level, counters, ``passing``

``atk_seq_reorder``, ``atk_seq_window``, ``atk_seq_starts`` and
``atk_seq_scan`` are deleted, and so are the per-entry runs of the old
``atk_seq_run`` and the three search ports of the list. ``atk_seq_free_pick``
stays and gives the index its two lowest free entries.

Pipeline
~~~~~~~~

Cycles are counted from the port cycle c of the event, the cycle in which it is
on its port's bus.

.. list-table::
   :header-rows: 1

   * - cycle
     - start (PKT, heartbeat, REFUSED)
     - MSG
     - END
   * - c + 1
     - line stage
     - line stage
     - line stage
   * - c + 2
     - start bus from the session stage (class, context, first and last key),
       written into the start lane; a session change has opened its context
     - session stage: key, context, drop
     - session stage: valid count, last key, cut
   * - c + 3
     - issue (I): compares against the index, L, the window slots and the
       list
     - cursor compares
     - cursor stage
   * - c + 4
     - decide (D): index written at the end of the cycle
     - verdict, list change, R step
     - close with its received flag, into the END queue
   * - c + 5
     - write (W): decision bus to the message path, loss post applied by the
       R stage after the messages of port cycle c + 1, slot table read of the
       revealing entry
     - ``m_vd``
     - issue at the earliest
   * - c + 7
     - slot table row written
     -
     -

The verdict latency ``ATK_SEQ_LAT`` is 5. A start never waits, because the
block's start grant passes at most one PKT, heartbeat or REFUSED event a
cycle and the engine issues a start in the cycle after its session stage,
ahead of every waiting END. So the decision of a start at port cycle c is
registered at the end of c + 4, and the verdict stage of its first message
(port cycle c + 1 at the earliest) reads it in c + 5. The live path gains one
cycle, taken from its slack.

Because the first message can follow its PKT by one cycle, no decision of a
start can see the messages of its own port cycle. The order that the engine
gives, and that the specification states, is therefore:

- a start of port cycle c sees R after the messages of port cycles up to
  c - 2, raised by the losses posted in the two cycles before its decision;
- a loss posted by a start of port cycle c is applied after the messages of
  port cycle c + 1;
- an END acts when it is issued, at c + 5 of its port cycle or later, so a
  start sees only the ENDs issued before it. The next start of the same line
  is always decided before that line's END of the previous packet;
- the release step acts on the summaries and the outcomes of the entries, and
  no start depends on it except through the index count.

Event queue and issue
~~~~~~~~~~~~~~~~~~~~~

``atk_seq_events`` holds three sources, taken in this order of priority in the
issue stage:

1. the start lane, one register, written from the start bus in c + 2;
2. the END queue, 8 entries, written with up to three closes a cycle in line
   order (A, B, R) and read one a cycle;
3. one step request (a loss of the hole timer or of a flush step), held until
   it is taken.

Each queue entry holds the close bus fields and the line's open packet (entry,
cell, announced last key, packet time), taken when the close enters the queue
in c + 4 of the END. That is after the decide stage of the packet's own start
and before the decide stage of the line's next start, so the END never reads
the line's state again.

The queue is written at most three and read at most one a cycle. Three lines
of 69-byte frames at line rate on one feed give 0.28 starts and 0.28 ENDs a
cycle, so the engine is busy 0.55 of its cycles and the queue is empty most of
the time. A burst of three ENDs in one cycle with a start in each of the next
three cycles leaves five ENDs waiting. The queue cannot overflow while each
line starts at most one packet every 8 cycles, and the bound checker asserts
that it never does.

The issue stage registers, for the event it takes:

- the match vector (entries of the event's context whose first key equals the
  event's key) and the above vector (held entries with a first key above the
  event's key), from the entries at the end of the previous cycle. For an END
  the key is the packet's first key from the close bus;
- the compares of the first and last key against R at the end of c + 2 and
  against the loss posted in c + 2, of the first key against the summary's L
  and against the keys of the engine's inserts of the last four cycles, and
  the window slots taken in both contexts plus the slots of the inserts that
  the summary does not show yet;
- the search of the coverage list for a start of a sequenced class.

Decide stage
~~~~~~~~~~~~

``atk_seq_engine`` decides one event a cycle from the issue stage's registers,
the summaries and the results of the events before it. A start is decided by
the rows of the specification's start table. A decision in cycle D sees:

.. list-table::
   :header-rows: 1

   * - what the decision reads
     - state it sees
   * - R of its context
     - the end of D - 2, raised to the last number of every loss posted in
       D - 2 or D - 1
   * - the index count and the line's open packet
     - exact
   * - the copy match
     - the entries at the end of D - 2, with the insert of D - 1 added and an
       entry it freed removed
   * - a ready entry still arriving
     - the entries and R at the end of D - 3, with an insert at the run in
       D - 1 added and the entry that an END of D - 1 closed removed
   * - the window slots taken, both contexts together
     - the entries and R at the end of D - 4, plus the slots taken in D - 3,
       D - 2 and D - 1
   * - L and its ended flag
     - the entries and R at the end of D - 5. An early insert of D - 4 to
       D - 1 below L is L instead and counts as arriving
   * - the revealing entry of a held insert
     - the entries and R at the end of D - 2

A freed slot or an entry that became ready in the last cycles may still count
as taken or not ready, and L may be an entry that became ready meanwhile.
Such a decision never declares a settled number, because the R stage stops a
loss below the lowest settled number. A slot is never counted as free while
it is taken.

At the end of the decide stage the engine writes the index (insert, close,
heir of a slot) and the line's open packet, and the index its count. The
decision bus and the loss post are registered and reach their users in the
next cycle.

An END sets its entry's last key to the last valid key and marks it ended.
When nothing was received, or the feed is disabled, it frees the entry and
sends its count-0 outcome on the free bus. When the entry held its number's
window slot, the oldest other entry of the match vector (or the insert of the
last cycle) takes the slot over. A truncating END passes its announced end to
the holes unit as a heartbeat of number f + n would. An END of a packet without
an entry sends its count-0 outcome at once.

At the drain end each open old-session packet is closed by a cut. A cut entry
that received nothing is freed, and its outcome waits for the packet's END (a
close marked late). A cut entry that received messages is ended and waiting,
and the release step does not pass it until its END has come, because the
port's writer owns its cells until then. The engine keeps each line's cut
entry until the release step removes it, and the late END writes the index
only while it is kept, so it never touches an entry that a later start has
taken. A release of a waiting entry with a
count above 0 is not held back.

A step request posts its loss when no start or END is waiting. A window-full or
quota loss and a step loss are never posted in one cycle.

Index and keys
~~~~~~~~~~~~~~

``atk_seq_index`` keeps every entry in flops: used, context, first key, last
key, held, ended, waiting, truncated, slot (the entry holds its first
number's window slot) and its part of the age matrix. The age matrix has one bit for every pair
of entries (3,160 flops), set at an insert against every used entry, and gives
the oldest of any set of entries in one AND-OR step.

Per-entry flags are registered every cycle from the entries and from R and E of
the previous cycle, and read as clear in the cycle after an insert. The ready
flag of the current cycle (``entry_ready_now``) feeds the window slots, L and
the arriving vector, so that each of them is of one cycle's entries and R.

.. list-table::
   :header-rows: 1

   * - flag
     - set when
   * - ready
     - first key at or below R + 1 of its context
   * - reached
     - first key at or below E of its context
   * - passed
     - last key below E of its context

The count of used entries changes by one at an insert, a free at END and a
removal by the release step, and never by a population count. The lowest and the highest
free entry are picked from the used flags of the previous cycle, so the decide
stage takes the highest when the previous cycle's insert took the lowest.

Summaries
~~~~~~~~~

``atk_seq_summary`` computes from the per-entry flags:

.. list-table::
   :header-rows: 1

   * - summary
     - from
     - state of cycle
   * - head of the front context: oldest reached, not passed, not masked
     - age matrix over the flags
     - t - 2
   * - pass candidate of the front context: oldest ended entry that is passed,
       not waiting, not masked (any ended entry while disabled)
     - age matrix over the flags
     - t - 2
   * - arriving, per context: a ready entry not ended
     - OR of the flags
     - t - 2
   * - arriving vector of the front context
     - the current ready flags, two registers
     - t - 3
   * - empty, per context
     - OR of the used flags
     - t - 1
   * - window slots taken, per context: slot and not ready
     - adder tree in two stages
     - t - 3, from the current ready flags
   * - L of the front context: the lowest slot holder that is not ready, with
       its entry and ended flag
     - compare tree in three stages
     - t - 4, from the current ready flags

Only the slot holder of a first number is in L's tree, so L is the entry of its
number that started first. L serves the holes of the front context, and the
window-full and quota rows, which act only when the start's context is the
front one. During a drain or a flush an old-session start that finds the
window full follows the window-full rows, and a new-session one is a reorder
drop. The quota row acts only outside a drain and a flush.

Slot table
~~~~~~~~~~

``atk_seq_slots`` keeps the fields that no decision reads in a table of 80 rows
of ``ATK_SQR_W`` bits behind ``atk_ram_1r1w``: cell, line, held, truncated,
start time, packet time, and the reveal (start time, line and packet time of
the revealing entry). The slot table builds the row from the decision bus and the start bus, and
writes it in c + 7 of the start, after the read of its revealing entry. The
revealing entry is the oldest held entry above the new one that is not ready,
picked in the decide stage from the above vector and the ready flags, and the
entry reveals itself when there is none. A revealing row still in the write
pipeline is taken from it. Because ``now`` only grows, an
insertion never changes the reveal of an entry already in the index.

The read port serves the engine first, then the release step, then the holes
unit, and gives the row two cycles after the request. The engine reads in the
cycle after every insert, whether or not another entry reveals the new one, so
the release step makes no release or pass in that cycle. Every reader asks for a
row after it has been written, because an entry is first seen by the release
step and by L no earlier than c + 8.

Message path
~~~~~~~~~~~~

The message path follows the specification's verdict rules. A message in port
cycle m is compared with its line's cursor in m + 3 and gets its verdict in
m + 4, from the two compares, the earlier lines' messages of its cycle, the
decision of its packet's start and R. The cursor of a new packet is the search
result of its start's issue stage, brought up to date with the list changes
since, and is installed in the start's decide stage.

The coverage list never holds two intervals of a context that touch. A grow
or a make whose new end reaches the next interval absorbs it in the same cycle:
the lower interval takes the end and the link of the upper one, the upper slot
is freed, and every cursor that stands on it moves to the lower slot. The next
interval may be a listed one or one made by an earlier or later line in the
same cycle, so joins chain through the cycle's changes in number order, and the
lowest change of a chain keeps its slot. Each line's change carries the joined
end, the joined link and the slot it frees, worked out in the verdict stage
from the line's cursor and the interval after it. The list reads that interval
for the line's own next interval (``walk_next``) and for the first interval of
each context (``first_walk``), and a head cursor takes the read of its context.

Because no intervals touch, the first interval of a context is the whole run
of settled numbers above R + 1. The R stage (``atk_seq_run``) moves R in m + 4
over the messages received at R + 1 and then over the first interval as it
stood at the end of the last cycle. A line whose first copy lies right above
an earlier line's head grow of the same cycle grows the head as well, so R + 1
moves once for each line in turn that receives it, by up to three. When the first interval grew in the same
cycle, R stops at its registered end and the interval stays in the list from
there, so the new numbers are passed a cycle later. A posted loss is applied after those messages, as a fourth line after
A, B and R: it runs from R + 1 as it is then and ends at the posted end or below
the lowest settled number above R + 1, whichever is lower, and is empty when a
fill has closed it. No loss is applied while a packet that took a
ready entry, and whose END the engine has not yet decided, starts at or below
the loss's end and announces numbers from R + 1 on (``open_data``). The
engine's view of the arriving entries comes some cycles late, and such a loss
would declare numbers that the packet still receives. The hole is then asked
for again. The applied range goes to the holes unit, which cuts it at
the mark and at the end of a reported gap into records. The run unit raises
``loss_room`` while it can take a loss of two holes.

The holes unit keeps the mark of each context with the time it first rose above
R + 1. The hole runs from R + 1 to below the lower of L and the mark, and its
reveal is the earlier of L's reveal (read from L's row) and the mark's time.
Losses that the timers or the flush declare are requested on the step bus and
posted by the engine.

A window-full or quota loss names L as its decision saw it (its entry, or no
L) on the loss bus. The holes unit sees L through the summary some cycles
later, so an early entry inserted by one of the last decisions can be L before
the unit knows it. The unit takes the named entry's reveal from the last five
rows that the slot table wrote, or from the row it has read for its own L, and
otherwise reads the row itself while the loss's records wait. A kept row counts
only while no row write has hit its entry since the read, because a write means
that the entry was freed and taken by a later start (a later session's number
can have the same key). A read whose entry is written before it returns is
made again. Losses of the timers and the flush name no L and take the unit's
own.

The engine's view of L lags the index by four cycles, so a loss decided
within four cycles of an END that freed L would name the freed entry. Its row
then carries the freed packet, or the packet of a later start that has taken
the entry. The engine keeps the ENDs of the
last six cycles that freed their entry, each with its first number and its
heir (the oldest held copy of the same first number). A loss whose L matches
one of them in entry and first number names the heir instead. The range is
unchanged, because the heir has the same first number. An END that frees a
kept heir hands its own heir to the older records. With these, the decision's
L is L at the R stage whenever the loss declares numbers, because an L that
has become ready meanwhile leaves the loss empty. A freed L without a heir is
still named, with its first number, and the next lowest early entry is not
looked up, so such a loss ends below the freed number and its records carry the
row of the freed entry.

Release step
~~~~~~~~~~~~

``atk_seq_release`` acts once a cycle on the releasing context with a release
of the head once it has ended, or a pass. It masks every entry it has acted on
for two cycles, until the summaries show the removal, and after a release that
moved E it waits for a head computed with the new E, so dependent releases come
every third cycle and passes every cycle. It reads the acted-on row from the
slot table for the outcome. E skips lost ranges, of which four wait above E.

A release or a pass waits while the release queue of the outcome path is full.
An END never waits: its count-0 outcome goes to its line's queue of 4, and the
output takes the release queue and the line queues in turn, one outcome a
cycle.

Sessions
~~~~~~~~

``atk_seq_session`` keeps the current, old and previous sessions with E and
base, the drain and silence timers and each line's open packet. A session
change opens the new context at the end of the session stage, so the event that
caused it issues against the new context. The drain ends when its time is up,
or early when the index count leaves fewer than 8 free entries, which is
counted. At the drain end the open old-session packets are cut and their closes
go through the END queue. The flush then asks the holes unit for one loss with
the session reason per hole through the step bus, and the release step releases
and passes the old entries first. The flush ends when the old context is empty,
its mark is clear and no loss step of the holes unit waits, because a step
decided after the context had opened for a later session would declare that
session's numbers lost.

Ports
~~~~~

Widths named ``K``, ``N`` and ``E`` are ``ATK_SEQ_KEY_W``, ``ATK_SEQ_ENTRIES``
and ``ATK_SEQ_ENTRY_W``. Every unit also has ``clk`` and ``rst``.

.. list-table:: ``atk_seq_events``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``start_valid``
     - in
     - ``1``
     - start bus of the session stage
   * - ``start_data``
     - in
     - ``ATK_SQS_W``
     - its fields
   * - ``lane_data``
     - out
     - ``ATK_SQS_W``
     - the start in the issue stage, for the engine
   * - ``close_valid``
     - in
     - ``3``
     - closes of the message path, one a line
   * - ``close_data``
     - in
     - ``3*ATK_SQE_W``
     - their fields (ATK_SQE)
   * - ``line_data``
     - in
     - ``3*ATK_SQP_W``
     - each line's open packet, written at the start's decide stage
   * - ``step_valid``
     - in
     - ``1``
     - loss request of the holes unit
   * - ``step_data``
     - in
     - ``ATK_SQT_W``
     - context, reason and last key
   * - ``step_ready``
     - out
     - ``1``
     - the request is issued
   * - ``search_valid``
     - out
     - ``1``
     - a sequenced packet start searches the list
   * - ``compare_key``
     - out
     - ``K``
     - key of the issued event
   * - ``compare_ctx``
     - out
     - ``1``
     - its context
   * - ``compare_match``
     - in
     - ``N``
     - entries of the context with that first key
   * - ``compare_above``
     - in
     - ``N``
     - held entries of the context with a higher first key
   * - ``issue_valid``
     - out
     - ``1``
     - an event in the decide stage
   * - ``issue_kind``
     - out
     - ``2``
     - start, END or step (ATK_SQK_*)
   * - ``issue_event``
     - out
     - ``ATK_SQX_W``
     - start, queue entry or step bus
   * - ``issue_match``
     - out
     - ``N``
     - registered compare
   * - ``issue_above``
     - out
     - ``N``
     - registered compare
   * - ``queue_count``
     - out
     - ``ATK_SEQ_QUEUE_W``
     - ENDs waiting
   * - ``queue_overflow``
     - out
     - ``1``
     - the queue lost a close, for the checker

.. list-table:: ``atk_seq_engine``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``feed_enable``
     - in
     - ``1``
     - ENABLE of the feed
   * - ``window``
     - in
     - ``7``
     - WINDOW of the feed
   * - ``draining``
     - in
     - ``1``
     - a drain or a flush runs
   * - ``current_ctx``
     - in
     - ``1``
     - context of the current session
   * - ``start_data``
     - in
     - ``ATK_SQS_W``
     - the start in the issue stage (the lane)
   * - ``issue_valid``
     - in
     - ``1``
     - an event in the decide stage
   * - ``issue_kind``
     - in
     - ``2``
     - start, END or step (ATK_SQK_*)
   * - ``issue_event``
     - in
     - ``ATK_SQX_W``
     - start, queue entry or step bus
   * - ``issue_match``
     - in
     - ``N``
     - registered compare
   * - ``issue_above``
     - in
     - ``N``
     - registered compare
   * - ``run_key``
     - in
     - ``2*K``
     - R of each context, registered by the R stage
   * - ``loss_room``
     - in
     - ``1``
     - the R stage, the records and the skips can take a loss
   * - ``lowest_data``
     - in
     - ``ATK_SQM_W``
     - L of the front context (ATK_SQM)
   * - ``slots_taken``
     - in
     - ``2*ATK_SEQ_SLOTS_W``
     - window slots of each context
   * - ``arriving_front``
     - in
     - ``N``
     - ready entries of the front context that have not ended, from the entries of two cycles before
   * - ``entry_ready``
     - in
     - ``N``
     - first key at or below R + 1
   * - ``entry_slot``
     - in
     - ``N``
     - holds its first number's window slot
   * - ``entry_older``
     - in
     - ``N*N``
     - start order, bit i * N + j set when i started before j
   * - ``free_valid``
     - in
     - ``2``
     - the picks are valid
   * - ``free_entry``
     - in
     - ``2*E``
     - lowest and highest free entry
   * - ``count``
     - in
     - ``ATK_SEQ_COUNT_W``
     - entries in use
   * - ``remove_valid``
     - in
     - ``1``
     - the release step removes an entry
   * - ``remove_entry``
     - in
     - ``E``
     - which one
   * - ``insert_valid``
     - out
     - ``1``
     - an entry is written at the end of the decide stage
   * - ``insert_data``
     - out
     - ``ATK_SQI_W``
     - entry, context, first and last key, slot (ATK_SQI)
   * - ``close_valid``
     - out
     - ``1``
     - an END is written
   * - ``close_data``
     - out
     - ``ATK_SQW_W``
     - entry, last key, free, truncated, cut, late, heir (ATK_SQW)
   * - ``line_data``
     - out
     - ``3*ATK_SQP_W``
     - each line's open packet, written at the start's decide stage
   * - ``decision_valid``
     - out
     - ``1``
     - a start was decided
   * - ``decision_data``
     - out
     - ``ATK_SQD_W``
     - its decision (ATK_SQD)
   * - ``decision_start``
     - out
     - ``ATK_SQS_W``
     - its start bus
   * - ``loss_valid``
     - out
     - ``1``
     - loss post
   * - ``loss_data``
     - out
     - ``ATK_SQL_W``
     - context, reason, upper end and declaring start (ATK_SQL)
   * - ``trunc_valid``
     - out
     - ``1``
     - a truncating END
   * - ``trunc_data``
     - out
     - ``ATK_SQU_W``
     - its announced end plus one, time and line (ATK_SQU)
   * - ``outcome_valid``
     - out
     - ``1``
     - count-0 outcome of a packet without an entry, at its END
   * - ``outcome_data``
     - out
     - ``ATK_SQF_W``
     - line, cell, truncated (ATK_SQF)
   * - ``open_data``
     - out
     - ``3*ATK_SQO_W``
     - each line's packet at the run whose END is not decided (ATK_SQO), to the R stage

.. list-table:: ``atk_seq_index``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``run_key_next``
     - in
     - ``2*K``
     - R of each context as the R stage loads it at the next edge, kept in a register of the index
   * - ``expected_key``
     - in
     - ``2*K``
     - E of each context
   * - ``insert_valid``
     - in
     - ``1``
     - an entry is written at the end of the decide stage
   * - ``insert_data``
     - in
     - ``ATK_SQI_W``
     - entry, context, first and last key, slot (ATK_SQI)
   * - ``close_valid``
     - in
     - ``1``
     - an END is written
   * - ``close_data``
     - in
     - ``ATK_SQW_W``
     - entry, last key, free, truncated, cut, late, heir (ATK_SQW)
   * - ``remove_valid``
     - in
     - ``1``
     - the release step removes an entry
   * - ``remove_entry``
     - in
     - ``E``
     - which one
   * - ``compare_key``
     - in
     - ``K``
     - key of the issued event
   * - ``compare_ctx``
     - in
     - ``1``
     - its context
   * - ``compare_match``
     - out
     - ``N``
     - entries of the context with that first key
   * - ``compare_above``
     - out
     - ``N``
     - held entries of the context with a higher first key
   * - ``entry_used``
     - out
     - ``N``
     - entry in use
   * - ``entry_ctx``
     - out
     - ``N``
     - its context
   * - ``entry_ended``
     - out
     - ``N``
     - its END has come
   * - ``entry_slot``
     - out
     - ``N``
     - holds its first number's window slot
   * - ``entry_trunc``
     - out
     - ``N``
     - its END had TRUNC
   * - ``entry_waiting``
     - out
     - ``N``
     - cut, its END still to come
   * - ``entry_ready``
     - out
     - ``N``
     - first key at or below R + 1
   * - ``entry_ready_now``
     - out
     - ``N``
     - first key at or below R + 1 of this cycle
   * - ``entry_reached``
     - out
     - ``N``
     - first key at or below E
   * - ``entry_passed``
     - out
     - ``N``
     - last key below E
   * - ``entry_older``
     - out
     - ``N*N``
     - start order, bit i * N + j set when i started before j
   * - ``entry_first``
     - out
     - ``N*K``
     - first keys
   * - ``entry_last``
     - out
     - ``N*K``
     - last keys
   * - ``free_valid``
     - out
     - ``2``
     - the picks are valid
   * - ``free_entry``
     - out
     - ``2*E``
     - lowest and highest free entry
   * - ``count``
     - out
     - ``ATK_SEQ_COUNT_W``
     - entries in use

.. list-table:: ``atk_seq_summary``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``feed_enable``
     - in
     - ``1``
     - ENABLE of the feed
   * - ``release_ctx``
     - in
     - ``1``
     - the front context
   * - ``release_mask``
     - in
     - ``N``
     - entries the release step has acted on, not yet shown
   * - ``entry_used``
     - in
     - ``N``
     - entry in use
   * - ``entry_ctx``
     - in
     - ``N``
     - its context
   * - ``entry_ended``
     - in
     - ``N``
     - its END has come
   * - ``entry_slot``
     - in
     - ``N``
     - holds its first number's window slot
   * - ``entry_waiting``
     - in
     - ``N``
     - cut, its END still to come
   * - ``entry_ready``
     - in
     - ``N``
     - first key at or below R + 1
   * - ``entry_ready_now``
     - in
     - ``N``
     - first key at or below R + 1 of this cycle
   * - ``entry_reached``
     - in
     - ``N``
     - first key at or below E
   * - ``entry_passed``
     - in
     - ``N``
     - last key below E
   * - ``entry_older``
     - in
     - ``N*N``
     - start order, bit i * N + j set when i started before j
   * - ``entry_first``
     - in
     - ``N*K``
     - first keys
   * - ``entry_last``
     - in
     - ``N*K``
     - last keys
   * - ``head_valid``
     - out
     - ``1``
     - a head
   * - ``head_entry``
     - out
     - ``E``
     - oldest reached entry that is not passed
   * - ``head_ended``
     - out
     - ``1``
     - it has ended
   * - ``head_first``
     - out
     - ``K``
     - its first key
   * - ``head_last``
     - out
     - ``K``
     - its last key
   * - ``pass_valid``
     - out
     - ``1``
     - an entry to pass
   * - ``pass_entry``
     - out
     - ``E``
     - oldest ended entry that is passed and not waiting
   * - ``lowest_data``
     - out
     - ``ATK_SQM_W``
     - L of the front context (ATK_SQM)
   * - ``slots_taken``
     - out
     - ``2*ATK_SEQ_SLOTS_W``
     - window slots of each context
   * - ``arriving``
     - out
     - ``2``
     - a ready entry of the context has not ended
   * - ``arriving_front``
     - out
     - ``N``
     - ready entries of the front context that have not ended, from the entries of two cycles before
   * - ``empty``
     - out
     - ``2``
     - no entry of the context

.. list-table:: ``atk_seq_slots``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``decision_valid``
     - in
     - ``1``
     - a start was decided
   * - ``decision_data``
     - in
     - ``ATK_SQD_W``
     - its entry, held flag and revealing entry
   * - ``decision_start``
     - in
     - ``ATK_SQS_W``
     - its cell, line and times
   * - ``release_read_valid``
     - in
     - ``1``
     - read of the release step
   * - ``release_read_entry``
     - in
     - ``E``
     - its entry
   * - ``release_read_ready``
     - out
     - ``1``
     - taken this cycle
   * - ``hole_read_valid``
     - in
     - ``1``
     - read of L's row for the holes unit
   * - ``hole_read_entry``
     - in
     - ``E``
     - its entry
   * - ``hole_read_ready``
     - out
     - ``1``
     - taken this cycle
   * - ``read_valid``
     - out
     - ``1``
     - a row two cycles after its read
   * - ``read_owner``
     - out
     - ``1``
     - 1 for the holes unit
   * - ``read_data``
     - out
     - ``ATK_SQR_W``
     - the row (ATK_SQR)


The message path, session and release units keep the ports of their current
files except for these changes, which every unit takes from the buses above:

- ``atk_seq_cursors`` takes the session stage's messages as ``atk_seq_verdicts``
  did, the decision bus in place of the start signals, and the search result of
  ``atk_seq_coverage`` for one start a cycle. It gives the close bus
  (``ATK_SQE``, one a line, in c + 4 of the END) in place of ``close_*``.
- ``atk_seq_coverage`` has one search port (``search_valid``, ``search_ctx``,
  ``search_key``) driven by the issue stage and 80 slots with a context tag.
- ``atk_seq_run`` takes the messages of the verdict stage and the loss bus, and
  gives ``run_key`` (R of each context, registered), ``run_key_next`` (the
  value that register loads, for the index's own copy), ``loss_room`` and the
  applied loss (``applied_valid``, ``applied_ctx``, ``applied_from``,
  ``applied_to``, ``applied_reason``) to the holes unit.
- ``atk_seq_holes`` takes ``lowest_data`` and L's row, the marks' inputs
  (heartbeat decisions and ``trunc_*``), R and the applied loss, and gives the
  step bus and the hole records to ``atk_seq_records``.
- ``atk_seq_release`` takes the head and pass summaries, ``entry_trunc`` and
  ``entry_waiting`` and the slot table's release read, and gives
  ``remove_valid``, ``remove_entry``, ``release_mask``, ``expected_key`` and
  its outcome to ``atk_seq_outcomes``.
- ``atk_seq_outcomes`` takes the free bus of the engine, one outcome a cycle
  tagged with its line.
- ``atk_seq_session`` gives the start bus and ``init_valid``, ``init_ctx``,
  ``init_key``, the closes of the cut packets at the drain end (through the
  message path), and takes ``count`` and the decision bus for the early drain
  end and ``empty`` for the end of the flush.
- ``atk_seq_skew`` and ``atk_seq_records`` take one start or reorder drop a
  cycle from the decision bus.

Bounds
~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - index entries
     - 80 (``ATK_SEQ_ENTRIES``): a window of 64 and 16 for copies and starts at
       the run
   * - list intervals
     - 80 (``ATK_SEQ_INTERVALS``), shared by the two contexts
   * - END queue
     - 8 (``ATK_SEQ_QUEUE``)
   * - start lane, step request
     - 1, 1
   * - lost ranges waiting above E
     - 4
   * - release queue, count-0 queue a line
     - 4, 4
   * - hole queue, drop queue
     - 4, 8
   * - skew history
     - 16 starts

Synthesis
~~~~~~~~~

.. list-table:: ``make synth-unit-atk_sequencer``, default effort, one thread of a loaded machine
   :header-rows: 1

   * - slack, layout estimate (ps)
     - slack between registers, ideal clock (ps)
     - area (um2)
     - registers
   * - 63.2
     - -300.8
     - 29,868
     - 30,510

The sequencer meets 2.60 ns under the layout estimate and stays within the
area budget of 35,000 um2, with the slot table in three register-file macros
apart. It misses the budget of 20,000 registers by about half. The largest
holders are the index (9,263: the keys, 3,160 start-order bits and the flags),
the coverage list (6,377), the END queue (2,434) and the records (2,073). The
worst path between registers runs from a message key of the cursors through
the R stage into R + 2 (``u_run.plus_reg``).

Verification
~~~~~~~~~~~~

``make test-sequencer`` runs the directed cases of the testbench and ``make
test-seq_random`` the generated ones, with expected values from the Python
model. The bound checkers assert the verdict latency, the ``m_po`` handshake,
that the END queue never overflows, that the window and the index stay within
their sizes, that no entry is released or passed twice, that no number is
streamed or lost twice and that streamed runs rise. The sequencer proof in
``formal/sequencer`` drives the sequencer from its ports. Its properties,
depths and results are in the verification notes, section "Sequencer proof".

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
  feed holds no current packet (the last cell of the one before has its output
  slot), or when the head delivers nothing, the output quota is exceeded or the
  output is disabled. A popped packet that is not streamed goes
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

A sweep's record goes out directly when the bank holds a credit and its sweep
queue is empty, else it enters the queue (an ``atk_fifo`` of eight records).
The issue stage counts the sweeps between issue and the decide output and adds
the queue's count, and a sweep is issued only while that sum is below eight, so
the queue never overflows. The credits mirror the two entries that the writer
keeps for sweep records in the bank's FIFO.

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

The writer is split into ``atk_rec_filter`` (match filter of the bank sources), ``atk_rec_source`` (FIFO of one
source, four entries for a bank and two for the others) and the merge in ``atk_record_writer``.

* The filter registers the bank records and then decides in one stage. The sampler test is written as
  ``((n ^ -rank) & mask) == 0`` so that only a 64-to-1 mux and a 30-bit compare sit on the path. The per-domain
  counters add the number of same-domain matches of the cycle.
* Sources are grouped by eight. Each group has a round-robin arbiter and a register, and a second round-robin
  arbiter picks one group a cycle into the output register that faces the DMA. The DMA takes or drops the record
  in that cycle, so nothing behind it ever waits on the ring.
* A FIFO whose head is a waiting record takes part in its group's arbitration only while the DMA's registered
  queue count of that record's ring is at most ``16 - G - 2``. The output register and one record a group are
  the most the DMA can take ahead of it, so it finds at most 15 records queued. Other FIFOs always take part,
  and the DMA closes a ring whose queue is full.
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
