Verification
============

Every unit that holds protocol state has a testbench of its own with a reference model written into the
testbench, and the whole block is checked against a Python transaction-level model written from the
specification. All testbenches run in the team simulator and in Verilator, from fixed seeds, with the bound
checkers of ``dv/checkers/`` active. ``make test`` runs them (see the README for the list of make targets).

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - target
     - unit
     - what the testbench model checks
   * - ``test-lib``
     - RAM wrappers, FIFO, skid buffer, arbiter
     - data against queue models under random valid and ready, the macro mapping against the behavioural RAM
   * - ``test-ingress``
     - port ingress and timebase, both builds
     - events, payload beats, admission requests and join operations against a frame builder with a bit-serial
       CRC, every drop class, VLAN and IP options, truncation, line rate at 9-byte messages and 92-byte frames,
       the timebase against a cycle model (tick 1% fast, first frame start just below 2^64, time steps)
   * - ``test-sequencer``
     - sequencer
     - every verdict, outcome, record, skew sample and counter against a rule model; at-most-once delivery,
       increasing order and exact loss accounting; each Murphi counterexample as a directed case
   * - ``test-seq_random``
     - sequencer
     - directed cases worked by hand for every rule, meeting request and review row S1 to S5, and generated
       A, B and recovery traffic at windows of 1, 2, 8 and 64 with both timeouts set, both zero, or no
       window, on fixed seeds, with same-cycle races. A scoreboard from the ports checks every case, and the
       model's verdicts, outcomes, records, skew samples and counters are compared in the exact and directed
       cases (see "Sequencer tests")
   * - ``test-xbar``
     - join crossbar
     - per-bank order, no drop or duplicate under backpressure, the wait bound
   * - ``test-bank``
     - join bank
     - every result against a one-operation-at-a-time model under back-to-back traffic on few buckets, window
       edge, time wrap, eviction (including the choice of table 1), eviction and relocation with rows and
       stash kept full, the bucket of every sweep from the model, sweeper aging, a sweep in every idle cycle
       of an empty bank with and without the guaranteed slot, reset in mid-traffic, the three-member shift,
       occupancy at 74%
   * - ``test-join``
     - join crossbar into two join banks
     - records and samples against a one-operation-at-a-time model fed at the crossbar's admission in port
       order: two and four copies of one key in one cycle, copies exactly one window apart and one past it,
       random traffic from four ports
   * - ``test-buffer``, ``test-buffer_large``
     - packet buffer and output lanes
     - streams against a model under random sizes, reader stalls, quota drops, drain to empty, reset in
       mid-traffic, minimum packets on every port, a stalled consumer, a feed disabled with packets cut off
       while they are written and one packet streaming, the testbench's own model of cell ownership, every
       feed's cell count, its peak across snapshot pulses and the free cells in every cycle against the
       testbench's own count
   * - ``test-records``
     - record writer and ring DMA
     - host memory against a model: ring wrap, ring full with slow responses, filters, error and restart,
       reset during a burst with the memory running, ``axi_rst`` alone during a burst and a restart
   * - ``test-stats``
     - delay statistics
     - histograms against a model: both lanes, back-to-back samples, four samples a cycle into one lane, skews,
       snapshot under traffic, ``swap_ready`` through the scrub, snapshots asked for during a scrub or a read
   * - ``test-csr``
     - CSR
     - every register against a model of the register map, refused writes (an enable or LINES while a feed
       shows ABANDONING), STATUS read right behind a disable, counter saturation and snapshot, snapshots held
       and joined while the statistics unit is not ready, access in the first cycle after reset, the
       occupancy registers' read delay

Sequencer tests
---------------

The sequencer is checked against the rules of "Line arbiter and sequencer" in the interface specification:
first arrival wins, packets are stored and streamed through the index after their END, and holes are
declared lost from the run end R. Five places check it besides the proof and the Murphi models.

* ``test-model`` runs ``dv/model/test_atk_seq_model.py``: 58 cases of the sequencer model, each worked by hand
  from the specification, at the model's own ports (events by cycle, ``now`` of 10 units a cycle). There is
  a case for every rule (verdicts, duplicate packets, early packets and copies, keys and heads, release and
  pass, window full in each of its rows, quota, holes and both timeouts, heartbeats and the mark,
  truncation raising the mark, sessions with drain, flush and takeback, disable, skew history) and for the
  meeting requests the specification lists.
* ``test-sequencer`` runs the directed cases of ``dv/sequencer/tb_atk_sequencer.sv``, each with its
  verdicts, outcomes and records worked by hand.
* ``test-seq_random`` drives the sequencer's ports from case files written by
  ``dv/sequencer/gen_seq_random.py`` and checks the verdicts, outcomes, records, skew samples and counter
  pulses. Every case runs alone with ``make test-seq_random SEQ_RANDOM_ONLY=name``.
* The top-level reorder scenarios compare streams, records, counters and histograms with the top-level
  model, whose sequencer part is the same model.
* The bound checker of the sequencer and the proof are in the RTL's own plan (below).

Testbench checks
~~~~~~~~~~~~~~~~

The testbench keeps its own scoreboard from the ports, which holds for any case:

- a verdict exactly ``ATK_SEQ_LAT`` cycles after its MSG, and every MSG gets one;
- each number received (DELIVER or HELD) at most once in a session, on any line;
- every admitted packet gets exactly one outcome, after its END unless a session change or a disable came
  in between;
- runs of the outcomes in strictly increasing order, inside the packet's valid messages, with no DROP inside
  a run;
- a packet with HELD verdicts has ``ATK_PO_HELD`` set and one with DELIVER verdicts has it clear, and the HELD
  counter is at least the number of packets with HELD verdicts;
- gap records never overlap, every lost record follows a gap record of its first number, names a reason that
  the case allows and meets no run or other lost record;
- for each number range the case accounts for, every number streamed or inside exactly one lost record, and
  every streamed number received by some line;
- the DELIVERED, DUPLICATE, GAPS, LOST and REORDER counters equal the verdicts and records, and SKEW is at
  least the number of samples;
- after a disable, ``passing`` set from the cycle after ``cfg_feed`` shows ENABLE clear until the outcome of
  every packet that had ended without one by then is taken, and clear in the next cycle when no packet was
  arriving at the disable. With ``m_po_ready`` high, N such outcomes are taken within 8 N cycles of the
  cycle after that first cycle.

For the exact and directed cases the model's results are compared as well: every verdict, every outcome
(first index, count, held, gap and TRUNC flags) with the outcomes of a count above 0 in stream order, the
records of each ring and the skew samples as sets, and the counter totals. In the directed cases a gap or
lost record of a timeout must also leave within 24 cycles of the cycle in which the model makes it. An
outcome that the model sends before its packet's END (a cut or a disable) is allowed to come early only
there.

The directed testbench of ``test-sequencer`` has no scoreboard of its own and checks each case against its
worked values. It keeps the cycle of every outcome and record, so a case can also check that:

- a record names the line and packet time of the item that revealed its hole (``expect_record_source``);
- a timer record is taken from the cycle it falls due, counted from the revealing start, to 25 cycles
  later, which is the 24 cycles of Holes and timeouts and one for the monitor (``expect_record_due``);
- no outcome of a packet is taken before its END's port cycle plus 6, the earliest decision of that END
  (``expect_outcome_after_end``);
- a count-0 outcome has ``ATK_PO_HELD`` as worked, which ``expect_outcome`` does not compare at count 0
  (``expect_outcome_held``);
- the SESSIONS and STALE counter pulses equal the worked counts (``expect_session_counts``).

Directed cases
~~~~~~~~~~~~~~

Each directed case gives its events by cycle and its expected verdicts, outcomes, records and counters,
worked by hand from the specification. The generator runs the model over the case and stops when the
model differs from the worked values, so these are also checks of the model. It also stops when a start,
heartbeat or REFUSED event lies within 24 cycles after a due gap or lost record, because the design may send
such a record up to 24 cycles late, unless the case states that its starts give the same results
whenever the record leaves.

