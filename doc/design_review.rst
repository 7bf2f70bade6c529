Design review
=============

The plan was reviewed by reading, twice before and during the design work and once more when the reorder design
changed. Each row below is a fault that the
reviewers showed with a concrete case, restated in the project's terms, with the fix that the design carries and
the test or run that covers it. Rows R1 to R14 come from the first review, rows S1 to S6 from the second and rows T1 to T7 from the review of
the reorder change. The review of the sequencer redesign has a table of its own below. The test column names make targets and top-level scenarios (``dv/tests/cases/``). Where a
test is planned and not yet written, the column says so.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - ``clk`` or ``TICK`` slightly fast. A block time that only moves forward drifts ahead of the port
       timestamps, so holes are declared lost early and entries age before their second copy arrives.
     - high
     - ``atk_timebase`` loads ``now`` from every newer frame start (the anchor) and adds ``TICK`` only between
       anchors.
     - ``test-top-tick_fast`` (TICK 1% fast, every copy still matches), timebase case of ``test-ingress``
   * - R2
     - The first frame start after reset is just below 2^64. A signed maximum against ``now = 0`` keeps the old
       value for hours.
     - high
     - The first frame start after reset loads ``now`` unconditionally. A frame start far behind the anchor is
       a counted time step.
     - ``test-top-wrap`` (first frame start 2 us below 2^64 right after reset), timebase case of ``test-ingress`` (wrap and time steps up to 2^63)
   * - R3
     - The timebase loop (64-bit add, 64-bit compare, eight-port maximum) does not close at 2.60 ns.
     - medium
     - Selection and compares run in a pipeline ahead of the loop. The loop is an add in 32-bit halves with a
       registered carry.
     - synthesis estimate of ``atk_timebase`` at the slow corner before placement meets 2.60 ns (run by hand, see the synthesis notes); no layout yet
   * - R4
     - Checking the header against the frame length waits for ``tlast`` and costs about 170 cycles on a
       1,442-byte frame, far past the 32-cycle budget.
     - high
     - Header checks use header fields only. An early ``tlast`` truncates the packet and released messages
       stand. Bytes past the IP length are padding.
     - ``test-throughput`` (every live match within 32 cycles, maximum 27), truncated and padded frames in ``test-ingress`` and ``headers``
   * - R5
     - A with one VLAN tag and B untagged at zero skew. Message ends alternate between the lines and both
       copies deliver parts of one packet, so the output stream repeats some numbers and omits others.
     - high
     - The first line to deliver from a packet owns its range until the packet ends or is truncated. Other
       lines' copies in that range are duplicates.
     - ``test-top-ab_zero_skew_vlan``, zero-skew interleave case of ``test-sequencer``, ``test-top-ro_timeouts_zero_handover``
       (ownership handed over inside B's packet with both timeouts zero, passes) and
       ``test-top-ro_takeover_truncated_owner`` (a copy ahead of a truncated owner takes over, known failure)
   * - R6
     - A held packet is released when the hole before it fills, then truncates. Expected has already jumped past
       its end, so the cut-off numbers are neither delivered nor lost.
     - high
     - A held head is released only when complete, expected advances by valid messages, and a truncated head
       leaves a new hole.
     - truncation case of ``test-sequencer`` with holes declared at once; held form in ``test-top-ro_r6_truncated_head``;
       takeover by a copy that has passed the cut in ``test-top-ro_takeover_truncated_head`` (known failure)
   * - R7
     - A session change with two holes open declares only the first one lost.
     - high
     - The old session is flushed through the release step. Every hole gets a gap record if it had none and
       one lost record with the session-change reason.
     - session change with packets in flight in ``test-sequencer`` and ``test-top-session``, with holes declared at once; held form in ``test-top-ro_session_two_holes`` (passes) and the session-flush case of ``test-sequencer`` (two holes and two held packets, new-session packet held behind them), and the session change in the feed-protocol model; a held packet still arriving at the change in
       ``test-top-ro_session_arriving`` and a window full of old-session entries at the change in
       ``test-top-ro_flush_window_full`` (the first a known failure, the second passes)
   * - R8
     - A consumer holds ``m_axis_tready`` low for milliseconds. Its feed's packets fill the buffer, and the
       buffer quota then refuses them.
     - medium
     - Held messages are joined at their arrival, so nothing is read back for the join and no copy waits behind
       the stream. The output backlog has its own quota, which drops the oldest unstreamed packets with a gap
       marker and never refuses admission.
     - ``test-top-stalled_feed`` (one consumer held 20,000 cycles, other feeds start every packet within 42 cycles, joins equal the model) and the stalled-feed phase of ``test-buffer``
   * - R9
     - The ring-full check reads a producer index that lags the records in flight, so unread slots are
       overwritten.
     - high
     - A reserve index advances on acceptance. The ring is full when ``reserve - consumer == size``. A restart
       sets it back to the producer index.
     - full-ring case of ``test-records`` (slow responses, no overwrite, drops counted exactly), ``test-top-ring_full`` (slow handshakes and responses, slots freed between two bursts), ``test-top-ring_wrap`` (six passes of a 16-record ring while the host consumes)
   * - R10
     - A histogram read adds the two lanes' minimum and maximum.
     - medium
     - Counts, bins and sums add. The minimum and maximum are taken over the copies whose count is not zero.
     - two-lane case of ``test-stats``, ``test-top-hist_two_lanes`` (minimum and maximum from different lanes, one lane empty)
   * - R11
     - In a domain of three or more members the reported delays depend on the order in which copies reach the
       bank.
     - medium
     - When an arriving copy is earlier than the entry's first time, it becomes first and its match record
       carries the shift, so the host can rebase earlier records. Per-slot offsets were rejected because they
       nearly double the row.
     - three-member case of ``test-bank`` (leading copy last, delay and shift 12); ``test-top-three_feed`` covers ordinary arrival order only
   * - R12
     - One 4-way bucket per key loses about a fifth of the first copies at the rated load.
     - high
     - Two tables a bank with one candidate bucket each, eight ways compared, insertion into the less loaded
       bucket, eviction of the older of the two oldest ways.
     - occupancy case of ``test-bank`` (74% of one large-build bank, eviction rate printed), ``test-throughput``
   * - R13
     - A 64-bit sum plus its multiplexer does not close in one cycle when one histogram takes a sample every
       cycle.
     - medium
     - Sums are kept as 32-bit limbs with a registered carry, flushed before a read or a snapshot.
     - back-to-back case of ``test-stats``, ``test-top-hist_back_to_back`` (one histogram updated every cycle in lane 0, sum past 2^32); synthesis estimate of ``atk_delay_stats`` meets 2.60 ns before placement (run by hand)
   * - R14
     - Statistics lanes sized on the average rate overflow at the peak of four samples a cycle into one lane.
     - medium
     - A 4-entry FIFO per bank. A full FIFO holds its bank back for a cycle, counted, and never drops a sample.
     - four-into-one-lane case of ``test-stats``, ``test-throughput`` (histogram totals equal the model), ``test-top-hist_peak_lane`` (banks 0, 2, 4 and 6 matching together, every histogram word equals the model)
   * - S1
     - Every port receives back-to-back packets of one 24-byte message (13.8 cycles a frame). A writer that
       always starts a cell in the same buffer bank reaches it once in 16 cycles, and the queue manager needs
       more than one list operation a cycle.
     - high
     - Each stripe starts in the buffer bank the writer owns next, and the rotation is kept in the cell link entry. Readers take a window of four stripes a rotation. The queue manager appends through the RAMs' write ports and removes through their read ports, one of each a cycle.
     - minimum-packet phases of ``test-buffer`` and ``test-buffer_large`` (92-byte frames on every port, no stall), 92-byte line-rate case of ``test-ingress``
   * - S2
     - After a session change, one late packet of the old session on the lagging line starts a third "new"
       session, and every packet of the live session is then dropped as stale.
     - high
     - A packet of the previous session takes that session back as a normal session change once the current session has been silent on every line for the feed's SILENCE_TO. Until then it is stale.
     - previous-session case of ``test-sequencer``, ``test-top-session``
   * - S3
     - At 74% occupancy with two-choice placement a few percent of inserts find both buckets full and evict an
       entry that is still inside its window.
     - high
     - A stash of 2 x NUM_WAYS entries, each with its alternate bucket, is searched by every lookup and by the sweeper. Idle bank cycles move stashed entries to their other bucket. An entry is evicted only when the stash is full.
     - occupancy case of ``test-bank``, which fails on any eviction at 74% occupancy
   * - S4
     - Line A delivers packets 102, 101, 100 in that order. With per-line arrival lists, 101 is below the line's
       last held packet and is dropped, although it arrived intact.
     - medium
     - Held packets of a feed sit in one index of up to 64 entries ordered by session and first number, so an early packet is inserted at its place.
     - ``test-top-ro_t3_window1`` (arrival 102, 101, 100) and the same arrival with window 1 in ``test-sequencer``
   * - S5
     - A new session's first packet is lost on A. Setting expected to the first packet seen skips the
       numbers before it, and B's intact copy of them is dropped as a duplicate without any gap record.
     - high
     - Each feed has a START_SEQ register (reset 1). A new session opens a normal hole from it. The first packet's own number is used only for the first session after the feed is enabled.
     - new-session case of ``test-sequencer``, ``test-top-session``
   * - S6
     - ``rst`` is asserted in the middle of a DMA write burst while the host interconnect is not reset. The
       next burst's beats complete the old one and land at old addresses.
     - high
     - The DMA's AXI write stage runs on ``axi_rst``, the interconnect's reset. When ``rst`` alone is asserted, it finishes every issued burst with write strobes low and absorbs the responses before a new burst starts.
       When ``axi_rst`` alone is asserted, the core fails every burst the stage held as for SLVERR and counts
       their records as dropped.
     - reset-in-burst and ``axi_rst`` alone cases of ``test-records``,
       ``test-top-reset_core_alone`` (``rst`` alone inside a burst with frames on every port),
       ``test-top-reset_axi_alone`` (``axi_rst`` alone inside a burst under traffic)
   * - T1
     - A loses P2. A's P3 (206-258) is held and still arriving when B's copy of P3 arrives, is judged wholly
       covered and freed. A's P3 then truncates after 235, so 236-258 are lost or delivered with no payload
       behind them.
     - high
     - A covered copy keeps its cells and its index entry until both it and its coverer have ended. When the
       coverer truncates, the copy's covered number drops to the coverer's last valid message, and its later
       messages are held and joined. An entry is freed only when expected has passed it.
     - ``test-top-ro_t1_truncated_coverer`` (every number delivered once, streams, records and counters equal to
       the model) and the truncated-coverer case of ``test-sequencer``; covered-copy truncation in the
       feed-protocol model
   * - T2
     - Heartbeat 153 at T0, P3 (206-258) held, P1 and P2 lost on both lines. The lost timeout reports 100-152
       and moves expected to the head, so 153-205 are neither delivered nor lost.
     - high
     - The hole ends below the lower of the head and the heartbeat mark. The lost timeout moves expected to the
       hole's end plus one, and what lies above is the next hole with the age of the entries above it.
     - ``test-top-ro_t2_heartbeat_below_head`` (both timeouts non-zero) and ``test-top-ro_heartbeat_idle``
       (nothing held, loss declared during idle time, passes); hole age when held packets arrive in the
       opposite order of their packet times in ``test-top-ro_hole_age_falling`` (known failure), during a
       session flush in ``test-top-ro_hole_age_flush`` (passes), and a heartbeat hole of 2^20 numbers in
       ``test-top-ro_heartbeat_far`` (known failure)
   * - T3
     - Window 1, 102 held, 101 arrives. The hole 100-101 is declared lost, and 101 is then a duplicate of a lost
       number.
     - medium
     - A packet below the head that finds the window full declares only the holes below it lost (reason
       window) and delivers at expected. A packet above the head forces the holes below the head lost, the
       head is released and the packet takes its slot.
     - ``test-top-ro_t3_window1`` (arrival 102, 101, 100), ``test-top-ro_t3_window64`` (64 held) and
       ``test-top-ro_window_full_above``; reorder-drop records of copies dropped part-way in
       ``test-top-ro_reorder_drop_partway`` (passes)
   * - T4
     - P3 (161-163) held, recovery sends 153-170 in one packet. It delivers 153-160 and stops at the head, and
       its rest would need a second run, so the stream goes out of order or drops it.
     - high
     - A packet delivering at expected delivers through the held ranges above it. The messages a held packet
       claims get DUP and are not joined again, and a held packet that expected passes is freed or released from
       the first number it still adds. Every outcome carries one run.
     - ``test-top-ro_t4_straddle`` (recovery packet spanning a held packet, and an early packet spanning one)
       and the two owner-through-a-held-range cases of ``test-sequencer``, where the run passes through the
       head's range only (README known issues); recovery span over a held packet in the feed-protocol model;
       one run through two held packets in ``test-top-ro_t4_two_held`` (known failure)
   * - T5
     - A's P6 and B's P5 are both early and uncovered, and their first messages arrive in the same cycle. One
       insert a cycle misses one of them, its cells leak and its numbers are joined and later declared lost.
     - high
     - A three-entry insert stage in line order, searched by the coverage compare and counted in the window,
       drains one entry a cycle. A line starts at most one packet every three cycles, so the stage never
       overflows. Every line that starts a packet asks the coverage compare in the same cycle.
     - same-cycle early packets on A, B and recovery in ``test-sequencer``, with copies on the three lines
       that only the index covers, and in ``test-top-ro_t5_same_cycle`` (first messages of three early packets
       in one cycle, twice, seen on the ports' event buses); three queries a cycle in ``test-seq_index``; the
       check after the drain of every top-level scenario that every buffer cell is free; planned: same-cycle
       starts in the feed-protocol model, whose insert stage never holds three entries
   * - T6
     - Entries of 91 to 113 bits give 190 to 230 Kbit of flops and a flop array over 4,096 bits a feed, and
       three compare ports a feed need over 10K comparators of 32 bits.
     - medium
     - Only the keys (under 64 bits an entry) sit in the sorted array, the rest in a per-feed slot table, and
       no flop array passes 4,096 bits. Each line has its own compare port over the 64 entries and the stage,
       two cycles deep.
     - synthesis of the index alone and of the sequencer at the large build (synthesis notes, "Held index"):
       the index meets alone, has 8,284 registers and its largest flop array is 2,560 bits; the sequencer met
       with 54.0 ps under the estimate and misses by 768.1 ps since the release step's look-ahead (README
       known issues). It triples the sequencer's area, about 415,000 um2 over 32 feeds, and the
       whole large build has not been run with it
   * - T7
     - A 1,000-byte message at 10GbE reaches the bank about 880 ns after its time, so a copy at a delay equal to
       the window finds its entry already aged.
     - medium
     - The specification states the minimum aging guard: the longest message's wire time at the slowest port,
       plus the 32-cycle latency, plus the lag of ``now`` (2,286 units in the large build and 5,053 in the small
       build for 1,452-byte messages).
     - ``test-top-ro_aging_boundary_long`` (small build, 1,452-byte messages at 10GbE, copies at the window and
       the guard at its minimum of 5,053 units: every copy matches)

Review of the sequencer redesign
--------------------------------

The sequencer was redesigned to give verdicts by first arrival and to store and forward every packet through
the sorted index, in place of announced-range coverage, line ownership and takeovers. One reviewer read the
change against the requirements and the whole plan. Its rows keep the ids S1 to S5 of that review and are not
the rows S1 to S6 of the second review above. None of the tests below is written yet. The names are fixed here
so that the testbenches can take them.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A leads B by 300 ns, and A's first packet of a new session starts while B's copy of the old session's last
       packet is still arriving. With one E for both sessions, about 33 new-session messages on A fall below
       the old E and count as duplicates, and B's later copies are joined instead, 1,200 units late. With short
       packets, B's copy of a packet that A lost arrives after the flush and is dropped as stale, neither
       streamed nor lost.
     - high
     - Each feed keeps two session contexts from the session-change packet on. The old one stays open for the
       feed's DRAIN_TO, and its packets are sequenced and joined. The flush runs when the drain ends, and the
       new session's packets are released after it.
     - planned, not yet written: ``test-top-ro_s1_drain_skew`` (A leading B by more than one packet time,
       long and short packets, A losing the old session's last packet; every number streamed or lost once,
       joins from the leading copy, equal to the model) and the drain case of ``test-sequencer``
   * - S2
     - E is 1000 with nothing indexed, 1000-1052 are lost on both lines, and heartbeat 1053 gives a gap record
       at the reorder timeout. A new session starts before the recovery timeout, E jumps to the start number and
       1000-1052 are never declared lost.
     - high
     - The flush declares everything from the old run end up to the old session's highest known number (the
       highest valid end of its entries, or its mark minus one) lost, one lost record with the session reason
       per hole after its gap record if it had none, and clears the mark.
     - planned, not yet written: ``test-top-ro_s2_flush_heartbeat_hole`` (the heartbeat-before-idle case
       followed by a session change before the recovery timeout) and the lost-record property of the
       sequencer proof across a session change
   * - S3
     - S1 runs at E of about 3.0e9, one stray packet of another session arrives, and S1 is taken back after the
       silence at E = 1. Every S1 packet is then a session fault and the feed goes dark.
     - high
     - E and the key base are saved when a session becomes the previous one and restored on a takeback. The
       numbers dropped as stale meanwhile form an ordinary hole.
     - planned, not yet written: ``test-top-ro_s3_takeback_high`` (E above 2^31) and
       ``test-top-ro_s3_takeback_low`` (E below 2^31); no range streamed twice or lost wrongly
   * - S4
     - A feed is disabled with one packet half written and another half streamed. The writer pops cells of a
       returned reservation and the lane frees its packet again, so cells are allocated twice or leak, and a
       quick re-enable gets the old packet's messages without its start.
     - high
     - A disable abandons the feed's open packets. The sequencer sends a count 0 outcome for every entry and
       DROP for later messages, the parser releases no more of their messages, the writer frees the chain and
       the unused reservation at ``tlast``, and a lane finishes its packet and frees it once. Enable waits for
       a status bit that shows no abandoned packet left.
     - planned, not yet written: ``test-top-ro_s4_disable_mid_write`` and
       ``test-top-ro_s4_disable_mid_stream`` (re-enable as soon as the bit allows, with the buffer's
       no-double-allocation and no-leak checks bound at the top level)
   * - S5
     - 300-byte packets with A leading by 300 ns. A's packet is released before B's starts, a history of
       recently passed packets holds only lagging B copies, and no skew sample is ever taken.
     - medium
     - A history of the last 16 packet starts on A and B per feed, written at every start. A lagging copy whose
       partner has left the history gives no sample and is counted in the feed's SKEW counter.
     - planned, not yet written: ``test-top-ro_s5_skew_history`` (skew histogram of a feed with A leading by 1,
       4 and 20 packet times, against the model; no sample and a counted lookup at 20)

