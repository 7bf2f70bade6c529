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
   * - ``test-xbar``
     - join crossbar
     - per-bank order, no drop or duplicate under backpressure, the wait bound
   * - ``test-bank``
     - join bank
     - every result against a one-operation-at-a-time model under back-to-back traffic on few buckets, window
       edge, time wrap, eviction, sweeper aging, reset in mid-traffic, the three-member shift, occupancy at 74%
   * - ``test-buffer``, ``test-buffer_large``
     - packet buffer and output lanes
     - streams against a model under random sizes, reader stalls, quota drops, drain to empty, reset in
       mid-traffic, minimum packets on every port, a stalled consumer
   * - ``test-records``
     - record writer and ring DMA
     - host memory against a model: ring wrap, ring full with slow responses, filters, error and restart,
       reset during a burst with the memory running
   * - ``test-stats``
     - delay statistics
     - histograms against a model: both lanes, back-to-back samples, four samples a cycle into one lane, skews,
       snapshot under traffic
   * - ``test-csr``
     - CSR
     - every register against a model of the register map, refused writes, counter saturation and snapshot,
       access in the first cycle after reset

Tests not written yet
---------------------

The tests below belong to features that are not built, and are kept in the plan.

* Replay of held packets into the join while a consumer is stalled (R8, replay side).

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
* The model orders the sequencers' work by the cycle of each packet's first message end, and the banks'
  work by the cycle of each message's last byte, ports in ascending order within a cycle. These orders are
  exact only up to the pipeline, so tests keep copies of one key or one sequence number at least a few
  cycles apart, except where a tie is the point of the test.
* Generated pcaps and every other file of a run stay in ``build/dv/run/<name>/``.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - output
     - how it is checked
   * - ``m_axis`` of every feed
     - Beat by beat in the testbench against the model's streams (data under ``tkeep``, ``tkeep``,
       ``tlast``, and ``tuser[34:0]`` on the first beat). Sinks stall at random (20% by default).
   * - records
     - The host memory model logs every write beat and response. Records in bursts answered OKAY are
       compared with the model as a multiset per ring, over the fields each kind defines. Ages and event
       times, which depend on the block clock, are left out. A slot written twice fails the run.
   * - counters
     - After a snapshot every port, feed, bank and ring counter is read. The model predicts the port
       counters, DELIVERED, DUPLICATE, GAPS, LOST, STALE, SESSIONS, SKEW and OUT_PACKETS per feed, the bank
       counters except STATS_HOLD, and WRITTEN and DROPPED per ring.
   * - histograms
     - Count, minimum, maximum and sum of every mapped join histogram and of the skew histogram of every
       enabled feed. Bins are not compared yet.
   * - interfaces
     - ``m_axis`` and ``m_axi`` write data hold while stalled, bursts are INCR of 16 bytes, at most 16 beats,
       ID 0, never across 4 KB, ``wlast`` on the last beat, AXI4-Lite responses OKAY unless a test expects an
       error. Nothing leaves the block before traffic starts.
   * - ``tready``
     - Every cycle with ``tvalid`` high and ``tready`` low after initialization fails the run, unless the
       scenario allows it. Cycles with ``tready`` low are also reported.
   * - progress
     - A cycle watchdog (2,000,000 cycles by default), and every MAC must have sent its last frame.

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
     - Forty matches into a match ring of sixteen records, consumer never moved, slow responses.
     - No slot written twice, WRITTEN 16 and DROPPED 24.
     - R9
   * - ``axi_error``
     - An error response on the third burst.
     - The ring stops, STATUS.ERROR and IRQ_CAUSE are set, no record outside the model's set.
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