.. list-table::
   :header-rows: 1

   * - case
     - what it checks
   * - ``same_cycle_messages``, ``first_arrival_copies``
     - messages of one number on A, B and R in one cycle after starts in three consecutive cycles (A's
       received, the others DUP); a later copy all DUP and freed at its END
   * - ``b_overtakes_a_window0``
     - B overtakes A inside a packet (A's messages slower), and B's next packet starts at the run while A's
       copy is still the head, with a window of 0: nothing held, lost or dropped
   * - ``a_truncated_b_intact``
     - A's copy cut after two messages: B's rest received at its arrival, the stream A's part then B's rest
   * - ``head_received_nothing``
     - a head whose every message was DUP is freed at its END, and the copy behind it is released
   * - ``held_then_filled``, ``timeouts_gap_then_lost``, ``fill_between_timeouts``, ``partial_fill_reported``
     - a held packet released after a fill; gap then lost records; a fill between the timeouts keeping the
       gap record only; a partial fill keeping the reported state
   * - ``heartbeat_below_head``, ``heartbeat_2_30_ahead``, ``mark_entry_tie``
     - two holes split at a heartbeat mark with their own reveal times (T2); a heartbeat 2^30 ahead declared
       in one lost record, and one 2^31 ahead a session fault; a heartbeat a cycle before an early packet
       reveals the hole below the mark first
   * - ``truncated_head_reveals``, ``entry_earlier_than_truncation``
     - a truncating END raises the mark, and the earlier of the mark and the entry above reveals the hole
   * - ``timeouts_zero``, ``window0_early``
     - both timeouts zero (the early packet held, then its hole declared with the immediate reason); window 0
       (the hole below an early packet declared at its start with the window reason)
   * - ``loss_at_first_message``
     - a hole due while the packet above it arrives: only the numbers below it are lost
   * - ``window_full_below_held``, ``window_full_above_ended``, ``window_full_head_arriving``,
       ``window_full_ready_arriving``
     - the rows of "Window full": loss up to the packet (T3), loss up to an ended lowest entry that then
       leaves the window, reorder drop behind an arriving lowest entry, reorder drop while a ready entry
       arrives
   * - ``held_copies_window1``, ``held_copies_window2``
     - A and B copies of a held packet take one slot, at windows of 1 and 2, and in the second B's copy
       overtakes A's
   * - ``quota_refusal``, ``refused_first_session``
     - a REFUSED event declares the holes below the lowest held entry (quota reason); a REFUSED event opens
       the first session
   * - ``late_recovery``, ``recovery_across_four_held``, ``recovery_across_alternate_held``
     - a recovery duplicate packet counted late; one recovery packet across four held packets with gaps
       between, and across held one-message packets at every other number
   * - ``three_starts_one_cycle``, ``release_and_start_one_cycle``
     - three starts in consecutive cycles, the last decided before the first's messages reach R; a start
       decided in the cycle of a release does not depend on it
   * - ``session_past_2_32``, ``session_fault``
     - a session that crosses 2^32 with held packets on both sides; a packet 2^31 ahead dropped as stale
   * - ``s1_session_drain``
     - S1: the old session's lagging line sequenced during the drain and fills what the leading line lost,
       the new session judged against its own E and streamed after the flush, an old-session packet after
       the drain stale
   * - ``s2_flush_heartbeat_hole``
     - S2: a hole only a heartbeat revealed, with its gap record out, declared lost by the flush with the
       session reason
   * - ``s3_takeback_above_2_31``, ``s3_takeback_below_2_31``
     - S3: a stray session, a stale packet, then the takeback at the saved E above and below 2^31 with the
       stale numbers an ordinary hole
   * - ``third_session_stale``, ``drain_end_meets_old_start``, ``drain_end_cuts_packet``
     - a third session stale during a drain; a drain end and an old-session start in one cycle; an
       old-session packet cut at the drain end
   * - ``flush_end_entry_and_mark_zero``
     - both timeouts zero, and a new-session entry held at 3-4 and a heartbeat mark at 6 made during the
       drain: when the flush ends, 2 and then 5 are declared lost at once, and 3-4 is released between them
   * - ``drain_old_start_above_ended``, ``drain_old_start_below_held``, ``drain_old_start_no_old_entry``,
       ``drain_old_start_above_arriving``, ``drain_new_start_window_full``, ``drain_new_start_above_ended``
     - a lagging line's old-session start that finds the window full during the drain follows the
       window-full rows: above an ended L (loss below L, start held in its slot, the rest declared by the
       flush), below the held entry, with the slot held by the new session and none by the old, and above
       an L still arriving (reorder drop). An early new-session start is a reorder drop, even above its own
       ended L. The flush declares the rest with the session reason
   * - ``session_reuse_entry``, ``session_reuse_entry_timeout``, ``session_reuse_entry_third``
     - S1's 111 is held on B and released by A's fill. Much later S2's 12 is early in an empty index at the
       same distance from its session's first number (11), so it takes 111's entry with the same key, and
       the hole 2-11 must age from 12's own start. A's fill 300 cycles later loses nothing. Without the fill
       the gap and lost records come at the two timeouts after 12's start, and the model's records must
       carry 12's packet time. In the third case S2 sends only 1, so S3 opens in S1's context and meets the
       entry in the same way
   * - ``named_loss_reused_quota_{before2,before1,after1,after2,after3,after4,none}``,
       ``named_loss_reused_window_{before2,self}``
     - window 2: A's 4 holds L and its slot, B's copy of 4 brings 4 first, so A's END frees its entry and
       B's copy takes the slot. A REFUSED event (or, in the window cases, A's 3 finding the window full)
       declares the numbers below 4 lost within four cycles, while the engine still sees A's 4 as L. R's 5
       (or A's 3 itself) takes A's freed entry from 2 cycles before to 4 cycles after that decision, or no
       start takes it (``none``). The records must name L as the model has it, B's copy, with line B and
       its packet time
   * - ``s4_disable_enable``
     - S4 at the sequencer's side: a disable abandons the entries with outcomes of count 0 and DROPs the
       arriving packet's later messages, and the enable starts a first session afresh
   * - ``s5_skew_lead1``, ``s5_skew_lead4``, ``s5_skew_lead8``, ``s5_skew_lead20``
     - S5: A leading by 1, 4, 8 and 20 packets; samples while fewer than 16 starts lie between the copies,
       the expected values computed from the testbench's time base, and every lagging lookup counted
   * - ``window_full_copy_ended``, ``window_full_copy_arriving``
     - window 1: an original freed at its END with nothing received while its copy waits, and a window-full
       start with the copy as L, once ended (loss below the copy, start held in its slot) and once still
       arriving (reorder drop)
   * - ``window_full_after_loss_next_cycle``, ``window_full_after_loss_two_cycles``,
       ``window_full_after_loss_after_summary``
     - window 2: a window-full loss makes L ready. A second window-full start one or two cycles later still
       sees the first L and its loss is empty; once L shows the next entry, the start declares the numbers
       below it lost
   * - ``refused_after_fill``, ``refused_after_window_loss``
     - a REFUSED event in the cycle after L became ready, by a fill (after the filler's END) and by a
       window-full loss: the next L gives the quota loss
   * - ``held_copies_freed_original_window1``, ``held_copies_freed_original_window2``
     - copies of a held packet on A, B and R with A's freed at its END, then a new number at windows of 1
       and 2: B's copy, started first, is L, and R's copy is released after it from its own rest
   * - ``cut_truncated_end``
     - a packet cut at the drain end with nothing received, whose END has TRUNC set: the count-0 outcome
       leaves at that END with ``ATK_PO_TRUNC`` clear
   * - ``disable_full_index``, ``full_index_after_head_release``
     - window 64: 64 held packets and 16 copies that received their second number fill the index, a start at
       R + 1 is a reorder drop, and a disable passes all 80 with count 0. The second opens the session with
       a packet that is released while a packet starts in every fourth cycle
   * - ``hole_timeout_under_starts``
     - a copy of a held packet starts and is freed in every third cycle while the gap and lost records of a hole
       revealed by a heartbeat and the gap record of the next hole fall due, each within 24 cycles. The
       copies stay copies whenever those records leave, so this case may place starts after a due record
   * - ``seq_v1_window64_recovery``, ``seq_list_held_apart``
     - window 64 full with a copy of every held packet, released in turn after a recovery fill; 64 held
       packets a number apart, then one recovery packet across them
   * - ``seq_v2_fill_releases_three``, ``seq_three_lines_consecutive``,
       ``seq_three_lines_consecutive_window``, ``seq_start_three_ends``, ``seq_start_three_ends_same_cycle``
     - one fill makes three entries ready; three lines start in consecutive cycles, at the run and with a
       full window; three ENDs wait while a later start is decided first
   * - ``seq_v3_fill_m6`` to ``seq_v3_fill_p6``, ``seq_v3_zero_fill_m6`` to ``seq_v3_zero_fill_p6``
     - a fill landing from 6 cycles before to 6 cycles after the lost deadline, checked by the testbench's
       own rules only (flag 3 in the case file), since the design may take the timer's loss later
   * - ``seq_v4_drain_early_end``, ``seq_v5_reveal_after_loss``, ``seq_v5_straggler_below_mark``
     - the drain ends early when the index would fill; reveal times fixed at insertion and kept by the mark
   * - ``seq_line_rate_three_lines``
     - three lines of 69-byte frames at line rate on one feed for 10,000 cycles, with losses that other lines
       fill

Random cases
~~~~~~~~~~~~

The random cases keep their names and seeds: ``exact_w{1,2,8,64}_s{1,2,3}``, ``exact_w8_session_s{1,2}``,
``exact_w2_session_s3``, ``exact_w1_session_lag_s{1,2,3}``, ``exact_w2_session_lag_s{1,2}``,
``exact_w1_session_reuse_s{1,2,3}``, ``exact_w2_session_reuse_s{1,2}``, ``exact_w8_fall_s{1,2}``,
``exact_w8_span_s{1,2}``, ``exact_w8_takeover_s{1,2}`` (model compared), and ``race_w{1,2,8,64}_s{1,2}``,
``race_w8_session_s1``, ``recover_only_w8_s1``, ``zero_w8_s{1,2}``, ``zero_w8_session_s3`` and
``nowindow_timeouts_s1`` (scoreboard only, because their timeouts fall among the events). Traffic comes in
bursts with losses, reordering, truncations, heartbeats, recovery ranges and starts on three lines in
consecutive cycles (one start a cycle for the feed), and B's copy now and then takes A's message cycles, so
that messages of one number meet in one cycle. The session cases open the new session on A while B
still sends the old one's last packets inside a drain of 300 ns. In the cases named lag, B sends the whole
last burst of the old session in random order inside a drain of 600 ns, while A has left one hole below a
full window and lost the rest, so B's starts find the window full in the old context. The cases named
takeover, a name kept from the reorder build, send A's copy slow and truncated while B's overtakes it.

The cases named reuse take two sessions back in turn (SILENCE_TO 100 ns, a drain of 200 ns) in 30 short
visits. A visit opens at E, sends packets at the run on one to three lines and one early packet L above a
hole. Where the other session's last L lies ahead, L is placed at the same distance from its own session's
first number, and when that L had the second entry, a slow packet below keeps the first one taken, so that
L also takes the same entry. The hole is then filled in time, filled between the timeouts, left to time
out, or declared by a window-full start above L or by a REFUSED event. The generator follows L through the
model with the entry numbers that the index picks (the lowest free one, or the highest after an insert in
the cycle before), counts the cases where L meets the distance and entry of the other session's last L,
and stops when a case has none. ``--reach`` prints the counts. The five suite cases have 66 such reuses,
11 to 15 a case. In 33 the hole was filled in time, and 11, 16 and 6 are named by timeout, window-full and
quota lost records. The 40 probe cases at seeds 101 to 120 have 477. The count rests on the generator's
copy of the index's pick, not on the entries the design chose.

A random case fails when it has
no truncation, heartbeat, three lines starting in consecutive cycles, recovery packet or same-cycle messages,
or when no hole timed
out. In the exact cases the generator
delays the rest of the traffic behind every due record that a start could otherwise meet within 24 cycles.

Probe at other seeds
~~~~~~~~~~~~~~~~~~~~

The probe runs every random kind at seeds that the suite does not use, to find what the fixed seeds miss.
``gen_seq_random.py --seeds 101..120`` writes the kinds above and five that run only here
(``zero_w{1,2,64}``, ``exact_w64_session`` and ``race_w2_session``), named like the suite's cases
(``exact_w2_s101``), and leaves the suite's own cases and seeds as they are. ``make test-seq_probe`` runs
the seeds of ``SEQ_PROBE_SEEDS`` (101 to 120 by default, 540 cases) in the random testbench, with the order
checker bound. It is not part of ``make test``. The cases of ``SEQ_PROBE_KNOWN`` run apart and report, like
those of ``SEQ_RANDOM_KNOWN``.

We ran seeds 101 to 120 on the merge of the window unit (da12fec). 455 cases pass and five fail on two
design faults, and they went into ``SEQ_PROBE_KNOWN``:

* ``exact_w1_s103``, ``exact_w1_s104``, ``exact_w1_s107`` and ``exact_w1_s120``. A's window-full start above
  an ended L makes L ready, R + 1 reaches A's first number and A takes a ready entry, so L's slot is free.
  B's early start in the same cycle must find the slot free and be held (Packet starts, and the three starts
  of Meeting requests), and the design makes it a reorder drop. Five packets show it at window 1 (A's 1, B's
  3 held, then A's 4-5 and B's 7 in one cycle). The same start one cycle later is held.
* ``zero_w8_session_s120``, where only the order checker sees it (``a_lost_not_received``). Both timeouts
  are zero, and a new-session entry held at 3 and a heartbeat mark at 6 both came before the old session's
  flush ended (in the drain of a short case, in a flush slowed by the outcome port in the random one). The
  design declares 2-5 lost when the flush ends, over the 3-4 that the entry received, where Holes and
  timeouts gives 2 and then 5. Without the mark, with either after the flush or with timeouts above zero the
  records are right.
  The scan trees still showed the old context for two cycles after the flush end gave the front to the new
  session, and the hole timer took that as no entry below the mark. A change of the front now makes the scan
  busy. The case passes and has left ``SEQ_PROBE_KNOWN``, and ``flush_end_entry_and_mark_zero`` of
  ``test-seq_random`` is its short case.

While shrinking the first we found that the sequencer model declared two window-full losses in one cycle,
where Meeting requests allows one and makes the second start a reorder drop. The design follows the
specification there. The model now declares at most one loss a cycle from starts and REFUSED events, and
``test-model`` has that case, its REFUSED variant and the freed slot. No case file of the suite or of the
probe changes with that fix.

On the sequencer as it stands (commit 724be56) the probe, with the lag and reuse kinds, fails in 12 of its
540 cases. In eight the first error is a second gap record over an earlier one of the same hole, and in four
a reorder drop where the model holds the packet. The README's known issues name them. The ten of them among
the first 460 cases also failed in the same way before the engine change merged in 03292aa. The 40 cases of
the reuse kinds pass. ``exact_w2_session_lag_s113``, which failed on 03292aa and on 61f6163 with a
window-full lost record that named the line of a freed L, passes since a loss names the heir of a freed L.

Top-level scenarios
~~~~~~~~~~~~~~~~~~~

Feed 0 has lines A, B and recovery on ports 0, 1 and 2, and every message carries a key of its own. The
top-level model feeds each feed's sequencer model with the PKT, MSG, END and REFUSED events of its frames
in the cycles the ports sent them (see Port event cycles below), and with the feed's CTRL writes.
Admission asks the feed quota with the cells of the feed's packets that have no outcome yet. A port can be
given its own wire speed (``wire_byte_ns``) in the MAC model.

A disable cuts off every packet of the feed that is still open in its port. When such a packet has released
no message by the disable's cycle, the model drops its messages from the port counters, the joins and the
sequencer, does not count its END as truncated and streams nothing of it. A packet that has released a
message ends as before, and its later messages get DROP. The model takes ABANDONING as set from the
disable until 400 cycles after the later of two cycles: the last payload beat of a cut-off packet, and the
disable plus 8 cycles for every ended entry of the feed's index at the disable (the passes' limit in the
Interface specification, section Feed disable and enable). It refuses a CTRL write that sets ENABLE or a
LINES write inside that span. The bit clears at some point in those 400 cycles, so the model
rejects a scenario that places a host write between the later cycle and the end of the span. A
``feed_control`` entry with ``after_poll`` is written once a poll of STATUS reads ABANDONING clear, and the
runner checks that the poll saw the bit set, ended after that last beat and before the cycle the model
gives the write.

``ro_feed_disable`` ends with a disable while feed 0 holds five ended packets above a lost one and no port
holds a packet of the feed, so only the sequencer's passes keep ABANDONING set. The enable written eight
cycles later must get SLVERR, the one 2 us later is taken, and no cell may be held after the drain. At the
sequencer, ``disable_passes_held`` of ``test-sequencer`` checks ``passing`` in every cycle: clear up to the
disable, set from the next cycle while six held packets are passed with count 0 and ``m_po_ready`` is low
for 60 cycles, and clear from the cycle after the last outcome is taken.

These scenarios are new:

.. list-table::
   :header-rows: 1

   * - scenario
     - stimulus and check
     - review row
   * - ``ro_b_overtakes_a``
     - A's port at 10GbE and B's at 25GbE with window 0: B overtakes inside each packet and its next packet
       is at the run while A's copy is the head; nothing lost or dropped
     -
   * - ``ro_a_truncated_b_intact``
     - A's copies cut inside a message now and then, B's whole: streams and joins against the model
     - T1
   * - ``ro_recovery_four_held``, ``ro_recovery_alternate_held``
     - one recovery packet across four held packets with losses between, and across 20 held one-message
       packets at every other number
     - T4
   * - ``ro_held_copies_w1``, ``ro_held_copies_w2``
     - A and B copies of held packets at windows 1 and 2
     -
   * - ``ro_loss_at_arrival``
     - a heartbeat hole declared while the packet above it arrives
     - T2
   * - ``ro_session_past_2_32``, ``ro_heartbeat_2_30``
     - a session across 2^32 with reordering; a heartbeat 2^30 ahead
     -
   * - ``ro_three_starts``
     - A, B and recovery frames sent together in six rounds, each packet with a 300-byte first message, so
       that the three first MSGs reach the sequencer in one cycle (checked on the event buses). Their PKTs
       come a cycle apart, because admission serves one port a cycle, so three starts in one cycle are
       covered only by the unit cases (``three_starts_one_cycle`` and the random cases)
     - T5
   * - ``ro_s1_session_drain``
     - A leads B by 1.5 us over long and short packets, A loses the old session's last packet, DRAIN_TO 4 us
     - S1
   * - ``ro_s2_flush_heartbeat``
     - heartbeat hole with its gap record out, then a session change before the recovery timeout
     - S2
   * - ``ro_s3_takeback_above``, ``ro_s3_takeback_below``
     - a stray session packet, stale packets, then the takeback at E above and below 2^31
     - S3
   * - ``ro_s4_disable_reenable``
     - feed 0 disabled in the middle of a long packet being written and of one being streamed, enabled again
       2 us later; feed 1 streams on
     - S4
   * - ``ro_s4_disable_mid_write``
     - feed 0's sink stalled inside a stream, feed 0 disabled while port 0 still receives a packet that has
       released nothing, B's copy of it after the disable; enable and LINES writes refused while
       ABANDONING is set, the enable after a poll of STATUS, a restart at number 500; the cut packet gives
       no message, join, record, stream or TRUNCATED count, and the stalled packets stream ahead of the
       new session
     - S4
   * - ``ro_s5_skew_leads``
     - three feeds whose A line leads by 1, 4 and 20 packet times; skew histograms against the model
     - S5
   * - ``ro_session_entry_reuse``, ``ro_session_entry_reuse_large``
     - S1's 111 held on B and released by A's fill, then after a session change S2's 12 held alone, on the
       entry and with the key of 111, and A's 2-11 300 cycles later: no gap or lost record, in the small and
       the large build
     - V5
   * - ``ro_session_entry_reuse_third``
     - three sessions, so that the third opens in the first one's context: S1's 206 (key 6) and then S3's 7
       on the same entry, with the fill in time
     - V5
   * - ``ro_session_entry_reuse_timeout``
     - as ``ro_session_entry_reuse`` without the fill before both timeouts: the gap and lost records of 2-11
       are due 768 and 1,536 cycles after 12's start and name line A and 12's packet time, and the late fill
       is duplicates
     - V5
   * - ``ro_session_entry_reuse_window_full``
     - window 1 and timeouts of 20 us: 12 is L, B's 20 finds the window full and declares 2-11 lost with the
       window reason, naming L's line A and packet time, and 13-19 then fill the next hole in time
     - V5

A scenario that sets ``record_timing`` also checks when its gap and lost records reach ring 2. The runner
pairs each written record with the model record of its kind and range, and the record must be written no
earlier than 16 cycles before the model's cycle, the earliest the sequencer can make it, and no later than
the model's cycle plus 24 cycles and the ring's lag of 64. That is looser than the 24 cycles of Holes and
timeouts, because the specification does not bound the path from the sequencer's output to memory.
``ro_session_entry_reuse_timeout`` and ``ro_session_entry_reuse_window_full`` set it.

Entries and keys are not visible at the top-level ports, so the five reuse scenarios reach the holes unit's
fault only while the design gives the new packet the lowest free entry, as it did in these runs. Before the
mend all five failed. The hole 2-11 took the reveal time of 111, so its gap and lost records
came together right after 12 was held, naming line B and 111's packet time, and in ``_timeout`` and
``_window_full`` the records named the wrong line and packet time. On the merge that brought in the holes
unit's mend (8478a72) all five pass, and on the tree as it stands (724be56, in the CI run) they pass again,
with the two timed scenarios writing their records 21 to 26 cycles after the model's cycles.

The earlier reorder scenarios (``ro_recovery_after_b`` to ``ro_timeouts_zero_handover``, and those in
``TOP_KNOWN_FAIL``) keep their stimulus and seeds and take their expectations from the new model. The
random scenarios ``ro_random_1`` to ``ro_random_7`` keep their seeds and now send B's copy with A's now and
then, with a VLAN tag on A's copy so that some of their messages meet in one cycle. Each asks for one such
number (``same_cycle_messages``), and a draw must also truncate a copy. Because the draw takes one more
random value a packet, their traffic differs from the reorder build's scenarios of the same name.
``ab_zero_skew_vlan`` asks for three numbers met in one cycle.

Entries and contexts taken again
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four faults of one kind were mended in the sequencer. Each used a copy of one index entry's or one
context's data after that entry or context had been freed and taken again. A key is the number minus its
context's base, so a packet of a later session can take the entry of an earlier session's packet, the
lowest free one, with the same key.

* The holes unit kept L's row and took its reveal as known while L showed the same entry and key. The kept
  row, and the rows the unit uses for a loss that names L, now count only while no row write has hit the
  entry since its read, and a read hit by a write before it returns is made again.
* The late END of a packet cut at the drain end wrote its entry after the cut had freed it or the flush had
  released it, and a later start had taken it. It now writes the index only while the entry its cut kept is
  still there.
* The flush ended while a loss step of the holes unit waited, so the step could be decided after the
  context had opened for a later session. The flush now waits for the step.
* A window-full or quota loss decided within four cycles of the END that freed L named the freed entry,
  because the engine's view of L lags the index. Its records carried the freed packet's line and packet
  time, or those of a later start that had taken the entry. The engine now keeps the ENDs of the last six
  cycles that freed their entry with their heirs, and such a loss names the heir.

We read every sequencer unit for other copies of this kind (rows read earlier, per-entry summaries,
flags tagged by entry, key or context, bypass stages, entry numbers carried across cycles) and found none
besides these four. The index's per-entry flags are cleared at an insert, the slot table's bypass takes
the newest stage, the summary masks the entries the release step has acted on, and the context-tagged
queues of the release step, the skew history and the records are cleared or saved at the flush end. The
packet buffer's cell flags, the output lanes' links and the join bank's row copies were read for the same
cause only, and were found to be rewritten or forwarded before reuse. ``atk_join_decide`` beyond its
relocation and stash, ``atk_out_stream`` and most of ``atk_buf_writer`` and ``atk_pkt_buffer`` were not
read.

