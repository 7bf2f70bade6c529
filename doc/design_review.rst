Design review
=============

The plan was reviewed twice by reading, before and during the design work. Each row below is a fault that the
reviewers showed with a concrete case, restated in the project's terms, with the fix that the design carries and
the test or run that covers it. Rows R1 to R14 come from the first review, rows S1 to S6 from the second. The
test column names make targets and top-level scenarios (``dv/tests/cases/``). Where no test exists yet, the
column says so.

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
     - ``test-top-ab_zero_skew_vlan``, zero-skew interleave case of ``test-sequencer``
   * - R6
     - A held packet is released when the hole before it fills, then truncates. Expected has already jumped past
       its end, so the cut-off numbers are neither delivered nor lost.
     - high
     - A held head is released only when complete, expected advances by valid messages, and a truncated head
       leaves a new hole.
     - truncation case of ``test-sequencer`` with holes declared at once; held form in ``test-top-ro_r6_truncated_head`` and ``test-top-ro_t1_truncated_coverer`` (known failures until the held index is built)
   * - R7
     - A session change with two holes open declares only the first one lost.
     - high
     - The old session is flushed through the release step. Every hole gets a gap record if it had none and
       one lost record with the session-change reason.
     - session change with packets in flight in ``test-sequencer`` and ``test-top-session``, with holes declared at once; held form in ``test-top-ro_session_two_holes`` (known failure until the held index is built)
   * - R8
     - A consumer holds ``m_axis_tready`` low for milliseconds. Replay waits behind the stream, copies age out,
       and the buffer quota then refuses the feed's packets.
     - medium
     - Replay gets its own read pass ahead of streaming. The output backlog has its own quota, which drops the
       oldest unstreamed packets with a gap marker and never refuses admission.
     - output side: ``test-top-stalled_feed`` (one consumer held 20,000 cycles, other feeds start every packet within 42 cycles, joins equal the model) and the stalled-feed phase of ``test-buffer``; the replay side is not built and has no test
   * - R9
     - The ring-full check reads a producer index that lags the records in flight, so unread slots are
       overwritten.
     - high
     - A reserve index advances on acceptance. The ring is full when ``reserve - consumer == size``. A restart
       sets it back to the producer index.
     - full-ring case of ``test-records`` (slow responses, no overwrite, drops counted exactly), ``test-top-ring_full``
   * - R10
     - A histogram read adds the two lanes' minimum and maximum.
     - medium
     - Counts, bins and sums add. The minimum and maximum are taken over the copies whose count is not zero.
     - two-lane case of ``test-stats``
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
     - back-to-back case of ``test-stats``; synthesis estimate of ``atk_delay_stats`` meets 2.60 ns before placement (run by hand)
   * - R14
     - Statistics lanes sized on the average rate overflow at the peak of four samples a cycle into one lane.
     - medium
     - A 4-entry FIFO per bank. A full FIFO holds its bank back for a cycle, counted, and never drops a sample.
     - four-into-one-lane case of ``test-stats``, ``test-throughput`` (histogram totals equal the model)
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
     - Rule in the specification: held packets of a feed sit in one 64-entry index ordered by first sequence number, so an early packet is inserted at its place. Not built, because the reorder window is not built.
     - ``test-top-ro_t3_window1`` and ``test-top-ro_t3_window64`` (known failures until the held index is built)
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
     - reset-in-burst case of ``test-records`` (host memory kept running across the reset)