Reorder scenarios outside the review rows
-----------------------------------------

The reorder change also asked for top-level scenarios of the mission's corner cases and of the window,
quota and timeout settings. Those that no row above names are listed here. ``ro_m2_carried``
and ``ro_session_long`` fail (see "Verification", section "Reorder tests") and the others pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - scenario
     - case
   * - ``test-top-ro_recovery_after_b``
     - A gap filled by the recovery line after the B line has delivered it, in rounds before and after the
       gap record
   * - ``test-top-ro_recovery_before_b``
     - The same gap filled by the recovery line before B's copy arrives
   * - ``test-top-ro_quota_held``
     - Admission quota full with held packets: the refusal declares the hole below the head lost
   * - ``test-top-ro_timeouts_zero``
     - Both timeouts zero with a window of 8: nothing is held and every hole is declared at once
   * - ``test-top-ro_feed_disable``
     - Feed disabled under traffic, once with packets held and once inside a packet it is delivering, and
       enabled again
   * - ``test-top-ro_random_1`` to ``test-top-ro_random_3``
     - Random feed protocol on three fixed seeds: A, B and recovery with independent losses, reordering
       inside the window, truncations, heartbeats and a session change, with every stream, record, counter
       and histogram compared with the model
   * - ``test-top-ro_random_4`` to ``test-top-ro_random_6``
     - The same on three more seeds with B's copies 1.0 to 1.4 us behind A's
   * - ``test-top-ro_random_7``
     - The same with a window of 3, where packets find the window full
   * - ``test-top-ro_session_long``
     - A session that runs more than 2^32 numbers past its first number, with held packets on both sides
       of that point
   * - ``test-top-ro_m2_carried``
     - A live copy that runs past a held head still arriving at E, over numbers that another held packet
       carries (protocol model case M2)