``test-seq_holes`` drives the holes unit alone. Its testbench now models the slot table from the unit's
write port: a read sees the table as it was before the write of its own cycle, and its row comes back two
cycles after the read is taken. The new cases start after a reset each, and their records are worked from
Holes and timeouts:

- S1's 111 (key 11 from base 100) in entry 2 is read as L and filled, and much later S2's 12 (key 11 from
  base 1) takes entry 2. No record comes in the 190 ns after the new row's start, the gap record of 2-11
  then carries the new row's line and packet time, and the fill leaves no lost record.
- Entry 4's new row is written in the cycle of L's read, a cycle later and in the cycle the row returns,
  and the hole takes the new row each time.
- A window-full loss names entry 9 after its kept row has been written again, with L at entry 9 again or
  elsewhere, and its records carry the new row.
- A loss reads the row of its named entry 11 while a write to it falls in the cycle of the read, a cycle
  later or in the cycle the row returns, and its records carry the new row.

``test-sequencer`` has the three ``session_reuse_entry`` cases of the directed list, worked by hand, and
two cases for the other faults:

- ``late_end_retaken_entry``. A's S1 10-149 is cut when B's S2 heartbeat ends S1's drain at once (DRAIN_TO
  0), and the flush releases 10-28 and declares 29-149. B's early S2 5-8 then takes the same entry, R's S2
  1-8 is streamed, and R's S3 heartbeat cuts 5-8 after 5 and 6. A's END comes at cycle 143, and the count-0
  outcome of 5-8 must still wait for the decision of its own END at 162. Before the mend it left at
  cycle 155.
- ``step_after_flush_end``. Both timeouts are 0, and S1's hole 11 asks for a loss step while R's heartbeats
  keep the engine deciding starts up to cycle 99, so the step waits and A's 11 fills the hole meanwhile.
  S1's flush after B's S2 heartbeat must not end while the step waits, so the S3 heartbeats of cycles 90 to
  95 are stale, the empty loss sends nothing and A's S3 1-2 at cycle 110 are delivered. Before the mend the
  flush ended at cycle 78, S3 opened in S1's context and the step declared its 1-2 lost.

The bound checkers gained five assertions. ``atk_seq_holes_chk`` keeps a shadow of the slot table's row
writes, and rows that a testbench sets without a write are not checked.

.. list-table::
   :header-rows: 1

   * - assertion
     - checker
     - fails when
   * - ``a_reveal_current``
     - ``atk_seq_holes_chk``
     - the unit takes L's row as known while the table holds another row for L's entry
   * - ``a_named_current``
     - ``atk_seq_holes_chk``
     - a loss takes the kept row of its named entry while the table holds another
   * - ``a_fetch_current``
     - ``atk_seq_holes_chk``
     - a loss's records take a fetched row that the table no longer holds for its entry
   * - ``a_late_end_held``
     - ``atk_sequencer_chk``
     - a late END writes the index while its line's cut keeps no entry, or keeps another one
   * - ``a_step_context``
     - ``atk_sequencer_chk``
     - a loss step is decided after its context has opened for another session

On the RTL before the mends every new case failed. ``test-sequencer`` ended with 20 errors, the holes cases
with 18, and the three directed and five random reuse cases of ``test-seq_random`` and the 40 reuse cases of
the probe failed. With the holes cases, ``a_reveal_current`` fired for entries 2, 4 and 9,
``a_named_current`` for entry 9 and ``a_fetch_current`` for entry 11. ``a_late_end_held`` fired three times
in existing cases of ``test-seq_random`` (``drain_cut_announced_end``, ``seq_cut_outcome_at_end`` and
``cut_truncated_end``), where the stray write hit a free entry.

Some things are left uncovered:

- The random testbench assigns records to sessions by number range, so the reuse kinds alternate two
  sessions. A third session in the first one's context is covered only by ``session_reuse_entry_third`` and
  ``ro_session_entry_reuse_third``.
- ``late_end_retaken_entry`` and ``step_after_flush_end`` have no twin in ``test-seq_random`` or at the top
  level. Elsewhere only ``a_late_end_held`` and ``a_step_context`` watch for these faults.
- The nine ``named_loss_reused`` cases of ``test-seq_random`` failed on the sequencer before the heir
  lookup (the new packet's or the freed packet's line and packet time) and pass after it. They all have a
  held copy to take the freed slot. A freed L without one is still named (README, known issues), and no case
  drives it.

Test runs
~~~~~~~~~

We ran the sequencer's tests in the team simulator with seed 1, on a machine shared with other jobs, while
the rebuilt sequencer was still being fixed. Each result below therefore holds for the sequencer it ran on.
The unit results are from the last change of the window unit (a slot removed by a pass counts once above
L's run), on which ``SEQ_RANDOM_KNOWN`` and ``SEQ_PROBE_KNOWN`` are empty.

* ``test-sequencer`` passes its 21 cases (136 checks), and ``make test-seq_random SEQ_RANDOM_KNOWN=`` all 110
  case files with 0 errors and no assertion of the bound checkers.
* The probe's cases that had failed (``exact_w1_s103``, ``exact_w1_s104``, ``exact_w1_s107``,
  ``exact_w1_s120`` and ``zero_w8_session_s120``) pass on the sequencer just before that change, with
  ``SEQ_PROBE_ONLY``. The whole probe of seeds 101 to 120 ran on the merge of the window unit, as "Probe
  at other seeds" gives.
* On 03292aa ``test-sequencer`` passed its 25 cases (187 checks) and ``test-seq_random`` its 163 case files
  with 0 errors.
* On the sequencer as it stands (commit 724be56) ``test-sequencer`` passes its 30 cases (262 checks),
  ``test-seq_random`` its 180 case files with 0 errors, and ``test-seq_holes`` passes, with no assertion of
  the bound checkers.
* Every top-level scenario that the design review's sequencer rows name ran (``make test-top-<name>``)
  and passes: ``ro_s1_session_drain``, ``ro_s2_flush_heartbeat``, ``ro_s3_takeback_above``, ``ro_s3_takeback_below``, ``ro_s4_disable_mid_write``,
  ``ro_s4_disable_reenable``, ``ro_feed_disable``, ``ro_s5_skew_leads``, ``ro_t1_truncated_coverer``,
  ``ro_a_truncated_b_intact``, ``ro_t2_heartbeat_below_head``, ``ro_heartbeat_idle``,
  ``ro_hole_age_falling``, ``ro_hole_age_flush``, ``ro_heartbeat_far``, ``ro_heartbeat_2_30``,
  ``ro_t3_window1``, ``ro_t3_window64``, ``ro_window_full_above``, ``ro_t4_straddle``, ``ro_t4_two_held``,
  ``ro_recovery_four_held``, ``ro_recovery_alternate_held``, ``ro_t5_same_cycle``, ``ro_three_starts``,
  ``ro_aging_boundary_long``, ``ab_zero_skew_vlan``, ``ro_b_overtakes_a``, ``ro_takeover_truncated_owner``,
  ``ro_takeover_truncated_head``, ``ro_timeouts_zero_handover``, ``ro_r6_truncated_head``,
  ``ro_session_two_holes``, ``ro_flush_window_full``, ``ro_session_arriving`` and ``session``.
  ``ro_three_starts`` first failed only on its stimulus check (no cycle with a first message on all three
  ports) and passed once its first message was made long. The scenarios of ``TOP_KNOWN_FAIL`` among
  them can leave that list.
* With the port-timed model these also ran and pass: ``ro_random_1`` to ``ro_random_7`` (each with A and
  B messages of one number in one cycle), ``ro_held_copies_w1``, ``ro_held_copies_w2``,
  ``ro_loss_at_arrival``, ``ro_session_past_2_32``, ``ro_quota_held``, ``ro_recovery_before_b``,
  ``ro_timeouts_zero`` and ``ro_m2_carried``. Some ran against an earlier version of the sequencer.

Murphi models
-------------

Three Murphi models check the sequencer's rules as the interface specification gives them ("Line arbiter and
sequencer"), and a fourth checks the join bank's pipeline. ``make model`` translates each with rumur,
compiles the checker with ``-O2 -mcx16`` and runs it on one thread (``THREADS`` in ``dv/murphi/Makefile``),
two models at a time.
A model passes only when its checker reports no error. A failed assertion or invariant, a stuttering state
other than the end of the run, and a cover statement that is never reached are all errors. Every rule case of
the three sequencer models has its own cover statement. Fields that are idle (a closed packet, an empty index
slot, a closed session context) are undefined, so that they do not multiply the states.

No model is connected to the RTL. Each counterexample is written down below as a short case with the name
of the unit test it should become.

Feed-protocol model
~~~~~~~~~~~~~~~~~~~

``dv/murphi/feed_protocol.m`` runs one feed at message level. One rule is one clock cycle, in which any subset
of lines A, B and R sends its next event (PKT, heartbeat, MSG or END), with at most one PKT or heartbeat in
the cycle because the admission grant passes one start a cycle for the whole block. Inside a rule the steps
follow the specification's order: messages on A, B and R, ENDs, the release or flush step, then starts and
heartbeats on A, B and R. The other events are free rules that fire between cycles: a packet lost or truncated on any line,
a heartbeat, the reorder and recovery timeouts, a quota refusal, the drain end, the current session falling
silent, a retransmission on R and a line changing session. A free rule between two cycles stands for an idle
cycle in which only that step acts, which the specification allows, so timeouts and the drain end are checked
whenever they fire and not when they are due.

The sequencer side keeps a current and an old session context (E, the received and lost numbers at or above
E, the heartbeat mark and the end of the reported gap), the previous session with its saved E, and an index of
four entries in start order. It follows the specification's rules for the run end R, early and duplicate
packets, copies, window full, holes from R + 1, E skipping lost records, the head by start order, passes,
truncated ENDs raising the mark, the drain with old-session packets cut at its end, the flush, stale packets
and the takeback. Two of its rules were taken into the specification from the model (cases
``seq_window_copy_keeps_slot`` and ``seq_cut_outcome_at_end`` below): window slots are counted in the first
numbers of waiting early entries, and a count-0 outcome of an entry freed or passed before its packet's END
waits for that END.

Numbers run from 1 to 3 in every session and ``START_SEQ`` is 1. One run starts from seven set-ups. A fault is
a packet lost or truncated at any message, on any line.

.. list-table::
   :header-rows: 1

   * - set-up
     - window
     - A and B send
     - R sends
     - faults
     - heartbeats
     - also
   * - reorder
     - 2
     - (1) (2,3)
     - (1,2,3)
     - 2
     - 1
     -
   * - cuts
     - 2
     - A (1,2) (3), B (1) (2,3)
     - (2)
     - 2
     - 0
     -
   * - single
     - 1
     - (1) (2) (3)
     - (2)
     - 2
     - 1
     -
   * - no window
     - 0
     - (1,2) (3)
     - (3)
     - 1
     - 0
     -
   * - at once
     - 2
     - (1) (2,3)
     - (2)
     - 2
     - 1
     - both timeouts 0, so a hole gets its gap and lost records together
   * - session
     - 1
     - (1) (2) in sessions 1 and 2
     - none
     - 2
     - 1
     - A changes to session 2, then B when it likes; drain and flush
   * - takeback
     - 2
     - (1) (2)
     - none
     - 1
     - 0
     - one stray packet (1) of session 2 on A, one silence of the current session

A scoreboard beside the sequencer works out first arrival on its own: a number is a first copy when no kept
packet of its session has received it and it is neither streamed nor lost. The model checks that:

* every verdict of a kept or duplicate packet agrees with first arrival, three messages of one number in one
  cycle included;
* each number is joined at most once, and joined exactly when its first copy is on A or B;
* each number is streamed at most once, in increasing order, only when a packet received it, and an old
  session's numbers ahead of the new session's;
* every number below E is streamed or inside exactly one lost record and never both, and no number at or above
  E is streamed;
* a lost number was never received or joined and was in a gap record first, and no number is in two gap
  records;
* every received number at or above E is carried by an index entry, so every joined number is streamed;
* every admitted packet gets exactly one outcome, a release only once the packet's range is final and a
  count-0 outcome only after its END;
* the waiting first numbers never exceed the window, and early entries never exceed three times the window
  (one entry a line for each waiting first number);
* a packet that starts at or below R + 1 is dropped only when the index is full, so ``WINDOW`` 0 drops or
  loses nothing that follows the settled numbers;
* a flush step always has a release, a pass, a hole or its end to do;
* no state other than the end of the traffic is stuck, and the end has every entry released or freed.

The index of four entries is reached: a start that finds it full is a reorder drop, which the model covers.
In the specification the index holds 80 entries for a window of 64.

Coverage-list model
~~~~~~~~~~~~~~~~~~~

