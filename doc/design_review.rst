Design review
=============

The plan was reviewed by reading, twice before and during the design work and once more when the reorder design
changed. Each row below is a fault that the reviewers showed with a concrete case, restated in the project's terms,
with the fix that the design carries and the test or run that covers it. Rows R1 to R14 come from the first review,
rows S1 to S6 from the second and rows T1 to T7 from the review of the reorder change. The review of the sequencer
redesign and the review of the sequencer structure have tables of their own below.

The sequencer has since been rebuilt on first-arrival verdicts and a store-and-forward packet index. In the
sequencer rows (R5 to R7, S2, S4, S5 and T1 to T6) the fix column therefore gives the rule of the rebuilt
sequencer that handles the case, and the test column names tests written for it. The test column names make
targets, top-level scenarios (``dv/tests/cases/``) and unit cases by name: the directed cases of
``test-sequencer`` (``dv/sequencer/tb_atk_sequencer.sv``) and the cases of ``test-seq_random``
(``dv/sequencer/gen_seq_random.py``).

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
     - First arrival wins. A message is received only when no line has received its number, and its later
       copies on every line get DUP. The stream leaves from the packet index, one whole packet at a time after
       its END, so two lines never stream parts of one range.
     - ``test-top-ab_zero_skew_vlan``; ``copy_behind`` and ``b_overtakes_a`` (A's messages every fourth cycle)
       of ``test-sequencer``; ``same_cycle_messages``, ``first_arrival_copies`` and ``b_overtakes_a_window0``
       of ``test-seq_random``; ``test-top-ro_b_overtakes_a`` (A's port at 10GbE, B's at 25GbE, window 0),
       ``test-top-ro_timeouts_zero_handover`` (B's one packet overtakes A at the boundary of A's two packets)
       and ``test-top-ro_takeover_truncated_owner`` (B in short messages passes a truncated A)
   * - R6
     - A held packet is released when the hole before it fills, then truncates. Expected has already jumped past
       its end, so the cut-off numbers are neither delivered nor lost.
     - high
     - A packet is streamed only after its END, from the higher of E and its first number to its last valid
       number. A truncated head therefore leaves E at its first missing number, a later copy continues from
       there, and a truncated END raises the heartbeat mark to the announced end.
     - ``truncated_head`` of ``test-sequencer`` (A cut after 3 of 6, B's later copy streams the rest);
       ``truncated_head_reveals`` and ``entry_earlier_than_truncation`` of ``test-seq_random``;
       ``test-top-ro_r6_truncated_head`` (held head filled below while it arrives, then cut after 30 of 53);
       ``test-top-ro_takeover_truncated_head`` (held head at E cut while B's copy has passed the cut)
   * - R7
     - A session change with two holes open declares only the first one lost.
     - high
     - The old session is flushed through the release step when its drain ends. Every hole gets a gap record
       if it had none and one lost record with the session reason.
     - ``session_change`` of ``test-sequencer`` (one hole, gap and session-reason lost record after the drain);
       ``s2_flush_heartbeat_hole`` of ``test-seq_random``; ``test-top-ro_session_two_holes`` (two holes with
       held packets on both sides), ``test-top-ro_flush_window_full`` (the old session's entries fill the
       window at the change), ``test-top-ro_session_arriving`` (an old-session held packet still arriving at
       the change) and ``test-top-ro_hole_age_flush``; the session change and the takeback of the
       feed-protocol model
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
     - ``s3_takeback_above_2_31``, ``s3_takeback_below_2_31`` and ``third_session_stale`` of
       ``test-seq_random``, ``test-top-session``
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
     - Every admitted packet that is not a duplicate enters one index of 80 entries a feed, shared by both
       sessions. The head and the lowest waiting entry are found by first number and start order, so the
       order in which held packets arrive does not matter.
     - ``test-top-ro_t3_window1`` (arrival 102, 101, 100) and ``window_full_below_held`` of
       ``test-seq_random`` (102, 101, then B's 100, with window 1)
   * - S5
     - A new session's first packet is lost on A. Setting expected to the first packet seen skips the
       numbers before it, and B's intact copy of them is dropped as a duplicate without any gap record.
     - high
     - Each feed has a START_SEQ register (reset 1). A new session opens a normal hole from it. The first packet's own number is used only for the first session after the feed is enabled.
     - ``test-top-session`` (the third session starts at 5 with START_SEQ 1, and 1 to 4 form a hole),
       ``session_change`` of ``test-sequencer`` (START_SEQ 500)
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
     - Nothing is freed at a start, and announced counts settle nothing. B's copy is an early copy: it takes an
       entry and no window slot, and its messages get DUP where A's copy received the number first. When A's
       copy truncates, B's later messages are the first copies of 236 to 258, so they get HELD and are joined
       at arrival. A's entry is streamed to its last valid number and B's from there. An entry is freed at its
       END only when it received nothing.
     - ``test-top-ro_t1_truncated_coverer`` (A's copy of 107-159 cut after 30 messages while B's copy, 100 ns
       behind, is held); ``test-top-ro_a_truncated_b_intact`` (A cut after 10, 25, 1 and 40 of 53 messages, B
       150 ns behind at the run); ``a_truncated_b_intact`` and ``truncated_head`` of ``test-sequencer``;
       ``a_truncated_b_intact`` of ``test-seq_random``
   * - T2
     - Heartbeat 153 at T0, P3 (206-258) held, P1 and P2 lost on both lines. The lost timeout reports 100-152
       and moves expected to the head, so 153-205 are neither delivered nor lost.
     - high
     - A hole runs from R + 1 to just below the lower of the lowest waiting entry and the heartbeat mark, and
       ages from the earlier of their reveal times. Its lost record ends there, E skips it, and what lies above
       is the next hole with the reveal time of the entries above it.
     - ``test-top-ro_t2_heartbeat_below_head`` and ``heartbeat_below_head`` of ``test-seq_random`` (both the
       row's case); ``mark_entry_tie`` of ``test-seq_random``; ``test-top-ro_heartbeat_idle`` (loss declared in
       idle time); ``test-top-ro_hole_age_falling`` (held packets in the opposite order of their packet
       times); ``test-top-ro_heartbeat_far`` (2^20 ahead, B fills the start of the hole);
       ``test-top-ro_heartbeat_2_30``, ``heartbeat_far`` of ``test-sequencer`` and ``heartbeat_2_30_ahead``
       of ``test-seq_random`` (2^30 ahead, one lost record)
   * - T3
     - Window 1, 102 held, 101 arrives. The hole 100-101 is declared lost, and 101 is then a duplicate of a lost
       number.
     - medium
     - An early packet that finds the window full below the lowest waiting entry declares only R + 1 up to its
       own first number minus one lost (reason window) and is at the run. One above an ended lowest entry
       declares up to that entry and takes its slot, and one above an arriving lowest entry is a reorder drop.
       In the row's case 100 is lost, 101 and then 102 are streamed, and a late 100 is a duplicate packet.
     - ``test-top-ro_t3_window1`` (99, then 102, 101, 100 and 103 on A); ``test-top-ro_t3_window64`` (64
       packets held in reverse order, then 101, 100 and 166); ``test-top-ro_window_full_above``;
       ``window_full_below_held``, ``window_full_above_ended`` and ``window_full_head_arriving`` of
       ``test-seq_random``; ``window_zero_loss`` of ``test-sequencer``
   * - T4
     - P3 (161-163) held, recovery sends 153-170 in one packet. It delivers 153-160 and stops at the head, and
       its rest would need a second run, so the stream goes out of order or drops it.
     - high
     - There is no delivery through held ranges. The recovery packet gets DUP on 161-163, which P3 received
       first, and is streamed from 153 to 170 at its END. P3 is then passed with count 0, and a held packet
       that reaches past the run is released from E. Every outcome carries one run.
     - ``test-top-ro_t4_straddle`` (the row's case, and B's early 177-190 across a held 180-182);
       ``test-top-ro_t4_two_held`` (B's 181-190 across a held 184-185 and into a held 188-195, which is
       released from 191); ``test-top-ro_recovery_four_held`` (recovery 11-90 across four held packets with a
       lost packet below each); ``test-top-ro_recovery_alternate_held`` (recovery 2-42 across 20 one-message
       packets held at every other number); ``recovery_across_singles`` of ``test-sequencer``;
       ``recovery_across_four_held`` and ``recovery_across_alternate_held`` of ``test-seq_random``
   * - T5
     - A's P6 and B's P5 are both early and uncovered, and their first messages arrive in the same cycle. One
       insert a cycle misses one of them, its cells leak and its numbers are joined and later declared lost.
     - high
     - Up to three starts enter the index in their start cycle, in line order, and each is decided against the
       state the lines before it left. A line starts at most one packet every three cycles.
     - ``three_starts`` of ``test-sequencer`` (PKT events of A, B and R in one cycle with one first number);
       ``three_starts_one_cycle`` and ``same_cycle_messages`` of ``test-seq_random``, whose random cases also
       fail without a start on three lines in one cycle; ``test-top-ro_t5_same_cycle`` and
       ``test-top-ro_three_starts`` (first messages of A's, B's and R's packets in one cycle, at least two and
       three times, from the ports' event logs; the ports admit one packet a cycle, so their PKT events are a
       cycle apart); the check after the drain of every top-level scenario that every buffer cell is free;
       the feed-protocol model, where any subset of the lines can start in one cycle
   * - T6
     - Entries of 91 to 113 bits give 190 to 230 Kbit of flops and a flop array over 4,096 bits a feed, and
       three compare ports a feed need over 10K comparators of 32 bits.
     - medium
     - The rebuilt sequencer has no compare of a message against the index. Each line keeps a cursor, so a
       verdict is two compares. The coverage list is searched only at packet starts, through a search port a
       line, and the 80 index entries are unsorted, with two registered scan-tree steps. The lowest held entry
       comes from order bits of every pair of entries, written at each insert by one compare an entry.
     - ``make synth-unit-atk_sequencer`` gave 47,057 registers and 69,619 um2 for the sequencer alone at the
       default effort, and misses 2.60 ns by 2,862.6 ps (synthesis notes, "Rebuilt sequencer"). The window
       unit adds two triangles of order bits, 3,160 bits each, which we read from its RTL and did not measure
       apart. The fault is therefore not fixed in area: a feed still needs more flops than the first
       held-index build.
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
the packet index, in place of announced-range coverage, line ownership and takeovers. One reviewer read the
change against the requirements and the whole plan. Its rows keep the ids S1 to S5 of that review and are not
the rows S1 to S6 of the second review above.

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
     - ``test-top-ro_s1_session_drain`` (A leads B by 1.5 us with packets of 3 and 53 messages, and A loses the
       old session's last packet, which B brings inside a 4 us drain; streams, records, counters and joins per
       port against the model); ``s1_session_drain`` of ``test-seq_random`` (B brings 14-15 of the old session
       after A has moved on, and B's old-session packet after the drain end is stale);
       ``drain_end_meets_old_start`` and ``drain_end_cuts_packet`` of ``test-seq_random`` (an old-session start
       in the cycle of the drain end is stale, and an old-session packet arriving then is cut);
       ``test-top-ro_drain_lagging_window_full`` and its large-build twin, ``test-top-ro_drain_lagging_below``,
       the ``drain_old_start_*`` cases of ``test-sequencer`` and ``test-seq_random``, and the random kinds
       ``exact_w1_session_lag`` and ``exact_w2_session_lag`` (B's old-session packets find the window full
       during the drain and follow the window-full rows)
   * - S2
     - E is 1000 with nothing indexed, 1000-1052 are lost on both lines, and heartbeat 1053 gives a gap record
       at the reorder timeout. A new session starts before the recovery timeout, E jumps to the start number and
       1000-1052 are never declared lost.
     - high
     - The flush declares everything from the old run end up to the old session's highest known number (the
       highest valid end of its entries, or its mark minus one) lost, one lost record with the session reason
       per hole after its gap record if it had none, and clears the mark.
     - ``test-top-ro_s2_flush_heartbeat`` (1000-1009 streamed, heartbeat 1053 at 1 us, gap record of
       1010-1052 at the 5 us reorder timeout, new session at 10 us, before the lost timeout);
       ``s2_flush_heartbeat_hole`` of ``test-seq_random`` (the row's numbers)
   * - S3
     - S1 runs at E of about 3.0e9, one stray packet of another session arrives, and S1 is taken back after the
       silence at E = 1. Every S1 packet is then a session fault and the feed goes dark.
     - high
     - E and the key base are saved when a session becomes the previous one and restored on a takeback. The
       numbers dropped as stale meanwhile form an ordinary hole.
     - ``test-top-ro_s3_takeback_above`` (S1 from 3,000,000,000) and ``test-top-ro_s3_takeback_below`` (S1
       from 1000): one stray packet at 4 us, S1 stale until the stray session has been silent for 3.5 us, then
       taken back, with streams and records against the model; ``s3_takeback_above_2_31`` and
       ``s3_takeback_below_2_31`` of ``test-seq_random`` (the stale number is one hole with a gap and a
       lost record, and the taken-back packet is held above it)
   * - S4
     - A feed is disabled with one packet half written and another half streamed. The writer pops cells of a
       returned reservation and the lane frees its packet again, so cells are allocated twice or leak, and a
       quick re-enable gets the old packet's messages without its start.
     - high
     - A disable abandons the feed's open packets. The sequencer sends a count 0 outcome for every entry and
       DROP for later messages, the parser releases no more of their messages, the writer frees the chain and
       the unused reservation at ``tlast``, and a lane finishes its packet and frees it once. Enable waits for
       a status bit that shows no abandoned packet left.
     - ``test-top-ro_s4_disable_mid_write`` (disable inside a 1,300-byte message while an earlier packet's
       stream is stalled at its sink, ENABLE and LINES writes refused while ABANDONING is set, enable after the
       poll reads it clear); ``test-top-ro_s4_disable_reenable`` (disable inside a 600-byte message while
       another packet streams, enable 2 us later); ``test-top-ro_feed_disable`` (disables with packets held and
       inside a streamed packet, with OUT_EN kept and cleared); ``s4_disable_enable`` of ``test-seq_random``
       (the sequencer's side). The buffer's bound checker and the cell check after the drain run in every
       scenario.
   * - S5
     - 300-byte packets with A leading by 300 ns. A's packet is released before B's starts, a history of
       recently passed packets holds only lagging B copies, and no skew sample is ever taken.
     - medium
     - A history of the last 16 packet starts on A and B per feed, written at every start. A lagging copy whose
       partner has left the history gives no sample and is counted in the feed's SKEW counter.
     - ``test-top-ro_s5_skew_leads`` (three feeds with A leading by 1, 4 and 20 packet times of 400 ns; skew
       histograms and SKEW counters against the model, no sample at 20); ``s5_skew_lead1``, ``s5_skew_lead4``,
       ``s5_skew_lead8`` and ``s5_skew_lead20`` of ``test-seq_random`` (24 one-message packets on A and B, the
       samples against the generator's own count of the starts between the copies)

We ran every test that the sequencer rows of both tables name, in the team simulator with seed 1, while the
rebuilt sequencer was still being fixed (Verification, section "Sequencer tests", gives the runs). Each
top-level scenario named in rows R5 to R7, S2, S4, S5 and T1 to T7 of the first table and S1 to S5 of this
one passed on the sequencer it ran on. ``ro_three_starts`` first failed only on its own stimulus check (no
cycle with three first messages) and passed once its first message was made long. Every unit case named
here passes in ``test-sequencer`` and ``test-seq_random``. T6 rests on the synthesis runs of the rebuilt sequencer.

Review of the sequencer structure
---------------------------------

The sequencer kept its rules and changed its structure: an event engine and a release step a feed over
registered summaries, at most one PKT, heartbeat or REFUSED event a cycle through the admission grant, R
moving by small steps, the entry fields in a slot table, reveal times fixed at insertion, and outcomes that
never overflow. One reviewer read the change against the requirements and the whole plan. The cases named
below with "(to be run)" were written with the change and had not yet run on the sequencer when the row was
added. The unit cases of ``test-seq_random`` are generated with their expected values from the sequencer
model, and the hand-worked model cases of ``test-model`` carry the same numbers.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - A window of 24 packets breaks the requirement of up to 64. Packet k is lost on A and B and k + 1 onward
       are held: the 25th early packet, at 11.3 us, declares k lost, and the recovery copy at 18 us, well
       inside 64 packets (30 us), is dropped as late.
     - high
     - ``WINDOW`` runs from 0 to 64 packets, the index has 80 entries and the coverage list 80 intervals shared
       by the two contexts. The area and register budget of a sequencer is restated for that size.
     - ``seq_v1_window64_recovery`` of ``test-seq_random`` (to be run: A's 3 to 66 held behind the lost 2, each
       with B's copy, and R's 2 at the 64th held packet releases all 64); ``disable_full_index`` and
       ``full_index_after_head_release`` (80 ended entries, a start at R + 1 is a reorder drop);
       ``seq_list_held_apart`` (to be run: 64 held one-number packets with a number between each pair, the
       most intervals apart that a window of 64 allows, then one recovery packet across all of them);
       ``test_v1_window64_full_with_copies``, ``test_v1_window64_full_without_recovery``,
       ``test_index80_full`` and ``test_list_intervals_apart`` of ``test-model``
   * - V2
     - Forwarding one result cannot cover two or three results in flight. A hole is filled and X1, X2 and X3
       become ready, and the release steps in cycles 0, 1 and 2 read a head summary that still shows X1, so X1
       is released twice and its cells freed twice. With a bubble after every step instead, three lines of
       minimum frames need 0.64 to 0.83 events a cycle and the queue never drains.
     - high
     - The event engine and the release step are apart and each takes one step a cycle. Every result in
       flight is forwarded into what the next event reads, and the release step masks the entries it has
       acted on until the summaries show them. The specification states the sustained rates and the queue
       depths.
     - ``seq_v2_fill_releases_three`` of ``test-seq_random`` (to be run: one fill makes three held entries
       ready, released in three consecutive cycles); ``seq_line_rate_three_lines`` (to be run: three lines of
       69-byte frames at line rate on one feed for 10,000 cycles, no queue overflow, every verdict on time);
       ``seq_three_lines_consecutive``, ``seq_three_lines_consecutive_window``, ``seq_start_three_ends``
       and ``seq_start_three_ends_same_cycle`` (to be run); the cycle-by-cycle model of the engine and
       release step in ``make model`` (to be run); ``test_v2_fill_releases_three``,
       ``test_start_and_three_ends`` and ``test_line_rate_three_lines`` of ``test-model`` (the END queue holds
       at most 5 and every verdict comes 5 cycles after its MSG)
   * - V3
     - A loss decided on a stale R declares a received number lost. R is 99 and the hole 100-101 is reported.
       Recovery W (100, count 2) gives 100 a first copy at the lost deadline D, the loss issued at D reads R 99
       and declares 100-101, and W's release then streams 100, so 100 is both streamed and lost.
     - high
     - The engine posts only the hole's upper end. The R stage applies the loss after the messages of its
       cycle, from R + 1 as it is then, below the lowest settled number above it, and empty when a fill has
       closed the hole. Its numbers are settled from that cycle on.
     - ``seq_v3_fill_m6`` to ``seq_v3_fill_p6`` and ``seq_v3_zero_fill_m6`` to ``seq_v3_zero_fill_p6`` of
       ``test-seq_random`` (to be run: a fill whose first message lands 6 cycles before to 6 cycles after the
       lost deadline, with the timeouts non-zero and zero, checked by the testbench's own rules, every number
       streamed or lost once); the every-number-once property of ``make formal-sequencer`` (to be run);
       ``test_v3_fill_at_loss`` of ``test-model`` (every offset from -6 to 6 against the model's cycles)
   * - V4
     - A session change with a gap open fills the index. The old session is stuck at a hole with 4 held
       entries, the drain time is 50 us and the new session comes at 2.13 M packets a second: after 76 new
       packets the index is full, and the other 30 or so that arrive in the drain are reorder drops, neither
       joined nor streamed.
     - high
     - The drain ends early, with a flush of the old session, when a start of the new session would leave
       fewer than 8 entries free (counted by increments).
     - ``seq_v4_drain_early_end`` of ``test-seq_random`` (to be run: 4 held old-session entries above a hole, a
       long drain and new-session starts every 11 cycles: no reorder drop, the old hole lost once with reason
       session); ``test_v4_drain_ends_early`` of ``test-model``
   * - V5
     - A reveal time taken from L ages a later hole from the wrong moment. 10-12 is held at 0 with 6-9 lost
       and 20 is held at 15 us: 13-19 takes reveal time 0 and is declared lost at once, dropping a
       retransmission at 30 us. A straggler 105-107 at 12 us below a heartbeat mark raised at 0 makes hole
       101-104 age from 12 us.
     - medium
     - An entry's reveal time is fixed at insertion: the start time of the earliest-started early entry above
       it, or its own start time. The mark keeps the time at which it first rose above R + 1, and the hole's
       reveal time is the earlier of L's and the mark's.
     - ``seq_v5_reveal_after_loss`` and ``seq_v5_straggler_below_mark`` of ``test-seq_random`` (to be run: both
       cases of the row, records and their cycles against the model); ``test_v5_reveal_after_loss`` and
       ``test_v5_straggler_below_mark`` of ``test-model``; a top-level scenario of the first case
       (``test-top-ro_v5_reveal_after_loss``, to be written and run); for a reveal kept from an entry that
       was freed and taken again by a later session's packet with the same key, ``session_reuse_entry``,
       ``session_reuse_entry_timeout`` and ``session_reuse_entry_third`` of ``test-sequencer`` and
       ``test-seq_random``, the random kinds ``exact_w1_session_reuse`` and ``exact_w2_session_reuse``, the
       cases of ``test-seq_holes`` with L's entry written again and with row writes during the unit's reads,
       the holes checker's ``a_reveal_current``, ``a_named_current`` and ``a_fetch_current``, and
       ``test-top-ro_session_entry_reuse`` with its ``_large``, ``_third``, ``_timeout`` and
       ``_window_full`` twins

Reorder scenarios outside the review rows
-----------------------------------------

The reorder change also asked for top-level scenarios of the mission's corner cases and of the window,
quota and timeout settings, and the rebuild added scenarios for its own rules. Those that no row above names
are listed here.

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
     - Admission quota full with held packets: the refusal declares the hole below the lowest held packet lost
   * - ``test-top-ro_timeouts_zero``
     - Both timeouts zero with a window of 8: every hole is declared at once
   * - ``test-top-ro_held_copies_w1``, ``test-top-ro_held_copies_w2``
     - A and B copies of held packets at windows 1 and 2: a copy takes no window slot of its own
   * - ``test-top-ro_loss_at_arrival``
     - A heartbeat reveals a hole, and the packet above it starts 0.5 us before the lost timeout: the loss
       takes only the numbers below it
   * - ``test-top-ro_session_past_2_32``
     - A session that crosses 2^32 with held packets on both sides of it
   * - ``test-top-ro_session_long``
     - A session that runs more than 2^32 numbers past its first number, with held packets on both sides
       of that point
   * - ``test-top-ro_m2_carried``
     - A live copy that runs past a held packet still arriving at E, over numbers that another held packet
       received
   * - ``test-top-ro_reorder_drop_partway``
     - Window of two with B's copy in short messages running ahead of A's held packet, then packets whose
       first numbers other held packets received
   * - ``test-top-ro_random_1`` to ``test-top-ro_random_3``
     - Random feed protocol on three fixed seeds: A, B and recovery with independent losses, reordering
       inside the window, truncations, heartbeats and a session change, with every stream, record, counter
       and histogram compared with the model
   * - ``test-top-ro_random_4`` to ``test-top-ro_random_6``
     - The same on three more seeds with B's copies 1.0 to 1.4 us behind A's
   * - ``test-top-ro_random_7``
     - The same with a window of 3, where packets find the window full