Reorder and gap recovery scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These scenarios run feed 0 with lines A, B and recovery on ports 0, 1 and 2 and a reorder or recovery
timeout set, so the model takes the rules of the held index, coverage, release, holes and both timeouts.
Every message carries a key of its own, so each joined copy leaves an unmatched record with its time on
ring 1, and the records show which copy of a number was joined. They also compare HELD, REORDER and
LATE_RECOV, which the other scenarios leave out. The model runs these feeds event by event (PKT, every
message, END and CTRL writes during traffic), and its timeouts fire on the block time between events, so
holes are declared during idle time as well. The shared builders are ``reorder_feed.py`` and
``reorder_random.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - test
     - stimulus
     - review finding or case
   * - ``ro_recovery_after_b``
     - A loses one packet in four rounds. B fills the hole after the gap record in two rounds and before it
       in two, and the recovery copy comes later.
     - gap filled by recovery after B; late recovery
   * - ``ro_recovery_before_b``
     - As above with the recovery line filling first and B's copy later.
     - gap filled by recovery before B
   * - ``ro_heartbeat_idle``
     - The last packet is lost on both lines and a heartbeat reveals it. Both timeouts are 10 us, and the
       lost record falls in 57 us of idle time.
     - heartbeat before idle, T2
   * - ``ro_session_two_holes``
     - 100-109 and 120-129 missing, 110-119 and 130-139 held on both lines, then a new session.
     - R7
   * - ``ro_t1_truncated_coverer``
     - A's held copy of 107-159 is truncated after 30 messages while B's copy, started 100 ns later, is
       arriving.
     - T1
   * - ``ro_t2_heartbeat_below_head``
     - Heartbeat 153, then 206-258 held 3 us later, both lines losing 100-205.
     - T2
   * - ``ro_t3_window1``
     - Window 1, line A sends 102, 101, 100 after 99.
     - T3, S4
   * - ``ro_t3_window64``
     - Window 64 filled with 102 to 165 in reverse order, then 101 and 100.
     - T3, S4
   * - ``ro_t4_straddle``
     - A recovery packet 153-170 over a held 161-163, and B's early 177-190 over a held 180-182.
     - T4
   * - ``ro_r6_truncated_head``
     - B fills 100-109 while A's held 110-162 still arrives, then A's copy ends after 30 messages and B's
       copy fills the new hole.
     - R6
   * - ``ro_quota_held``
     - Admission quota of three cells taken by three held packets, then a refused packet.
     - quota loss with held packets
   * - ``ro_window_full_above``
     - Window 2 with a packet above the head, then a packet above a head that is still arriving.
     - window full above the head, reorder drop
   * - ``ro_timeouts_zero``
     - Window 8 with both timeouts zero, losses and reordering on A.
     - holes declared at once whatever the window
   * - ``ro_random_1`` to ``ro_random_3``
     - 130 packets of 1 to 6 messages on fixed seeds: independent losses on A and B, one or two packets of
       reordering, truncations, heartbeats, recovery copies before the gap record, between the timeouts and
       after the loss, and a session change with holes open. Feed 1 carries every message again 1.5 us later
       in the same domain. A draw whose results change with both timeouts 3% shorter or longer is replaced
       by the next, so no outcome hangs on a few cycles.
     - every stream, record, counter and histogram against the model
   * - ``ro_feed_disable``
     - Feed 0 holds eight packets behind a loss when its CTRL is cleared, its lines keep sending for 10 us,
       then it is enabled again. Feed 1 streams throughout.
     - feed disable and enable under traffic
   * - ``ro_aging_boundary_long``
     - Small build, 1,452-byte messages at 10GbE, copies at exactly the domain window (and two just past
       it), AGING_GUARD at the specification's minimum for that build, sweeper slot every cycle.
     - T7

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
* Start latency of a packet is the first cycle its first beat is offered, minus the later of two cycles:
  the last beat of its earliest copy at the MAC, and the cycle after the previous packet of the feed ended.
  The worst value is printed per feed, over the whole run and over the packets whose reference falls
  inside the hold of another feed.
* A feed other than the held one fails when a packet inside the hold starts more than 324 cycles late. The
  packet buffer promises a start within 300 cycles of completion, and completion follows the last beat at
  the MAC by at most the port's input buffer of 24 beats drained at one beat a cycle.

Measured with seed 5 (and 7):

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
     - 48
     - 41
   * - 3
     - 337
     - 48
     - 42

Runner and testbench additions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``sink_holds`` in a scenario lists holds as feed, ``from_cycle`` (counted from traffic start in each phase)
  and ``cycles``. The runner writes them to ``sinks.hex``, and each sink holds ``tready`` low inside its own
  windows on top of its random stalls.
* ``traffic`` expands compact entries (feed, packets, messages, length, interval, copies) into packets with
  keys of their own. Entries with the same ``keys`` value carry the same keys.
* ``start_bound`` overrides the 324-cycle bound.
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
     - R8

Planted faults
--------------

We measure the strength of the unit tests with 30 one-line faults planted in the RTL. The lines
are drawn once by script across the units that have a unit test, 15 on control logic and 15 on
data, in proportion to each unit's share of candidate lines. Each line gets one fault from a fixed
list of operators. The faults are deliberate test bugs and live only in the table
``dv/mutants/mutants.tsv``. Each one is planted in a copy of the RTL and run against the unit's
make target, never switched on in the product.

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
* A survivor gets a new test or a proof of equivalence. At most two rows are waived, each with a
  reason in the table.
* A design is never made weaker so that a fault is caught.
* A unit's rows join CI (``make mutants-ci``) in the landing where its own tests first pass.

Results
~~~~~~~

The runner writes one line per row to ``dv/mutants/results.tsv``.

.. list-table::
   :header-rows: 1

   * - result
     - kill
   * - killed
     - yes
   * - survived, build error, time-out, line gone, not run (the unit test fails without a fault)
     - no

Reset-value survivors
---------------------

Four rows of the planted-fault table change only the reset value of one register. For each we
read the logic around the register and asked whether the new value can reach a port after reset.
One of them can and now has a test. The other three cannot, and for those we give the argument and
the bounded equivalence run we made of the unit with and without the fault.