``dv/murphi/coverage_list.m`` follows the coverage list of one feed, shared by the current and the old
session context, and the lines' cursors cycle by cycle. The list is a sorted array of disjoint intervals of
the settled numbers at or above each context's E, and intervals that touch are merged. An interval is kept
under a key that holds its context (the old context's number n has the key n + 5, one past an unused key), so
the intervals of the two contexts never touch and every compare is one of keys, as with the tag. Each line's
cursor holds the highest number up to which the line's next messages are settled (hi), whether hi ends the
interval before it, and the position of the next interval, whose first number is the second compare (nx).

* At most one line starts a packet in a cycle. A start waits for the one search port of the feed, which serves
  one start a cycle, and a line's messages wait until its start has been searched.
* A message is a first copy unless it is below E, at or below hi, equal to nx, or equal to a first copy of a
  line before it in the same cycle. Its cursor then moves into the next interval, or the list extends an
  interval, merges two, lowers one or inserts one.
* Every change is broadcast to every cursor, a cursor searched in the same cycle included.
* A release moves E of a context over received numbers and then past lost ones, which trims or drops the
  first interval of that context.
* A loss declares from R + 1 to a number chosen freely, as a hole timer with an old view would, and is cut at
  the first interval above R + 1 as the list stands after the messages of its cycle. It either moves E or
  extends the interval that starts at E.

Line A sends two packets (first number 1 or 2, then 3 or 4) and B one (1 or 3) in the current context, each
up to number 4, and R one, either in the current context (2 or 4) or in the old one (number 1). Every packet
may end at any message. One release and one loss fire at any cycle boundary, in either context. The list
holds three intervals, two for the current context and one for the old one, and the model covers the list
reaching them. It checks that:

* every verdict agrees with first arrival on plain sets of received and lost numbers, updated in line order;
* the list update of each message agrees with its verdict;
* the list holds exactly the settled numbers at or above E, merged;
* every cursor agrees with the list: its next messages up to hi are settled, hi + 1 is settled only when it
  equals nx, nx is the first interval above hi, and hi ends the interval before it when the cursor says so;
* the list never holds more intervals than packets of both contexts that received a number at or above their
  context's E, which is at most one interval per index entry, so a list as large as the index cannot
  overflow;
* a release never moves R + 1, and a loss never declares a received number.

Engine model
~~~~~~~~~~~~

``dv/murphi/seq_engine.m`` follows the event engine, the release step and the R stage of one feed cycle by
cycle, with the timing of the specification's section "Event engine and release step". One rule is one
decide cycle. The model keeps the index in start order, its count, the END queue, the start lane, the line
packets, R, E, the heartbeat mark, the loss decided in the cycle before, what each of the last four
decisions did, and for each of the last four cycles what a view of that age needs (the rest is undefined).
Every decision reads the state that the table of that section gives it:

.. list-table::
   :header-rows: 1

   * - what the decision reads
     - model
   * - R and E
     - end of D - 2, raised to the losses decided in D - 1 and D - 2
   * - index count, line packet
     - exact
   * - copy match
     - entries at the end of D - 2, with the insert and free of D - 1
   * - a ready entry arriving
     - entries and R at the end of D - 3, with the decisions of D - 1 and D - 2 (``ARRIVING_FORWARD``)
   * - window slots
     - entries and R at the end of D - 4, plus the slots taken in D - 1 to D - 3
   * - L and its ended flag
     - entries and R at the end of D - 5, lowered to the early inserts of D - 1 to D - 4
   * - release step
     - entries and E at the end of t - 3, without the entries acted on in t - 1 and t - 2, and no release
       in the two cycles after a release

A start enters the start lane and is decided in the next cycle, ahead of every END, and its first message
meets the R stage in the cycle after its decision at the earliest. An END enters the queue of eight after its
last message and is decided two cycles later at the earliest. It names its own entry, because the next start
of its line may be decided first. A hole-timer loss is decided in a cycle with no start or END, and a loss
decided in cycle D is applied at the R stage in D + 1 after the messages of that cycle, from R + 1 up to its
end or below the lowest settled number. An END that received nothing frees its entry, and the entry of its
number that started first takes over the window slot.

Lines A and B send one-message packets and line R one retransmission of two messages. Each line starts at
most once every three cycles, the limit the specification sets on a line, which is far faster than 69-byte
frames at line rate (one every 10.9 cycles), and at most one start reaches the engine in a cycle. The index
holds three entries, the window is 1 and numbers run from 1 to 3.
``make model`` runs the set-up A (1) (2) (3), B (1) and R (2,3), with one fault on line A (a packet lost,
refused or truncated at any message). A second set-up, A (1,2) (3), B (1) (2) and R (2,3) with one
heartbeat on A or B, is selected with ``FIRST_SETUP`` and run by hand. The model checks that:

* no entry is released or passed twice, none before its END, and every release is of the head of the index
  as it stands with every earlier result, from E as it is;
* each number is streamed at most once, only when a message of it was received, never after it was lost, and
  every number below E is streamed or lost and never both;
* a loss never declares a number that an arriving packet with an entry still announces above the R its start
  saw;
* no message meets the R stage before its start is decided, and no END is decided before its start;
* the END queue never holds more than eight ENDs, and the index never more than three entries;
* every decision's copy match holds every earlier decision, and its arriving flag every entry decided at
  the run that is still arriving;
* a view never counts fewer window slots than are taken, and the taken slots never exceed the window;
* every admitted packet gets one outcome, and no state other than the end of the traffic is stuck.

Runs
~~~~

``make model`` on this machine, on eight cores shared with the other engineers' runs (a load of 24 to 33),
two checkers at a time on one thread each:

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - checker time
   * - engine
     - 1,363,552
     - 4,616,440
     - 132 s
   * - coverage list
     - 680,748
     - 5,833,574
     - 125 s
   * - feed protocol
     - 1,086,873
     - 5,282,682
     - 99 s
   * - bank pipeline
     - 56,988
     - 512,892
     - 5 s

The whole target, translation and compilation included, took 3 min 58 s (6 min 39 s of processor time), and
4 min 20 s in an earlier run at a load that fell from about 25 to 8. The same models one at a time on two
threads took 5 min 38 s at a load of 21 to 33, with the engine model's lines
starting every four cycles (1,506,143 states). Earlier, with only the feed-protocol, coverage-list (one
context) and bank models, the target took 2 min 0 s at a load of about 3, and 2 min 39 s and 9 min 42 s at
loads of about 25 and 45.

The second set-up of the engine model (A (1,2) (3), B (1) (2), R (2,3)) was run by hand on two threads.
Without a heartbeat it explored 3,426,016 states in 193 s and found no error other than its cover of a copy,
which that set-up cannot reach. With the heartbeat it had explored about 18 million states with no error when
its 7-minute limit stopped it. Neither run is a pass. With ``ARRIVING_FORWARD`` at 1, as the specification's
table has it, the first set-up fails in 1,126 states with ``seq_arriving_two_back``.

We planted faults by hand in copies of the models outside the repository. Each was caught in a few steps:

.. list-table::
   :header-rows: 1

   * - model
     - fault
     - caught by
   * - feed protocol
     - the release step releases a head that is still arriving
     - an outcome before the packet's range is final (B starts 1, and B's entry goes in the cycle of its message)
   * - feed protocol
     - verdicts ignore the messages of the other lines in the same cycle
     - a verdict that differs from first arrival (A and B send message 1 in one cycle, and both are received)
   * - coverage list
     - no forwarding of a first copy to a later line in the same cycle
     - a verdict that differs from first arrival
   * - coverage list
     - an insert is not broadcast to cursors above it
     - a cursor that disagrees with the list
   * - coverage list
     - a loss takes R + 1 from the cycle before and acts after the messages of its own cycle
     - a received number declared lost

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Packet times, reveal times, ages and the delays of the hole timer, the release step and the record and
  outcome queues. Timeouts and the drain end fire at any time, and the queues never fill.
* Windows above 2, numbers above 3 in the feed-protocol model and above 4 in the coverage model, reordering
  inside one line, and more than one retransmission.
* Feed disable and enable, the skew history, counters, REFUSED events as session events, session faults, the
  key base and distances past 2^31.
* Outcome fields other than the count, and record fields other than the range. Reasons are not checked.
* In the coverage model, session changes, the drain and the flush, the index and the hole rules. The old
  context exists from the start with the number 1 only, and only line R sends in it. Losses and releases there
  are free, which is more than the specification allows. Several list changes in one cycle are applied one
  after another in line order, and the verdict latency and the cycles between a start and its first message
  are not modelled.
* In the engine model, heartbeats outside the second set-up, the two cycles between a timer's request and its loss step and the release step's
  pause after an insert. The model decides a loss step in any cycle without a start or END in which its view
  shows a hole, and lets the release step act in every cycle, which allows more than the specification.
  Also sessions, the drain and the flush, gap records and the record queues (a loss is one
  range), the slot table and the reveal times, the outcome queues (the release step never waits),
  and the message path's cursors and list (a message is received when its number is not settled). Its lines
  start every three cycles and send one to three packets, so the END queue is checked only over that short
  traffic and not over 10,000 cycles at line rate. Faults hit line A only. Its index holds three entries,
  the window is 1 and numbers run from 1 to 3. The second set-up is not part of ``make model``.

Counterexamples
~~~~~~~~~~~~~~~

Each case is a directed case of the sequencer's random-case generator under its name. It runs in ``make
test-seq_random``, or in ``make test-known-fail`` while it is listed as a known failure. The table gives the
events by cycle and line (c1 is the first cycle, a number in parentheses is a packet's range) and the outcome
that the case expects. The first two were found in the feed-protocol model against the architecture's rules,
before the specification was written, and the specification's rules avoid them. The next four come from the
specification's rules: a limit, a consequence worth a test, and two faults with the fix that the model uses.
The next three come from the coverage model, and the last four from the engine model. The first two of these
were found against the pipeline as first planned, and the specification's table avoids them. The last two
come from that table: a consequence worth a test, and a fault with the fix that the model uses. The engine
cases count port cycles, and a start of port cycle s is decided in s + 4.

.. list-table::
   :header-rows: 1

   * - test case
     - events
     - expected
     - origin
   * - ``seq_window_copy_counts``
     - Window 1. c1: B (1). A loses (1). c2: A (2), R (2), the copy. c3: R message 2, received before A's. c4:
       R END.
     - R's copy ends with a first copy and takes no slot, so one first number (2) waits in a window of 1.
       Under "a copy counts from its END" R's (2) took a second slot.
     - architecture, window with copies
   * - ``seq_window0_contiguous_start``
     - Window 0. c1: B (1,2). c2: B message 1. A loses (1,2). c3: B message 2, A (3), before B's END.
     - A's (3) starts at R + 1, so it is not early, takes no slot and gets DELIVER. Nothing is lost or dropped
       and the stream is 1, 2 from B, then 3 from A. As early above E it was a reorder drop, and the
       architecture's window-full rule would have declared the received 1 and 2 lost.
     - architecture, ``WINDOW`` 0
   * - ``seq_slow_head_stack``
     - Window 1. c1: A (1), B (1). c2: B message 1. c3: B END. c4: B (2), R (2). c5: B message 2. c6: B END. A
       sends nothing yet.
     - A's (1) is the head until its END. B's (1), B's (2) and R's (2) wait behind it, so B's (3) at c7 finds
       the model's four-entry index full and is a reorder drop, although 3 = R + 1. With 80 entries the same
       needs 16 such packets behind one slow head.
     - specification, head by start order (a limit)
   * - ``seq_first_session_line_order``
     - A loses (1). c1: A (2,3), B (1).
     - A's start opens the session at E = 2. B's message 1 is DUP, is not joined, and gets no record.
     - specification, first session
   * - ``seq_window_copy_keeps_slot``
     - Window 1. c1: B (1). A loses (1). c2: A (2), R (2), the copy. c3: A's (2) ends truncated before its
       first message. c4: A (3).
     - A's (2) is freed at its END and R's copy keeps its slot, so A's (3) finds the window full and, B's (1)
       still arriving, is a reorder drop. The specification counts the window slots in the distinct first
       numbers of the waiting early entries (Packet starts), so two first numbers never wait with a window
       of 1.
     - specification, window slots
   * - ``seq_cut_outcome_at_end``
     - Window 1. c1: A (1) of session 2 and B (1) of session 1. A's start opens session 2, and B's then starts
       session 1, so session 2 drains. The drain ends before A's first message.
     - A's packet is cut with nothing received. Its count-0 outcome is sent at A's END, and the flush does not
       wait for it. The specification holds such an outcome for the END (Sessions), because A's writer owns
       the cells until then, and gives it ``ATK_PO_TRUNC`` clear.
     - specification, drain end (S1, S4)
   * - ``seq_cut_pass_at_end``
     - Window 2. c0: A (1,2) of session 1. c1: B (1,2) of session 1, messages in c2 and c3, END in c40. A
       message 1 in c1 and 2 in c5. c10: A (1) of session 2.
     - B receives 2 before A, A is released with 1-2, and B is cut at the drain end and passed in the flush.
       Its count-0 outcome leaves at its END and not at the pass.
     - specification, drain end
   * - ``seq_two_sessions_one_cycle``
     - c1: A (1) of session 2 and B (1) of session 1.
     - A's start opens session 2 and B's changes to session 1 in the same cycle. SESSIONS counts 2, both
       packets are streamed, and the two packets of number 1 make no skew sample.
     - specification, sessions and A/B skew
   * - ``cov_insert_below_cursors``
     - c1: B (3), R (4). c2: A (1). c3, c4: idle while the starts are searched. c5: A message 1.
     - A's first copy of 1 makes a new interval below the cursors of B and R, which both move past it. B's 3
       and R's 4 are first copies later.
     - coverage model, broadcast of an insert
   * - ``cov_same_cycle_number``
     - B and R are at number 2 with cursors that do not cover it. One cycle: B message 2, R message 2.
     - B's is a first copy and is joined. R's is DUP through the same-cycle compare with B.
     - coverage model, same-cycle compare
   * - ``cov_loss_same_cycle``
     - c1: A (1), R (4). c2: B (1). The hole timer sees R + 1 = 1. c3: A message 1, and the loss acts.
     - A's message 1 is a first copy. The loss takes R + 1 after the messages of its cycle (2) and declares
       nothing below the next interval, so 1 is never both received and lost.
     - coverage model, a loss in the cycle a message of its number arrives
   * - ``seq_loss_before_start``
     - Window 1, both timeouts 0. A loses (1). c1: R (2). c3: B (1), its message in c5. R's entry reveals
       the hole 1 when it is decided in c5, and the loss of 1 is decided in c6 and applied in c7.
     - B's (1), decided in c7, sees R raised to 1 by the loss. It is a duplicate packet, its message gets DUP
       and it has no entry. Decided against R as registered, it took a ready entry, and the loss then
       declared the number that it was to deliver.
     - engine model, R raised by the losses of the two decisions before
   * - ``seq_slots_counted_twice``
     - Window 2. A loses (1,2). c1: R (2,3). c4: A (3,4).
     - A's (3,4) is held, because one slot is taken. Reading the slots of the summary three cycles old plus
       the slots of the last three decisions counted R's slot twice, found the window full and made A's
       packet a reorder drop, R's entry being still arriving.
     - engine model, window slots
   * - ``seq_freed_low_splits_hole``
     - Both timeouts 0. A and B send nothing. c1: R (2,3), truncated before its first message, END in c3.
       The END frees R's entry and raises the mark to 4.
     - The hole is 1 to 3. A loss step that reads L as an early insert of the last four decisions takes R's
       freed entry as L and declares 1, and the next step 2 to 3. The specification allows this (L may
       have left the index), so the case accepts one lost record 1-3 or the two records 1 and 2-3.
     - engine model, L of a freed entry
   * - ``seq_arriving_two_back``
     - Window 1, both timeouts 0, A silent. R (2,3) is held, so the hole 1 is open, and its loss step is
       asked in cycle t. B (1) sends its PKT in port cycle t - 4, so its start is decided in t, and its
       message in port cycle t or later. Nothing else is decided in t + 1.
     - B's (1) is a ready entry still arriving when the step is decided in t + 2, so no loss is made and B
       streams 1. With arriving taken from the end of D - 3 and only the decision of D - 1 added, the step
       misses B's insert of D - 2, declares 1 lost at the R stage of t + 3, and B's message 1 gets DUP. The
       model found it with the step decided as soon as the hole shows (c1: B (1), c2: R (2,3), step in c7).
     - engine model, arriving (specification's table)

Crossbar, bank and buffer proofs
--------------------------------

The proofs in ``formal/join`` and ``formal/buffer`` run with SymbiYosys at the small size: two ports, two
banks, eight buckets of two ways and 8-bit numbers. ``make formal`` runs the three tasks below, two at a
time, and prints one line a task with its depth. Only a status of PASS passes, so a failed, undecided or
timed-out task fails the target. Every task is bounded, and none is a proof beyond its depth. A depth of N
checks steps 0 to N-1 from the reset in step 0. None of them is in CI. The sequencer proof runs apart
(``make formal-sequencer``) and joins ``make formal`` once it passes on the restructured sequencer.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - depth
     - wall time
   * - ``formal-xbar-bmc``
     - ABC ``bmc3``
     - 13
     - 2 min 17 s
   * - ``formal-bank-bmc``
     - bitwuzla
     - 22
     - 2 min 23 s
   * - ``formal-buffer-own``
     - bitwuzla
     - 40
     - 4 min 25 s

The whole target took 4 min 42 s on this machine, beside other engineers' runs. Alone, the bank task has
taken between 2 min 23 s and 3 min 31 s, depending on the load.

Each property is also a concurrent assertion of the unit's bound checker in ``dv/checkers``, so the unit
tests check it at every size they run:

.. list-table::
   :header-rows: 1

   * - property
     - proof
     - checker assertion
   * - per-bank order, none lost or doubled
     - ``xbar_props``, operation numbers per port and bank
     - ``a_bank_order`` (``atk_join_xbar_chk``)
   * - wait for ``s_jop_ready`` with every bank ready, at most NUM_PORTS + 2 cycles
     - ``xbar_props``
     - ``a_ready_wait``, beside ``a_bounded_wait`` for the slice head
   * - every result against the one-operation model
     - ``bank_props``
     - the testbench model of ``test-bank``
   * - every inserted entry leaves once (completed, aged or evicted)
     - ``bank_props``, live entries counted from ``cnt_bank`` equal the model's live keys
     - ``a_entry_leaves_once`` (``atk_join_bank_chk``), the same count kept between zero and the size
       of the tables and stash
   * - no cell handed out twice or freed unowned, abandoned packets included
     - ``buffer_props`` in the ``own`` task
     - ``a_head_free``, ``a_chain_free``, ``a_free_owned``, ``a_free_taken`` (``atk_pkt_buffer_chk``)
   * - no leak after a drain, abandoned packets and discard lists included
     - none that passes (see Buffer)
     - ``a_drained_no_leak`` (``atk_pkt_buffer_chk``)

``a_drained_no_leak`` waits until every owned cell belongs to a stored packet whose outcome was taken and
no port, outcome, mark or stream has moved for 4 x NUM_PORTS + 64 cycles, and then requires that no cell
is owned. It is reached in ``test-buffer``.

Crossbar
~~~~~~~~

Every operation carries its port and its number among the operations that port sent to the same bank. A
bank output must carry the right bank and the next number of its port, so order, loss and duplication are
checked exactly. Sources hold valid until ready. Whether the banks are always ready is chosen once in the
reset cycle, and the wait bound is asserted only in runs where they are.

* Depth 13 covers operations offered up to step 10 and their arrival two steps later. Depth 11 took
  10 s, 12 took 1 min 12 s and 13 took 2 min 24 s, so a further step would double the target's time.
  Bitwuzla was slower (72 s to reach step 8).
* A run with ABC's ``pdr`` was stopped after 4 minutes without a result, so there is no induction proof.
* Banks that drop ready and recover are left to ``a_ready_wait`` in ``test-xbar``, which counts a wait only
  while every bank is ready.

Bank
~~~~

Three keys share the rows of buckets 0 and 1 of both tables, so no row ever fills. Time stands at zero and
copies carry times 0 to 3 with a window of 1, so hits inside and outside the window, the earlier-copy
shift and completion with two members are all reached. Every record and sample is compared with the
model six cycles after its lookup. The live entries counted from the counter pulses are compared with the
model's live keys of six cycles before.

The proof leaves out the sweeper, the stash, relocation and eviction. The guaranteed sweep slot is off, no
entry ever ages and no row fills, so none of them can act. Eviction needs eight keys on one bucket pair
(two ways in each row and four in the stash) after eight cycles of row clearing, and at depth 22 the last
step already takes over a minute. These parts are left to ``test-bank`` and its model, and to
``a_entry_leaves_once``.

Buffer
~~~~~~

Port p carries feed p, and both feeds are enabled with an output quota of two cells. A port has one admission
request in flight and at most one packet waiting for its payload, which it offers a beat every other cycle.
Packets take one or two cells and may be truncated to their first beat. A port may abandon any admitted
packet. It marks the head cell in the cycle after the response, and the packet's outcome then has count 0 and
comes no earlier than the cycle after the mark, as the ports ensure. The ``own`` task runs this traffic to
depth 40 and checks that no cell is handed out while owned, none is returned unless owned, and free and owned
cells add up to the whole buffer. Step 39 alone took 80 s, and depth 44 would take about 10 minutes. Neither
task changes ``cfg_feed``, so feed disable and the output enable are left out, and so is a reset in
mid-traffic.

The ``drain`` task is not in ``make formal`` and runs alone as ``make formal-buffer-drain``. It stops new
requests at cycle 20, lets every payload, outcome and stream finish with every consumer ready, and at cycle 50
asks for all sixteen cells, which must be admitted. Two-cell packets are always truncated in it. It fails in
step 54 (6 min 18 s). We ran the same harness in the simulator with its free choices drawn at random from a
testbench kept outside the repository, and seed 32 shows why. In that run port 0's packet (cell 0) is
abandoned and port 1's packet (cell 1) gets its outcome in cycle 23 and its last beat in cycle 31. Cell 0 is
freed in cycle 43, but lane 1 starts streaming cell 1 only in cycle 54, so the request of cycle 51 is refused.
The specification allows a packet to start up to 300 cycles after its completion, so this is not a fault, and
a drain that waits that long is far beyond the depth the solver reaches. With the stop at cycle 24 and the
request at cycle 42 the task failed in step 46, and the part of its trace we read showed a packet still
sending its payload in cycle 33. The earlier form (stop at cycle 40, no truncation, depth 100) never finished.
No leak after a drain is therefore checked only by ``a_drained_no_leak`` and the drain cases of
``test-buffer``.

Sequencer proof
---------------

The proof in ``formal/sequencer`` (``make formal-sequencer``) drives one sequencer from free events and
checks at its ports that the stream, the lost records and the joins follow the first-arrival rules. It is
run by hand with SymbiYosys and is not part of CI. Every task must end in PASS, so a failed, stopped or
undecided task fails the target.

Set-up
~~~~~~

* Lines A, B and R are on ports 0, 1 and 2. Numbers are 8 bits wide and a packet announces one to three
  messages. Count 0 makes a PKT a heartbeat. REFUSED events are free.
* The window is 2, 3 or 4, and each of ``REORDER_TO``, ``RECOVER_TO`` and ``DRAIN_TO`` is 0 or 1 ns, fixed
  for a run. ``now`` grows by 0 to 3 ``tq`` a cycle, so a 1 ns timeout can expire two cycles after its hole
  opens. ``SILENCE_TO`` is 0, so a previous-session event takes its session back at once.
* Session 1 keeps its numbers in 16 to 31 and session 2 in 0 to 15, and the session of a packet follows from
  its first number. Session 1 starts first, and a change to session 2 starts at ``START_SEQ`` = 1. The two
  sessions never share a number and nothing wraps.
* Every line sends PKT, MSG in index order and END, may end a packet early, and starts at most once every
  three cycles, as the specification requires (section "Line selection"). Packet times are zero.
* The head cell of a packet holds its first number and count, so an outcome names its packet. Copies on A
  and B share a cell, which the checks allow because they read only the number range.
* The outcome port may stall only while at most one ended packet is owed its outcome.
* The index and the coverage list have 8 entries instead of 80. A start beyond the index is a reorder drop,
  which the rules allow for any index size, and ``a_list_room`` fails if the list ever lacks a free entry.
* The tasks ``bmc``, ``joins``, ``past`` and ``cover`` start every register at zero and hold reset for one
  cycle. The task ``reset1`` starts every register at any value and holds reset for one cycle.
* Feed disable, the skew samples, the counters, packet times and the record fields other than the range and
  reason are left to the simulations.

A run is the range an outcome with a count above 0 streams (first index and count). A number is received
when its message gets DELIVER or HELD, and joined when that message is on line A or B. Runs and lost records
leave on separate ports with no bound between them, so a number is checked for completeness only once both
the runs and the lost records of its session have passed it. A run is checked against the verdicts given by
the cycle in which it is taken. The specification does not order an outcome after its messages' verdicts,
so a release sooner than ``ATK_SEQ_LAT`` cycles after the last MSG would fire ``a_stream_received`` without
a fault. The design releases later than that.

.. list-table::
   :header-rows: 1

   * - assertion
     - fails when
   * - ``a_stream_once``
     - a run holds a number that an earlier run holds
   * - ``a_stream_order``
     - a run does not start above the previous run of its session
   * - ``a_stream_not_lost``, ``a_lost_not_streamed``
     - a run holds a number of a lost record, or a lost record a streamed number
   * - ``a_stream_received``
     - a run holds a number that no line has received
   * - ``a_run_shape``
     - a run ends past its packet's announced count
   * - ``a_gap_flag``
     - a run skips numbers of its session without ``ATK_PO_GAP``
   * - ``a_lost_once``, ``a_lost_order``
     - a lost record overlaps an earlier one or does not start above the previous one of its session
   * - ``a_lost_shape``
     - a lost record ends below its first number, above 31 or in the other session
   * - ``a_lost_not_received``, ``a_receive_not_lost``
     - a lost record holds a received number, or a lost number is received later
   * - ``a_settled``
     - a number below both the end of the last run and the end of the last lost record of its session is
       neither streamed nor lost
   * - ``a_join_once``, ``a_receive_once``
     - a number is joined twice, or received twice
   * - ``a_verdict_delay``
     - a verdict does not come exactly ``ATK_SEQ_LAT`` cycles after its MSG
   * - ``a_quiet``
     - a verdict, outcome or record leaves before any event has come
   * - ``a_outcome_due``
     - an outcome leaves with no admitted packet waiting for one
   * - ``a_list_room``, ``a_hole_room``
     - the coverage list has no free entry for a new interval, or the hole queue takes a push while full

Tasks
~~~~~

The bounded tasks flatten the design, map it to gates, turn every undefined bit into a free input and run
ABC's ``bmc3`` after ``scorr`` and ``dc2``. The ``cover`` and ``reset1`` tasks run on the word-level model
with Yices. A depth of N checks steps 0 to N-1, where step 0 is the reset cycle and the first event can
come in step 2.

.. list-table::
   :header-rows: 1

   * - task
     - start
     - what it leaves out
     - depth
   * - ``bmc``
     - zero, one reset cycle
     - the verdict properties
     - 20
   * - ``joins``
     - zero, one reset cycle
     - the stream and loss properties
     - 14
   * - ``past``
     - zero, one reset cycle
     - the verdict properties, two starts in one cycle, and a REFUSED event in the cycle of an earlier
       line's start or in the two cycles after any start (the triggers of faults that ``bmc`` met first)
     - 24
   * - ``reset1``
     - any value, one reset cycle
     - nothing
     - 8
   * - ``cover``
     - zero, one reset cycle
     - nothing
     - 30

The ``past`` task is not in ``make formal-sequencer`` and is run as ``make formal-sequencer-past``. With
both property groups in one task the solver took 36 s for step 9 and more than ten times as long for each
later step, so the groups are split. The ``reset1`` and ``cover`` tasks hold both.

The steps are those of the ``cover`` run on da12fec.

.. list-table::
   :header-rows: 1

   * - cover
     - behaviour
     - step
   * - ``c_three_starts``
     - A, B and R start packets in one cycle
     - 3
   * - ``c_copy``
     - a line starts a packet whose first number another line's open packet has
     - 4
   * - ``c_session_change``
     - a context of session 2 opens
     - 5
   * - ``c_reorder_drop``, ``c_gap``
     - a reorder-drop record, and a gap record
     - 12
   * - ``c_takeback``
     - a context of session 1 opens after one of session 2, at its saved expected number
     - 13
   * - ``c_lost_quota``
     - a lost record from a REFUSED event
     - 13
   * - ``c_run``, ``c_recovery_run``
     - a run, and a run of a recovery packet
     - 15
   * - ``c_window_full``, ``c_lost_timeout``, ``c_lost_immediate``
     - a lost record with the window reason, after both timeouts, and with both timeouts zero
     - 16
   * - ``c_release``
     - a run of a held packet
     - 16
   * - ``c_lost_session``
     - a lost record of a flush
     - 17

The first run leaves in step 15, so ``bmc`` at depth 20 checks the runs of its last five steps only. A run
of session 2 and a run after a takeback were not reached by step 21 in an earlier cover run of one hour on
189f979, so the stream properties are not checked across a session change.

Runs
~~~~

We ran the tasks one or two at a time on a shared machine whose load stayed between 40 and 60 on 8 cores, so
the wall times are several times the process times. The model build (elaboration, mapping and the AIG) takes
10 to 15 minutes of each bounded task at that load. The sequencer is named by the commit it was taken from.

.. list-table::
   :header-rows: 1

   * - task
     - sequencer
     - depth
     - result
     - wall time
     - process time
   * - ``reset1``
     - 189f979
     - 8
     - fail in step 4 on ``a_verdict_delay``
     - 1 min 10 s
     - not kept
   * - ``quota`` of the earlier harness (stream and loss properties, REFUSED events free)
     - 189f979
     - 18
     - fail in step 16 on ``a_lost_not_received``
     - 41 min 39 s
     - 8 min 21 s
   * - ``stream`` of the earlier harness
     - 189f979
     - 20
     - stopped by us after 23 min, no result
     - 23 min
     - not kept
   * - ``cover``, with runs of session 2 and after a takeback as its session covers
     - 189f979
     - 36
     - stopped by the one-hour limit in step 21, 12 of 14 covers reached
     - 60 min
     - not kept
   * - ``bmc`` with both property groups
     - 88d3f23
     - 20
     - stopped by us after steps 0 to 9 passed
     - 27 min
     - not kept
   * - ``reset1``
     - 88d3f23
     - 8
     - pass
     - 3 min 46 s
     - 42 s
   * - ``reset1``
     - a68148d
     - 8
     - pass
     - 2 min 23 s
     - 46 s
   * - ``cover``
     - a68148d
     - 30
     - pass, every cover reached by step 19
     - 19 min 22 s
     - 6 min 35 s
   * - ``bmc``
     - a68148d
     - 20
     - fail in step 16 on ``a_lost_not_received``
     - 32 min 12 s
     - 12 min 21 s
   * - ``joins``
     - a68148d
     - 14
     - stopped by the one-hour limit in step 11, steps 0 to 10 pass (392 s of solver time for step 10)
     - 60 min
     - not kept
   * - ``reset1``
     - 2534cec
     - 8
     - pass
     - 5 min 51 s
     - 51 s
   * - ``bmc``
     - 2534cec
     - 20
     - stopped by us in step 13, steps 0 to 12 pass
     - 45 min
     - not kept
   * - ``past``
     - 2534cec
     - 20
     - stopped by us in step 16, steps 0 to 15 pass
     - 45 min
     - not kept
   * - ``reset1``
     - da12fec
     - 8
     - pass
     - 1 min 23 s
     - 50 s
   * - ``cover``
     - da12fec
     - 30
     - pass, every cover reached by step 17
     - 6 min 14 s
     - 4 min 33 s
   * - ``bmc``
     - da12fec
     - 20
     - stopped by a SIGTERM in step 14, steps 0 to 13 pass (1,406 s of solver time for step 13)
     - 2 h 3 min
     - 1 h 51 min
   * - ``joins``
     - da12fec
     - 14
     - stopped by a SIGTERM in step 11, steps 0 to 10 pass (333 s of solver time for step 10)
     - 2 h 3 min
     - 1 h 51 min

So on a68148d the stream and loss properties hold through step 15, which is before the first run can leave,
and the verdict properties through step 10. On 2534cec, which carries the fixes for the faults below, the
stream and loss properties hold through step 12 with REFUSED events free and through step 15 without the
REFUSED race, and ``bmc`` had not yet reached step 16, where it failed on a68148d. No task has an unbounded result. Induction was not tried,
because it needs invariants that tie the index, the coverage list and the harness's shadow state together,
which we have not written.

On da12fec, the sequencer with the window unit, the four tasks of ``make formal-sequencer`` ran at once at
a load of 18 to 33, and the model build took 5 minutes of each bounded task. That sequencer does not
elaborate as committed (see Faults found), so the tasks ran from a copy of ``sequencer.sby`` whose
``read_slang`` lines add ``--allow-use-before-declare``, with the RTL and the harness unchanged. ``bmc``
and ``joins`` had a limit of 9,400 s instead of 3,600 s.

* ``reset1`` and ``cover`` pass, and every cover is reached two steps sooner than on a68148d.
* ``bmc`` and ``joins`` found no counterexample. We stopped both after 2 h 3 min, before their limit, to free
  the machine for later runs. ``bmc`` had passed steps 0 to 13, one step more than on 2534cec and still
  short of the first run in step 15, and ``joins`` steps 0 to 10, as on a68148d.
* ``past`` was not run on da12fec.

Later runs, with the declaration moved and the committed ``sequencer.sby``, at a load of about 30:

* On 6884f79 (the window unit's slot hand-over, the hole timer on the window unit's entries and the slots
  freed by a loss over L's run), ``reset1`` passes (2 min 42 s, 48 s of process time) and ``cover`` passes
  with every cover reached by step 17, at the steps of the table above (18 min 24 s, 4 min 44 s).
* On 2f536fb (the hole timer on the window unit's entries, before the slots freed by a loss over L's run),
  ``bmc`` and ``joins`` ran with a limit of 9,000 s. We stopped both after 1 h 37 min (20 minutes of it the
  model build), to free the machine. ``bmc`` had passed steps 0 to 12 and ``joins`` steps 0 to 10, with no
  counterexample.
* The last two changes of the window unit (a slot removed by a pass counts once above L's run, and the
  heirs of that count in a block of their own) have had no proof run. ``past`` has not run on any of these.

Only ``reset1`` and ``cover`` reach their depth, so ``make formal-sequencer`` still fails.

Faults found
~~~~~~~~~~~~

* Declaration order, da12fec. ``atk_seq_index.v`` read ``young_now`` on lines 171 and 172 and declared it
  on line 488, with the scan age registers. The language requires the declaration first, so ``read_slang``
  stopped with two errors and no task elaborated, and the slang step of ``make lint`` failed on the same
  lines. The declaration now comes before the first use.
* One-cycle reset, 189f979. ``reset1`` failed in step 4 on ``a_verdict_delay``. The session unit's decoded
  MSG register took a MSG that the lines unit's event register held from before the reset, in the reset
  cycle itself, and a verdict left three cycles later with no MSG. With the session and release units'
  reset groups of ee7fa2b the task passes at depth 8.
* REFUSED events, 189f979 and a68148d. On 189f979 the ``quota`` task failed in step 16 on
  ``a_lost_not_received``. B's REFUSED in step 5 found no entry (A's 18 and R's 21-23 had ended without a
  message and been freed in step 3), and R's 20 started in the same cycle on a later line, so it should have
  no effect. The design declared 18-20 lost, ending below the freed entry's first number, and R's 20 was
  received inside it. On a68148d ``bmc`` fails in step 16 on the same assertion. A's 18 starts in step 5
  beside B's REFUSED, so L is 18 and only 17 should be declared lost. The design declared 17-23, missing
  A's start and running past R's arriving 23-24 into 23, which R had received in step 4. The ``past`` task
  keeps REFUSED events away from starts to look beyond this fault.
* A later line's start against an earlier line's window-full loss in the same cycle, 189f979. The
  earlier session's ``stream`` task failed in step 16 on this race (A's 30 declares 17-28 lost and R's 24 in
  the same cycle still gets DELIVER). We did not rerun that task. The order checker shows the same race in
  ``nowindow_timeouts_s1`` (cycles 12181 and 12591) and ``exact_w1_s1`` (cycle 29256), where B's or R's
  first message gets DELIVER and then lies in A's lost record. On 88d3f23 neither case fires it.

Checker in simulation
~~~~~~~~~~~~~~~~~~~~~

``atk_seq_order_chk`` holds the same stream, loss and join properties as concurrent assertions and is bound
to every sequencer in ``test-sequencer``, ``test-seq_random``, ``known-seq_random`` and every top-level
scenario, where a firing assertion fails the run. It differs from the proof in these points:

* Numbers are kept as distances from the expected number at which their session started, modulo
  2^``SEQ_W``, in up to four session slots. A takeback keeps the slot, and a session that starts afresh
  clears it.
* A lost record belongs to the session that was releasing when its loss was made, read from the session
  unit.
* At the end of a run it prints the runs, lost records and received messages it checked for each feed.

With it, ``test-sequencer`` (39 runs, 6 lost records, 114 received messages) and ``test-seq_random`` (7,261
runs, 824 lost records, 17,971 received messages, with the cases that have left the known list) pass on
2534cec. In ``known-seq_random`` it fires on
189f979 in ``exact_w1_s1``, ``race_w1_s2`` and ``nowindow_timeouts_s1``. The last compares no verdicts and
passes its own checks, so only the checker shows its fault there. On 88d3f23 it fires in ``race_w1_s2``
alone, on overlapping gap and lost records that start at 100741 (one ends at 2^33 + 100737), and on
a68148d it fires in none of the 41 cases. On 2534cec the known list is empty. At the top level ``smoke``, ``session`` and
``ro_session_two_holes`` pass with it on 189f979, ``ro_t4_straddle`` on 88d3f23, and ``refusal`` and
``ro_flush_window_full`` on 2534cec. ``ro_random_4`` fails
on 189f979 on its known record and counter mismatches, and the checker does not fire. No other scenario
has run with it.

Top-level verification
----------------------

We verify the whole block against a transaction-level model in Python that was written from the
specification alone. Each test is a scenario in ``dv/tests/cases/`` (YAML, or Python for generated
traffic). The scenario runner builds a pcap from it with scapy, checks the header fields of every frame
with tshark, runs the model on the frames read back from the pcap, writes the testbench input files and
runs the simulation. A run passes only when the testbench prints ``PASS`` and every comparison below
agrees.

Flow
~~~~

* The pcap record times only give the file order. Each frame's sof (Q48.16) and port are kept in the side
  file ``stimulus.json`` that the generator writes next to the pcap.
* The runner computes a line-rate schedule per port (0.32 ns a byte at 25GbE, 0.8 ns at 10GbE, 20 bytes of
  preamble and gap a frame, 2.6042 ns clock). A frame starts at its sof offset from the first frame of the
  run, or later when the line is still busy. The MAC models present each beat no earlier than its
  scheduled cycle and hold it while ``tready`` is low.
* The sequencers' work is ordered by the port cycle of each event, as the specification times it (see
  Port event cycles). The banks' work is ordered by the cycle of each message's last byte, ports in
  ascending order within a cycle, which is exact only up to the pipeline, so tests keep copies of one key
  at least a few cycles apart unless a tie is the point of the test.