.. list-table::
   :header-rows: 1

   * - row
     - register
     - outcome
     - evidence
   * - M12
     - ``rs_cell_reg`` (``atk_buf_queue``)
     - survives, not observable
     - argument below, bounded equivalence of the queue (see the run table)
   * - M14
     - ``exp_rots_reg`` (``atk_out_lane``)
     - survives, not observable
     - argument below, no proof run
   * - M20
     - ``snap_pending_reg`` (``atk_delay_stats``)
     - killed
     - ``test first snapshot`` in the statistics testbench
   * - M26
     - ``pending_reg`` (``atk_ingress_header``)
     - survives, not observable
     - argument below, bounded equivalence of the header unit (see the run table)

M20, first snapshot after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``snap_pending_reg`` reset to one the unit swaps banks as soon as initialization ends, which
starts a scrub and a drain that nobody asked for. A snapshot that arrives during that scrub is held
until the scrub ends, so host reads keep returning the empty period.

The new case ``test first snapshot`` runs right after ``init_done``. It sends four join samples
to histogram 39 (domain 9, slot 3), waits until the banks are empty, pulses ``snapshot`` without
the usual scrub wait and reads histogram 39 twenty cycles later. The read must match the model
(count 4, minimum 1000, maximum 1003). The case fails with the fault and passes without it.

M12, pop response cell
~~~~~~~~~~~~~~~~~~~~~~

``rs_cell_reg`` only drives the low bits of ``pop_rsp_data``. It is loaded from ``pop_cell`` on
every cycle with ``pop_any``, and ``pop_rsp_valid`` is set in the same edge from
``pop_arb_grant & pop_any``. So whenever any ``pop_rsp_valid`` bit is high the register holds the
granted cell, whatever its reset value. The lanes take ``rsp_cell`` only through ``rsp_stream`` and
``rsp_walk``, both of which contain ``pop_rsp_valid``. The fault therefore changes
``pop_rsp_data`` only while it is not valid, and nothing at the buffer ports.

The bounded run compares every output of the original and the faulty queue, and
``pop_rsp_data`` while a ``pop_rsp_valid`` bit is set, with reset forced in the first cycle and
free afterwards. It uses small parameters (two ports, two feeds, 16 cells) and zero start values
for the registers and RAM words that have no reset, which are the same in both copies.

M14, expander rotations
~~~~~~~~~~~~~~~~~~~~~~~

``exp_rots_reg`` is read only through ``exp_rot``, and ``exp_rot`` enters the read window only
under ``exp_push``, which requires ``exp_busy_reg``. ``exp_busy_reg`` is reset to zero and is set
only by ``f1_valid_reg``, in the same edge that loads ``exp_rots_reg`` from ``link_rots``. The reset
value is therefore overwritten before it can be used. We did not run a proof for this row because
the lane has too many ports and unreset arrays for a miter in the time we had.

M26, header pending flag
~~~~~~~~~~~~~~~~~~~~~~~~

``pending_reg`` only gates ``eval = pending_reg & (ended_reg | complete)``. Reset clears
``ended_reg`` and ``frame_bytes_reg``, so ``complete`` is low as well (it needs at least 64 bytes),
and ``eval`` stays low until the first beat whatever ``pending_reg`` holds. The first beat after
reset sees ``first_reg`` high and sets ``pending_reg`` to one in both versions, after which the two
are identical. A reset in mid-frame takes the same path.

The miter is ``dv/ingress/formal/header_reset_miter.sv`` with ``header_reset.sby`` beside it. It
compares every output of the unit from the cycle after the forced first reset, with reset free
later, and zero start values for the unreset header registers. The faulty copy is made by
``sed`` from the RTL (line 88 and the module name), and the run table gives the exact commands.

Runs
~~~~

The faulty copies are made in the build folder and the runs are started there. The header miter is kept in
``dv/ingress/formal/``. The queue miter of M12 was run once from a build folder and is not kept in the
repository, so its result cannot be rerun from a clone.

.. code-block:: sh

   sed -e "88s/pending_reg     <= 1'b0;/pending_reg     <= 1'b1;/" \
       -e 's/^module atk_ingress_header /module atk_ingress_header_fault /' \
       rtl/atk_ingress_header.v > BUILD/formal/atk_ingress_header_fault.v
   sed -e "225s/rs_cell_reg   <= {CELL_AW{1'b0}};/rs_cell_reg   <= {CELL_AW{1'b1}};/" \
       -e 's/^module atk_buf_queue /module atk_buf_queue_fault /' \
       rtl/atk_buf_queue.v > BUILD/formal/atk_buf_queue_fault.v
   sby -f header_reset.sby
   sby -f queue_reset_d13.sby

.. list-table::
   :header-rows: 1

   * - row
     - run
     - depth (cycles from reset)
     - result
   * - M26
     - header miter, SymbiYosys BMC with bitwuzla
     - 24
     - pass, no trace
   * - M12
     - queue miter, SymbiYosys BMC with bitwuzla
     - 13
     - pass, no trace
   * - M20
     - ``make test-stats`` on the faulty copy
     - not applicable
     - killed (``first snapshot: count 0/4``)

Both proofs are bounded and the miters start from zero in the unreset state, so they support the
arguments above rather than replace them. A longer header run (depth 40) was stopped by the solver
running out of memory after step 28. Unbounded induction was not tried, because it would need
equality invariants for every unreset register of the two copies.