* Generated pcaps and every other file of a run stay in ``build/dv/run/<name>/``.

Port event cycles
~~~~~~~~~~~~~~~~~

The specification decides verdicts, starts and same-cycle races by the port cycle of each event, and does
not fix how long a port takes from the wire to its events. A port's PKT waits for its admission response,
and the allocator serves the ports one a cycle in turn, so the latency depends on the other ports' traffic.
Two copies sent at the same time on two ports are therefore admitted a cycle apart, and their messages can
meet in one cycle only where the two ports walk them with different beat boundaries.

The model therefore takes its event cycles from the simulation. A monitor bound to every port logs each
event on its bus, and after the simulation the runner gives every event of the final phase to its frame:

- A PKT or REFUSED event goes to the next frame of its port with the same feed, line, first number and
  heartbeat flag. An event that matches no frame fails the run.
- MSG and END events go to the oldest open packet of their port, feed and line. MSG indices must come in
  order, and END must carry every valid message or, for a packet abandoned before its first message, none.
- A port sends at most one event a cycle, a packet's first MSG comes at least one cycle after its PKT, and
  no MSG comes before the cycle in which the beat holding its last byte was scheduled.
- An admitted packet or heartbeat of the model that has no event fails the run.

The model then runs again with these cycles, and every sequencer result (verdict, join, outcome, record
and skew sample) is compared with it. When its streams or its host commands differ from the ones the
testbench was given, the simulation runs again with the new files, and its event logs must repeat the
first run's exactly. Event latency is checked at the top level only by the bounds above. The admission
bounds of the packet buffer are not visible in the event log and are left to the buffer's own tests.
A scenario can ask for ``same_cycle_messages``, the least number of sequence numbers of a feed whose A and
B messages reached the sequencer in one cycle, and the run fails below it.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - output
     - how it is checked
   * - ``m_axis`` of every feed
     - Beat by beat in the testbench against the model's streams (data under ``tkeep``, ``tkeep``,
       ``tlast``, and ``tuser[34:0]`` on the first beat). Sinks stall at random (20% by default). The
       runner also rebuilds both sides as packets and names the first one that differs.
   * - records
     - Every record of all four rings is compared with the model in every field its kind defines, and
       WRITTEN and DROPPED of every ring with the model's prediction of which records each ring takes
       (see Ring comparison).
   * - counters
     - After a snapshot, once STATUS.SNAPSHOT_PENDING reads 0, every port, feed, bank and ring counter
       is read. The model predicts the port counters, DELIVERED, DUPLICATE, GAPS, LOST, STALE,
       SESSIONS, SKEW and OUT_PACKETS per feed, the bank counters except STATS_HOLD, and WRITTEN and
       DROPPED per ring. A scenario can add FILTERED of ring 0.
   * - histograms
     - All 68 words (bins, count, minimum, maximum, sum) of every mapped join histogram and of the skew
       histogram of every enabled feed, unless the scenario names the histograms it reads.
   * - interfaces
     - ``m_axis`` and ``m_axi`` write data hold while stalled, bursts are INCR of 16 bytes, at most 16 beats,
       ID 0, never across 4 KB, ``wlast`` on the last beat, AXI4-Lite responses OKAY unless a test expects an
       error. Nothing leaves the block before traffic starts.
   * - ``tready``
     - Every cycle with ``tvalid`` high and ``tready`` low after initialization fails the run, unless the
       scenario allows it. Cycles with ``tready`` low are also reported.
   * - progress
     - A cycle watchdog (2,000,000 cycles by default), and every MAC must have sent its last frame.
   * - resets
     - No transfer on ``s_axis`` or ``m_axis`` while ``rst`` is high, and none on ``m_axi`` while ``axi_rst``
       is high. Scenarios with ``reset_levels`` also require the ready and valid levels of the specification
       during each reset.
   * - buffer cells
     - After the drain the testbench reads FREE_CELLS and the CELLS register of every feed. FREE_CELLS
       must equal NUM_CELLS of the build (1,024 or 256) and every CELLS must be 0, in every scenario. A
       run without this report fails.
   * - bound checkers
     - Every checker of ``dv/checkers/`` is bound (below). A checker message or a non-zero simulator exit
       fails the run, whatever the testbench printed.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks
     - review finding
   * - ``smoke``
     - Two feeds, A on port 0 and B on port 1, one two-member domain, eight packets. B trails A on one
       feed and leads on the other. One key is repeated from the same feed and then sent once more alone.
     - Deduplication, skew samples, matches, a join duplicate, completion, an unmatched record at the end,
       output streams, counters.
     -
   * - ``headers``
     - Zero, one and two VLAN tags (0x8100 and 0x88A8 outer), IP options, Ethernet padding, short and long
       messages. Then one frame of every class: not IPv4, not UDP, three tags, bad checksum, IP version 6,
       IHL 4, fragment, UDP length mismatch, payload under 20 bytes, group miss, misrouted, a frame cut
       mid-message, a message overrunning the payload, count above and count below the messages present.
     - Every class is dropped and counted as the specification says. Truncated packets keep their
       released messages and the rest becomes a gap.
     - R4
   * - ``ab_zero_skew_vlan``
     - A with one VLAN tag and B untagged at the same sof, so message ends alternate between the lines.
       A third feed carries the same keys later.
     - Each packet is delivered whole from one line, the stream has no repeat or omission, join records
       match the model.
     - R5
   * - ``three_feed``
     - A three-member domain (slots 0, 1 and 3) with a repeat from one feed and a key that never
       completes, and a two-member domain with a delay threshold of 1 us.
     - Matches, duplicates, completion only at the full member set, threshold filtering.
     - R11 (ordinary order only)
   * - ``window_edge``
     - Copies 1000 ns apart with a window of 4000 tq, then 1000.25 ns and 999.75 ns.
     - The inclusive boundary matches. Past it, the stored entry is aged inline and the arrival inserted.
     -
   * - ``wrap``
     - The first sof after reset is 2 us below 2^64, and matches straddle the wrap.
     - Modular message times and delays, no early age or loss.
     - R2
   * - ``tick_fast``
     - TICK set 1% fast, 200 us of traffic with a frame every 2 us, copies 4.5 us apart in a 5 us window.
     - Every copy still matches, so block time does not drift past the aging guard.
     - R1
   * - ``heartbeat``
     - Packets 5 and 6 are lost on both lines, a heartbeat names 7, then 28 us of idle and another
       heartbeat.
     - One gap and one lost record for 5 to 6, declared at the heartbeat, and the gap marker on packet 7.
     -
   * - ``session``
     - Two session changes, the second opening with a gap, and a stale packet of the old session on B.
     - SESSIONS, STALE, expected restarts at START_SEQ, lost range of a new session.
     - R7 (zero window only)
   * - ``ring_full``
     - Forty matches into a match ring of sixteen records whose consumer stands still, with AW and W
       ready 40% of cycles and responses up to 200 cycles late. In the quiet gap the host frees eight
       slots, and sixteen more matches follow. Feed 2 on port 5 sends every other number, one packet
       refused by its admission quota and keys that never match, with a gap and lost ring of sixteen.
     - No slot is written before the host has read it. Ring 0 takes the first 16 matches and, after
       the move, the first 8 of the last 16 (WRITTEN 24, DROPPED 32). Feed 2's twelve holes fill a gap
       and lost ring of sixteen, which takes the first eight holes' records in order. Its unmatched
       records and its refusal land on rings 1 and 3.
     - R9
   * - ``ring_wrap``
     - A hundred matches, five a packet, through a match ring of sixteen records that starts 256
       bytes below a 4 KB boundary. The host follows the producer with the consumer index.
     - Every record lands in its producer slot and never over an unread one, all hundred equal the
       model, WRITTEN 100 and DROPPED 0.
     - R9
   * - ``axi_error``
     - An error response on the third burst. In the quiet gap the host restarts the ring, and 24 more
       matches follow. While ring 0 is stopped, feed 2 makes unmatched, gap, lost and refusal records.
     - The ring stops, STATUS.ERROR and IRQ_CAUSE are set. The records of the bursts before the error
       are the first ones the model makes, every other record up to the restart is dropped, and after
       the restart every match lands from the producer on. Rings 1 to 3 carry on and take every record.
     -
   * - ``filter_threshold``
     - Thresholds of 4000 tq (delays 2 and 1 tq below it, at it and 1 tq above), 0 and 0xFFFFFFFF.
       Keys of the last domain that never match.
     - Matches at or above the threshold pass, FILTERED counts the others, and unmatched records pass
       unfiltered.
     -
   * - ``filter_sampling``
     - SAMPLE_K 0, 2 and 31 with no match above the threshold, SAMPLE_K 1 with a threshold. In one
       domain two ports send matches that banks 5 and 2 decide in the same cycles, with SAMPLE_K 1.
       In a quiet gap the host disables the SAMPLE_K 2 domain and enables it again, and six more
       matches follow.
     - Exactly the records the model samples pass and FILTERED is exact. Records of one cycle are
       numbered in bank order, so only the bank-2 records pass. The bank logs must show all 16 pairs
       in the same cycle. The restarted sampler takes the first and fifth of the six matches.
     -
   * - ``snapshot_traffic``
     - Two bursts of 480 matched keys 34 us apart, with malformed frames among them. Two snapshots in
       each burst and one in the gap, three of them with CLEAR, each followed by reads of every
       counter and every word of the join histogram. Snapshots are at least 7,000 cycles apart, so
       no swap waits for a scrub.
     - Counter totals never fall or pass the model's, the snapshot in the gap equals the model run on
       the first burst, and the clearing snapshots plus the last one add up to the model's totals.
       The histogram periods add up to the model's histogram, so no sample is lost or counted twice
       across a swap.
     -
   * - ``snapshot_scrub``
     - Four bursts of matched keys. The first snapshot comes in a gap and its reads overlap the
       second burst. The second TAKE is written 3,700 cycles after the first swap, while the
       statistics unit still scrubs, and a TAKE with CLEAR joins it 400 cycles later. The third burst
       follows these writes, and no frame comes from cycle 8,700 until after the scrub. Only the join
       histogram is read, so that the reads of the first snapshot end before the second write.
     - SNAPSHOT_PENDING reads 0 after the first write and 1 after the second. Both snapshots equal the
       model run on the frames before their cuts, in every counter and in every word of their
       histogram periods, and so does the period of the final snapshot. The joined writes count as one
       snapshot with CLEAR, and the third burst moves counters and join samples after the second
       write, so a snapshot taken at the write and not at the swap would fail.
     -
   * - ``hist_two_lanes``
     - Join samples of one histogram through both lanes, the smallest delay in lane 1 and the
       largest in lane 0, the reverse in a second histogram, one lane only in two more. Skews of both
       signs on a feed of each lane.
     - Every word of every histogram equals the model.
     - R10
   * - ``hist_back_to_back``
     - 2,400 late copies on four ports at line rate, all hashing to even banks, 600 us after their
       first copies, into one histogram. The threshold filters every match.
     - Lane 0 updates the histogram in back-to-back cycles and its sum passes 2^32. Every word equals
       the model. ``tready`` may fall, because the banks are held back.
     - R13
   * - ``hist_peak_lane``
     - Four ports in lockstep whose keys hash to banks 0, 2, 4 and 6, 512 matches into two
       histograms. The threshold filters every match, because four banks make more records than
       the record writer merges.
     - The bank logs show at least 16 cycles with four lane-0 matches. Every histogram word equals
       the model, so no sample was lost, and FILTERED is 512.
     - R14
   * - ``csr_first_cycle``
     - A reset, then a write and a read of SCRATCH offered together in the first cycle after it, then
       the smoke traffic.
     - The write is taken in that cycle and answered first, and the read returns the written value.
     -
   * - ``refusal``
     - A packet of three cells on a feed whose admission quota is two cells, between two small packets.
     - The packet is refused whole with a refusal record (quota flag) on the overflow ring, releases no
       message, and its numbers become a gap.
     -
   * - ``reset_mid``
     - The smoke traffic, reset 900 cycles in, then an ID read in the first cycle after reset, a heartbeat
       waiting on ``tready`` from that cycle, sinks and host memory ready from that cycle, and the smoke
       traffic again.
     - Everything after the reset matches the model of the second run alone.
     -
   * - ``reset_core_alone``
     - Frames on all eight ports, matches of one domain into ring 0. ``rst`` alone for 32 cycles inside a
       write burst, with ``axi_rst`` and the host memory running, then a heartbeat on every port from before
       the end of reset and new traffic 40 us later.
     - The rules of ``rst`` alone (below). After initialization streams, records and counters equal the
       model of the second run alone, and ring producers equal the memory log.
     - S6
   * - ``reset_axi_alone``
     - The same traffic in one run, ``axi_rst`` alone for 8 cycles inside a write burst, then a restart of
       ring 0 while traffic goes on. The memory is ready 90% of cycles and answers up to 16 cycles late.
     - The rules of ``axi_rst`` alone (below). ``tready`` never falls, streams and all other counters equal
       the model. Ring 0 holds the model's first records up to the producer at the reset and every
       record made after the restart.
     - S6
   * - ``smoke_small``
     - The smoke scenario on the small build.
     - As smoke, with 64-bit streams.
     -
   * - ``throughput``
     - Eight ports at line rate, 200,000 messages of 24 bytes, 53 a packet, uniformly random keys, two
       joined copies of each on two feeds of one domain (skews 0.3 to 1.5 us).
     - ``tready`` never falls and nothing is dropped. Every match record of domain 3 (all its matches pass
       the threshold) equals the model, and the histogram totals of all four domains equal the model's.
       The latency of every match (late copy's last beat to the bank's match record) is measured.
     - R4, R12, R14

Host steps during traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

Some scenarios need the host to act while frames flow. ``during`` lists steps at traffic cycles,
counted from traffic start as the MAC models count them:

* ``snapshot`` writes SNAPSHOT (TAKE, and CLEAR when asked), polls STATUS until SNAPSHOT_PENDING
  reads 0, reads the number of snapshots taken and then every counter shadow, and with ``hists``
  every word of every compared histogram. With ``join_after`` the first write is a TAKE alone,
  STATUS is read once, and the TAKE with CLEAR follows the given number of cycles later.
* ``consume`` follows a ring's producer index with its consumer index until a given cycle.
* ``cells`` reads CELLS and then CELLS_PEAK of the feed that ``cell_checks`` names.
* Any other command takes an address and data. ``write_mark`` is a register write that is also
  logged in the memory log, so its order against the write beats is kept.

The model places a message to the cycle of its last byte, and not a counter pulse to the cycle, so
snapshots under traffic cannot be checked with the exact cycle rule. We check what the rule implies
instead. Totals never fall and never pass the model's final count, a snapshot in a gap without traffic
equals the model run on the frames before the gap, and the counts of the clearing snapshots plus the
last snapshot add up to the model's totals. Each snapshot also swaps the histograms and so ends a
period. The periods read after each snapshot and at the end must add up to the model's histogram:
counts, bins and sums add, and the minimum and maximum are taken over the periods with samples.

Every snapshot step must count once in the SNAPSHOT register, and a step can require SNAPSHOT_PENDING
to read 1 or 0 right after its write. A quiet step is cut at its cycle or at ``quiet_from``, and no
frame may have a beat between the cut and the poll that saw the bit clear. When every step so far was
quiet and read the histograms, each period must equal the model's samples between two cuts, and the
final period the samples after the last cut. A step with ``quiet_from`` must also see counters and
join samples move between its write and the cut, because otherwise a snapshot taken at the write
could not be told from one taken at the swap. A scenario can limit the histograms read at every
snapshot with ``hists``.

``first_access`` resets the block and offers a write and a read of one register together in the
first cycle after reset. The write must be taken in that cycle and answered first, so the read
returns the written value.

``coincidence`` checks that the stimulus reached its point. The decision logs of the banks must show
enough cycles in which a number of the named banks decided a match together. It is a coverage check
and predicts no value.

The model numbers the join operations of one cycle in bank order, as the match filter's samplers do.
A domain that the host disables and enables again during traffic is listed with its traffic cycle in
the configuration's ``sampler_restarts``, and the model restarts that domain's sampler there.

The scenarios from ``ring_full`` to ``csr_first_cycle`` in the table above ran in the simulator with
seeds 1 and 2, and all passed. With the ring comparison of every record (Ring comparison), every
scenario of ``TOP_SCENARIOS`` and ``test-throughput`` passed with seed 1, the scenarios of
``TOP_KNOWN_FAIL`` failed on their listed differences, and ``ring_full``, ``ring_wrap``, ``axi_error``
and ``reset_axi_alone`` passed with seed 2 as well.

In simulation, two ports offered identical frames in the same cycle sent their first messages to the
banks a cycle apart, because admission takes the ports one at a time. Cases that need matches in one
cycle therefore open each packet with a long message without a template, after which both walkers
follow the arrival of the messages.

Ring comparison
~~~~~~~~~~~~~~~

The runner replays the memory log in order, as the host sees it, for every scenario. A burst
answered OKAY takes its records at the producer index. An error response stops its ring, and so
does a reset of the AXI stage alone for every ring with a burst issued and not answered (the memory
model logs each address handshake, and the address still waiting at the reset). A response the
memory gave in the last cycle before ``axi_rst`` rose fails its burst as the specification says, so
the host view leaves its records out although the memory holds them. Responses to later bursts of a
stopped ring move nothing, and a RESTART write logged with ``write_mark`` starts the ring again. Every record must land in the slot of its producer index, and never in a slot that the host
had not read when the burst's first beat was written.

The model then predicts what each ring takes. It places each record at the cycle of the message or
event that makes it and runs the acceptance rule of the specification over them in that order: the
ring's enable, ``reserve - consumer < size`` with the consumer writes from the memory log, and for
each stop the producer at the stop from the host view, since the split into bursts is the DMA's
choice. Records accepted before a stop are written up to that producer, and every other record up to
the restart is dropped. The restart sets the reserve index back to the producer. A scenario can
declare that the host consumer keeps up (``ring_rules``, ``consumer: follows``), and must declare
each stop at ``axi_rst`` that it expects.

The model knows the order of records only to within a few cycles, and the cycle at which a record
reaches the ring only to within its path. A bank's record comes 12 to 64 cycles after the model's
cycle (banks decided 17 to 27 cycles after it in simulation), and a sequencer's from 16 cycles
before it, because the sequencer decides a packet at its header. A record can therefore be open
(written or dropped) in four places, and the count it leaves open is bounded:

* at the last free slot of a full ring or at the producer of a stop, among records made within 4
  cycles of each other;
* near a consumer write, when the record is made from 64 cycles before to 8 cycles after it;
* near a restart, in the same window;
* where the ring's DMA queue of 16 records may be full. Every record the ring accepted left the
  queue in a burst, and the memory log gives each burst's address cycle and data. The runner bounds
  the queue from above by the records of later bursts that may already have arrived, each from the
  earliest cycle it can. The queue fills when the records come about as fast as the memory takes
  them and four bursts wait on slow responses. ``reset_axi_alone`` with seed 2, with the memory
  ready 70% of cycles and answering up to 40 cycles late, dropped a match this way, so that
  scenario now runs with 90% and 16 cycles.

The sweeper's records are placed at the cycle their entry becomes due, and may come as late as two
full rounds of sweeper slots after it. The model fires a reorder timeout at its next event, so a
record made by a timeout is placed anywhere from the event before. The model has no source FIFOs, so
scenarios keep each source's records apart, and a record dropped at a full source FIFO fails the
comparison as a missing record.

.. list-table::
   :header-rows: 1

   * - ring
     - comparison rule
   * - 0, matches
     - Multiset of whole records over kind, flags, both feeds, domain, mask, fingerprint, first time,
       delay and shift. Banks decide in parallel, so the order across banks is free, and the model's
       order within a bank follows its arrival estimate.
   * - 1, unmatched
     - Multiset over kind, flags, feed, domain, mask, fingerprint, first time and age. An inline
       record has its exact age (the operation's time less the entry's). The sweeper's visit is not
       modelled, so a sweeper record must have the inline flag clear and an age above the domain's
       window plus the aging guard (below 2^31). When a hit outside the window comes within 64 cycles
       and the message's wire time of that limit, the sweeper may take the entry first, and either
       form is accepted.
   * - 2, gap and lost
     - Each feed's records in the order the model makes them, since one sequencer's records leave in
       order. The order across feeds is free. Every field of the specification's record table is
       compared: feed, line, port, first and last number, reason and event time.
   * - 3, overflow
     - Reorder drops of each feed and refusals of each port in order, evicted records as a multiset.
       A refusal record is compared whole, every bit outside its fields zero. An evicted record has
       its exact age.

A written record that differs is shown beside the nearest missing model record with each differing
field. WRITTEN must equal the records in the host view, which must lie within the model's bound,
and DROPPED the rest of the model's records. A scenario that reads the producers compares them with
the host view.

Measured targets
~~~~~~~~~~~~~~~~

The targets are measured by the throughput test. The latency uses a monitor bound to ``atk_join_bank``
that logs the cycle of every match record, and the MAC schedule gives the cycle of the late copy's last
beat, so a figure can be off by one cycle. The run was made in the team simulator with the command of the
next section and ``--sim-cmd``.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - result
   * - throughput
     - 200,000 messages, 7,548 frames at line rate on all eight ports, 208,214 cycles
     - ``tready`` never fell, no message or record was dropped, every port, feed, bank and ring counter
       equals the model
   * - delay accuracy
     - same run
     - all 49,979 match records of domain 3 equal the model (delay, first time, feeds, fingerprint), and every
       word of the four join histograms (200,000 samples) equals the model
   * - latency
     - same run
     - 200,000 matches, median 16 cycles, maximum 27, none over 32

Commands
~~~~~~~~

One scenario::

    build/dv/venv/bin/python dv/tb/run_scenario.py dv/tests/cases/smoke.yaml

``--sim-cmd`` (or the environment variable ``ATK_SIM_CMD``) replaces the built-in Verilator run with
another simulator. The template gets ``{flist}``, ``{seed}`` and ``{build}``, and the runner appends the
plusargs. ``ATK_TP_MESSAGES`` shortens the throughput test, ``--build small`` runs a scenario on the small
build, and ``--compare-only`` compares the logs of the last run again after a model change.

Stalled consumer
----------------

A consumer that holds ``m_axis_tready`` low on one feed must not slow the other feeds, and the join must go
on. The ``stalled_feed`` scenario holds the sink of feed 2 low for 20,000 cycles (52 us) while feeds 0, 1 and 3
run at line rate and feeds 0 and 1 carry the same keys in domain 0.

Stimulus
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - feed
     - ports
     - traffic
     - lane
   * - 0
     - A on 0, B on 1 (B 150 ns behind)
     - 337 packets of 20 messages of 24 bytes, back to back at 25GbE (192.64 ns a frame)
     - 0
   * - 1
     - A on 2, B on 3 (A 120 ns behind)
     - the keys of feed 0, 600 ns later
     - 1
   * - 2
     - A on 4
     - 65 packets of 10 messages (two cells each), one every microsecond, no template
     - 0
   * - 3
     - A on 5
     - as feed 0, own keys, no template
     - 3

Feed 2 shares lane 0 with feed 0, so the test also covers a held feed and a running feed on one lane. The
hold opens 2,000 cycles after traffic starts. About 52 packets (104 cells) of feed 2 wait during the hold.
The output quota of feed 2 is 256 cells, so nothing is dropped and its stream stays exact. The other sinks
are always ready, which is the condition under which the start bound is specified.

Checks
~~~~~~

* Every feed's stream equals the model beat by beat, feed 2 after the release included.
* All 6,740 match records of ring 0 equal the model, and every port, feed, bank and ring counter that the
  model predicts is compared. REFUSED must be 0 on every port and OUT_DROP must be 0 on every feed.
* The hold must have blocked an offered packet, and the window must open and close.
* CELLS of feed 2 is read at cycles 12,000 and 21,700 of the hold. It must rise, and each value must lie
  between the cells of the packets that arrived well inside the hold, less the four output slots that a
  stalled feed may fill (architecture, Reader lane), and the cells of every packet that arrived from 1,000
  cycles before the hold on.
* A snapshot at cycle 23,000, while the backlog of feed 2 drains, reads CELLS and CELLS_PEAK right after
  SNAPSHOT_PENDING clears. The peak must restart below the peak read before it, and not below that count,
  which must be above 0.
* Every CELLS_PEAK read is at least every CELLS read before it since the last snapshot, and it never falls
  between snapshots. After the drain and the final snapshot both registers read 0.
* Start latency of a packet is the first cycle its first beat is offered, minus the later of two cycles:
  the last beat of its earliest copy at the MAC, and the cycle after the previous packet of the feed ended.
  The worst value is printed per feed, over the whole run and over the packets whose reference falls
  inside the hold of another feed.
* A feed other than the held one fails when a packet inside the hold starts more than 324 cycles late. The
  packet buffer promises a start within 300 cycles of completion, and completion follows the last beat at
  the MAC by at most the port's input buffer of 24 beats drained at one beat a cycle.

Measured by ``make test-top-stalled_feed`` (seed 5):

.. list-table::
   :header-rows: 1

   * - feed
     - packets
     - worst start latency, whole run
     - worst start latency during the hold
   * - 0
     - 337
     - 60
     - 42
   * - 1
     - 337
     - 50
     - 41
   * - 3
     - 337
     - 50
     - 42

Runner and testbench additions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``sink_holds`` in a scenario lists holds as feed, ``from_cycle`` (counted from traffic start in each phase)
  and ``cycles``. The runner writes them to ``sinks.hex``, and each sink holds ``tready`` low inside its own
  windows on top of its random stalls.
* ``traffic`` expands compact entries (feed, packets, messages, length, interval, copies) into packets with
  keys of their own. Entries with the same ``keys`` value carry the same keys.
* ``start_bound`` overrides the 324-cycle bound.
* ``cell_checks`` names the feed whose CELLS and CELLS_PEAK are read by the ``cells`` step, by snapshot
  steps with ``cells``, and before and after the final snapshot.
* Every sink logs each packet (first cycle offered, last handshake) and each hold window to ``stream.log``.

Test-plan row
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks
     - review finding
   * - ``stalled_feed``
     - Feeds 0, 1 and 3 at line rate, feeds 0 and 1 joined in one domain, feed 2 at one packet a
       microsecond on the lane of feed 0. The sink of feed 2 holds ``tready`` low for 20,000 cycles.
     - Every stream equals the model, feed 2 after the release included. Join records equal the model.
       No refusal and no output drop. The other feeds start every packet within 324 cycles during the hold.
       CELLS of feed 2 rises through the hold, and CELLS_PEAK holds its peak until a snapshot and then
       restarts from the count of that cycle.
     - R8

Resets of one domain
--------------------

The top-level testbench drives ``axi_rst`` on its own, and the host memory model is reset by ``axi_rst`` only,
as a host interconnect would be. The MAC and sink models follow ``rst``. The older scenarios assert both
resets together. A reset of one domain alone is asserted at a falling edge once the memory has taken the first
beat of a burst and not its last, so it always falls inside a burst. ``axi_rst`` is held past its length until
a port offers a beat.

After each reset a write of SCRATCH and a read are offered together in the first cycle after it. After ``rst``
alone the read is of SCRATCH too. Both the write address and data must be taken in that cycle and the read must
return the new value, because the write goes first after reset. After ``axi_rst`` alone the read is of ID.
At least one port must offer a frame in that cycle too. A write response is offered in that cycle after
``rst`` alone (below), and never after ``axi_rst`` alone, because the memory was reset with it and has nothing
left to answer.

``rst`` alone (``reset_core_alone``):

* The MACs leave reset four cycles ahead of the block, so a first beat waits on ``tready`` while ``rst`` is
  still high and is offered in the first cycle after it.
* The memory counts every burst accepted or presented before ``rst`` rose as old. A beat of an old burst
  presented after that must have ``wstrb`` zero. The beat held when ``rst`` rose and a beat presented in the
  first cycle of the reset keep their strobes, and every other beat has all strobes set. No new address may be presented until every old burst is answered.
* The memory holds its responses while ``rst`` is high and offers them in the first cycle after it. The run
  fails if none was offered there.
* PROD of every ring must equal the records that the memory log shows in bursts answered OKAY after the
  reset, so a late response that moved a producer fails. A match can be dropped at a full source FIFO, and
  the ring comparison decides whether the drops are ones the model allows.

``axi_rst`` alone (``reset_axi_alone``):

* Only ring 0 carries records, so the burst cut by the reset is of ring 0. STATUS.ERROR of ring 0 must read 1
  after the reset, and the ring is then restarted. At the end STATUS.ERROR is 0 and IRQ_CAUSE holds the ring
  error.
* The host view must see ring 0 stop at the reset, and no other ring. Ring 0 must then hold the model's
  first records up to the producer at the reset and every record made after the restart, the records around
  both points open as in Ring comparison. For every ring WRITTEN equals the records in memory and PROD the
  host view's producer, and DROPPED the rest of the model's records.

Checkers at the top level
-------------------------

The file lists of the top-level testbench add every file of ``dv/checkers/``, so each checker is bound by module
name in every scenario and in the throughput run. A changed checker on another branch replaces its file with no
change to the testbench, and a new checker file must be added to both lists. The caller rule of
``atk_rr_arb_chk`` (advance only with a grant) holds at the top level as well, because every caller gates
``advance`` with its arbiter's ``grant_valid``. One change was needed:

* ``atk_ram_1r1w_chk`` and ``atk_ram_1rw_chk`` start on the second clock edge. The wrappers have no reset, and
  the top-level run starts the block from random state, so the FIFO pointers that address them are out of range
  until the first reset edge.

The checkers cost time. On an eight-core machine in the team simulator:

.. list-table::
   :header-rows: 1

   * - run
     - checkers bound
     - without checkers
   * - simulation of the throughput run
     - 175 s
     - 101 s
   * - ``make test-throughput``
     - 3 min 48 s
     - 3 min 38 s
   * - simulations of the 15 passing scenarios, added up
     - 1,795 s
     - 975 s
   * - ``make -j3 test-top``, wall clock
     - 13 min 26 s (with ``reset_core_alone`` and ``reset_axi_alone``)
     - 7 min 35 s (without them)

The top-level scenarios have not been run in Verilator with the checkers bound.

Planted faults
--------------

We measure the strength of the unit tests with one-line faults planted in the RTL. The first 30
lines were drawn by script across the units that have a unit test, 15 on control logic and 15 on
data, in proportion to each unit's share of candidate lines. Each line gets one fault from a fixed
list of operators. The faults are deliberate test bugs and live only in the table
``dv/mutants/mutants.tsv``. Each one is planted in a copy of the RTL and run against the unit's
make target, never switched on in the product.

The table holds 31 rows. Rows that left it, and rows added since the first draw:

.. list-table::
   :header-rows: 1

   * - rows
     - change
     - reason
   * - M02 to M05
     - left the table
     - the sequencer rebuild removed their files and lines
   * - M20
     - left the table
     - the statistics unit's held-snapshot register was removed (the row had been killed)
   * - M33
     - left the table
     - its line was rewritten when R's step moved into the run unit
   * - M31, M32
     - drawn (seed 2)
     - buffer lines, in place of M06 and M08
   * - M34 to M36
     - drawn (seed 3)
     - sequencer lines in place of M02 to M05
   * - M37
     - drawn (seed 4)
     - a sequencer data line in place of M33
   * - M38, M39
     - restored
     - M06 and M08, dropped in error

M06 and M08 had survived when they were dropped, on the ground that their lines had moved out of
``atk_join_bank.v``. A moved line is followed, so both rows were lost without cause. When the
decide and write stages were split into ``atk_join_decide.v``, the default of ``js_slot_next`` moved
there unchanged, and the relocation search in the bank was rewritten to read the stash through the
decide stage's ``stash_entry`` instead of ``stash_entry_reg``. M38 puts M06's fault (``&&`` to ``||``)
on the relocation search as it now reads, and M39 puts M08's fault (``2'd0`` to ``2'd1``) on the
moved default.

Three rows had their text changed to follow a line whose text changed, with the same fault: M19 when
the ring DMA's reset block was realigned (spacing only), M23 when the STATUS word gained
``snapshot_pending_reg`` (the leading zero field, now ``29'd0`` to ``29'd1``), and M33 when R's
step moved into the run unit, before the row left the table. No row present today was removed, and
no row was redrawn beyond the draws in the table above.

Operators
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - operator
     - fault
   * - invert_condition
     - an if condition is negated
   * - swap_equality
     - ``==`` and ``!=`` are exchanged
   * - swap_relational
     - ``<`` and ``<=``, ``>`` and ``>=`` are exchanged
   * - swap_add_sub
     - a binary ``+`` becomes ``-`` and the reverse
   * - swap_and_or
     - ``&`` and ``|``, ``&&`` and ``||`` are exchanged
   * - drop_and_term
     - one term of a top-level AND is removed
   * - change_constant
     - a literal takes the next value (a single bit is flipped)
   * - swap_ternary_arms
     - the arms of a top-level ``?:`` are exchanged
   * - stuck_reset_value
     - a constant reset value becomes its opposite (zero and all ones)
   * - swap_shift
     - ``<<`` and ``>>`` are exchanged
   * - xor_to_or
     - a binary ``^`` becomes ``|``

Candidate lines are assignments, if conditions and case items that fit on one line. Declarations,
ports, comments, loop headers, conditions on parameters alone and code under a preprocessor
conditional are never drawn. The reset condition itself is left to ``stuck_reset_value``. A line
is control when it is a condition or case item, or when it assigns a single-bit signal, a state,
a counter, a pointer, a valid, a ready or an enable. Every other line is data.

The top level, the build wrappers and the RAM wrappers are not drawn, because the wrappers'
macro-mapping branches do not elaborate in a unit simulation. Files that no unit test lists are
not drawn either, and the table names them.

Rules
~~~~~

* The table is committed before any run. A later draw only adds rows, and the draw script refuses
  to rewrite an existing table.
* A row leaves the table only when it does not build or its line is gone.
* A fault is killed when its test fails, including by the testbench's cycle watchdog. A build
  error or a wall-clock time-out is not a kill.
* A survivor gets a new test or a proof of equivalence by a tool. A proof is unbounded, is kept in
  ``dv/mutants/proofs/`` with a make target, and is named in the row's waiver column, which states
  what it compares. It counts only when it passes in the same run.
* At most two rows are waived, each with its reason in the waiver column. A row whose equivalence
  rests on an argument, or on a check other than a proof by miter, is a waiver.
* A design is never made weaker so that a fault is caught.
* Every unit's rows run in CI (``make mutants-ci``).

Results
~~~~~~~

The runner writes one line a row to ``dv/mutants/results.tsv`` (``make mutants``) or to
``BUILD/mutants/results-ci.tsv`` (``make mutants-ci``) and ends with the count of each status.

.. list-table::
   :header-rows: 1

   * - status
     - meaning
     - passes CI
   * - killed
     - the unit's test fails with the fault, including by its cycle watchdog
     - yes
   * - proved
     - the test passes, and the row's proof target passes in the same run
     - yes
   * - waived
     - the test passes, and the row carries a waiver with its reason
     - yes (at most two rows)
   * - survived
     - the test passes with no waiver, or the row's proof fails or times out
     - no
   * - build error, time-out, line gone, not run
     - the copy does not elaborate, the test ran past its wall-clock limit, the old text is gone,
       or the unit's test fails without a fault
     - no

Survivors
~~~~~~~~~

Eight rows of the table have passed their unit's test with the fault in place. M34 and M38 are now
killed by new cases, four rows are proved equivalent and two are waived.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - status
     - evidence
   * - M12
     - ``rs_cell_reg`` reset to ones (``atk_buf_queue``)
     - proved
     - ``make mutant-proof-M12``
   * - M14
     - ``exp_rots_reg`` reset to ones (``atk_out_window``)
     - proved
     - ``make mutant-proof-M14``
   * - M26
     - ``pending_reg`` reset to one (``atk_ingress_header``)
     - proved
     - ``make mutant-proof-M26``
   * - M31
     - ``tslot_reg`` reset to ones (``atk_pkt_buffer``)
     - waived
     - argument below, no proof
   * - M34
     - ``ev_valid`` reset to ones (``atk_seq_lines``)
     - killed
     - ``stale_packets_one_cycle_reset`` and ``stale_events_long_reset`` of ``test-sequencer``
   * - M37
     - zero fill of the session base widened by one bit (``atk_seq_session``)
     - waived
     - same elaborated netlist (``same_netlist.py``)
   * - M38
     - relocation search with ``||`` (``atk_join_bank``)
     - killed
     - the idle-sweep check of ``test-bank``
   * - M39
     - ``js_slot_next`` default one (``atk_join_decide``)
     - proved
     - ``make mutant-proof-M39``

M37 widens the zero fill of a new session's 64-bit base by one bit, which falls off the top of the
register. ``dv/mutants/same_netlist.py M37 --top atk_seq_session`` elaborates and optimizes the module
with Yosys from the product and from the faulty copy and finds the two netlists the same. That is a
tool's check, but not a miter proof by eqy or mcy, so the row stays one of the two waivers. The
draw offered the row because ``change_constant`` treats the width in a replication count as a value.

M38 lets the relocation search pick a stash entry that is empty and not busy, or valid and busy, so
an empty stash asks for a relocation in every idle cycle and the sweeper loses those slots. The bank testbench now
counts, in an empty and idle bank, the cycles with a sweep, with the guaranteed slot at 8 cycles and
with it off (``cfg_sweep_interval`` zero), and ages a set of entries with the slot off. The
specification has the sweeper take every cycle with neither a lookup nor a relocation, so every idle
cycle of an empty bank must sweep. With the fault the count falls to 3 and then 0 of 32 cycles, and
the entries never age.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/prove.py`` plants the row in a copy of its file, renames the copy's module with a
``_fault`` suffix and runs the row's SymbiYosys miter from ``dv/mutants/proofs/`` in
``BUILD/mutants/proof-<id>/``. The miter instantiates the module and its faulty copy on the same
inputs, forces reset in the first cycle and leaves it free afterwards, and asserts that the outputs
agree in every later cycle. Registers and RAM words without a reset are given a zero start value
in both copies, and undefined bits of out-of-range selects are taken as zero in both. The proofs
are unbounded (``mode prove``). Where the copies keep many equal registers, ABC's ``scorr`` first
merges the register pairs it shows equal by two-step induction, and ``pdr`` proves what is left.

.. list-table::
   :header-rows: 1

   * - row
     - module and sizes
     - compared
     - engine
     - time in CI
   * - M12
     - ``atk_buf_queue``, 2 ports, 2 feeds, 16 cells
     - every output, with ``pop_rsp_data`` and ``pop_rsp_trunc`` in cycles with a ``pop_rsp_valid``
       bit set
     - scorr, pdr
     - 25 s
   * - M14
     - ``atk_out_window``, small build (lane 1 of 4, 64-bit data, 8 banks, 256 cells)
     - every output
     - pdr
     - 9 s
   * - M26
     - ``atk_ingress_header``, small build (64-bit data, 8 feeds)
     - every output
     - scorr, pdr
     - 787 s
   * - M39
     - ``atk_join_decide``, 8 buckets of 2 ways, with an 8-entry ``atk_fifo`` fed as the bank feeds
       its sample FIFO
     - every output but ``out_js_slot``, and every output of the FIFO
     - scorr, pdr
     - 216 s

To show that a miter can fail, we ran M12's with M13 planted in place of M12, and M14's with M15.
Both failed, as they must. ``make mutant-proof-checks`` runs these two and M26's with M27, which we
have not run. ``atk_join_decide.v`` holds no other row, so M39's miter has no such check.

The proofs leave some things out:

* They start from one state, with every unreset register at zero, not from every start state.
* M12's miter compares the pop response only while it is valid. The lanes use ``pop_rsp_data`` and
  ``pop_rsp_trunc`` only through terms that contain ``pop_rsp_valid``. We read that in
  ``atk_out_lane`` and did not prove it.
* M39's miter holds the decide stage and a sample FIFO wired as in the bank, not the whole bank. In
  the bank ``out_js_slot`` has no reader other than that FIFO.

The arguments behind the four proved rows are short. ``rs_cell_reg`` is loaded on every pop, in the
same edge that raises ``pop_rsp_valid`` and ``rs_pop_reg``. Every use inside the unit is gated by
one of them, and the response fields are read by the lanes only while ``pop_rsp_valid`` is set.
``exp_rots_reg`` is read only under ``exp_push``, which needs ``busy``, and ``busy`` rises only with
``load_valid``, which loads the register. ``pending_reg`` gates only ``eval``, which stays low until
the first beat after reset because reset clears ``ended_reg`` and ``frame_bytes_reg``, and that beat
sets ``pending_reg`` in both versions. ``js_slot_next`` is given a value on every path that sets
``js_valid_next``, so its default reaches only samples that are never pushed.

M31, bank time slot
~~~~~~~~~~~~~~~~~~~

``tslot_reg`` counts cycles modulo the number of buffer banks. A writer records for each stripe the
bank it wrote, ``tslot_reg`` plus its own slot, and a lane reads a beat when ``tslot_reg`` plus its
slot, less the recorded bank, names that beat. The reset value therefore shifts every writer and
every lane by the same amount. It only rotates which bank holds each beat, and the shift cancels at
every read, so the ports see the same beats in the same cycles. We did not attempt a miter of the
whole packet buffer with its banks, so the row is waived on this argument.

Rows killed by a later case
~~~~~~~~~~~~~~~~~~~~~~~~~~~

M34 (line event valid). With ``ev_valid`` reset to ones, the lines unit hands one event a line to
the session unit in the first cycle after reset, carrying whatever its port's event bus held in the
last reset cycle. Both sequencer testbenches drove zero data while their valid bits were low, which
reads as a PKT of session 0. The feed's configuration register is reset, so ``feed_enable`` is still
low in that cycle and the lines unit marks the PKT abandoned. So the testbenches did not show the
fault, and ``test-sequencer`` and ``test-seq_random`` both passed with it. It is not harmless in the
block. The ports' event data registers are not reset, so after a reset under traffic the bus can
hold a MSG or END. The session unit passes both on without looking at the line's open state, so a
verdict or an outcome follows with no packet behind it. The cases ``stale_packets_one_cycle_reset``
and ``stale_events_long_reset`` of ``test-sequencer`` now hold stale events on the buses through a
reset, and they kill it.

M20 (first snapshot after reset). With ``snap_pending_reg`` reset to one the unit swaps banks as
soon as initialization ends, which starts a scrub and a drain that nobody asked for. A snapshot that
arrives during that scrub is held until the scrub ends, so host reads keep returning the empty
period.

The new case ``test first snapshot`` runs right after ``init_done``. It sends four join samples
to histogram 39 (domain 9, slot 3), waits until the banks are empty, pulses ``snapshot`` without
the usual scrub wait and reads histogram 39 twenty cycles later. The read must match the model
(count 4, minimum 1000, maximum 1003). The case fails with the fault and passes without it.

The held snapshot has since moved from the statistics unit to the CSR, and ``snap_pending_reg`` is
gone with it. The case stays. It now also checks that ``swap_ready`` is high right after
initialization.

In CI
~~~~~

``make mutants-ci`` runs every row of every unit, three at a time (``MUTANT_JOBS``), then the proof
target of each proved row that survived, and prints the count of each status. A survivor that is
neither proved in that run nor waived fails the target. The last run gave:

.. code-block:: text

   mutants: 25 killed, 4 proved, 2 waived, 0 survived of 31 rows, 2 of 2 waivers used

With three jobs the target took 946 s of wall time on a shared eight-core machine. M26's proof
alone took 787 s of it, most of that in Yosys preparing the header unit's wide selects. The buffer
rows that break every packet run until the testbench's cycle watchdog (M32 took 73 s).
