# atka-fh

atka-fh is an eight-port 25GbE market-data line arbiter and cross-feed latency detector, written in Verilog-2005
for one 384 MHz clock. It parses sequenced-UDP feeds, keeps the first copy of every message across a feed's A,
B and recovery lines, streams each feed's packets in sequence order, joins copies of one message seen on
different feeds in hash banks, and reports each later copy's delay in 0.25 ns units through record rings
written by an AXI4 master. Registers sit on AXI4-Lite.

```
 s_axis[p] --> parser[p] --> key extract[p] --> hash[p] --> verdict delay[p] --> join crossbar --> bank[b]
                 |   \                                          ^                                  |   \
                 |    \--> event bus --> sequencer[f] ---------/ (verdicts)          records <-----/    \--> statistics
                 |                           |                                         |
                 \--> buffer writer[p] --> packet buffer --> output lane --> m_axis[f]  \--> ring DMA --> m_axi
                                                                  timebase, CSR (s_axil), irq
```

The interface (ports, registers, tables, records and every error case) is specified in `doc/interface.rst`,
the microarchitecture in `doc/architecture.rst`, and the design review in `doc/design_review.rst`. The C
register header is `sw/atk_fh_regs.h`. The team's synthesis, simulation, layout and equivalence tools are
described in `tools/README.rst`.

## Builds

| build | top | ports | feeds | join banks x buckets x ways | buffer |
| --- | --- | --- | --- | --- | --- |
| large | `atk_fh_large` | 8 x 128 bit | 32 | 8 x 2 x 2048 x 4 (128K entries) | 256 KB |
| small | `atk_fh_small` | 4 x 64 bit | 8 | 4 x 2 x 512 x 4 (16K entries) | 64 KB |

File lists: `rtl/atk_fh_large.f`, `rtl/atk_fh_small.f` (include path `rtl`).

## Features

What is built and runs in the tests today:

- Ingress parser per port: Ethernet with zero, one or two VLAN tags, IPv4 with options, header checksum,
  fragments, UDP, length checks from the headers only, padding, truncation (early `tlast`, message overrun,
  count mismatch), the 64-entry group table, the feed table's line-to-port check, buffer admission at header
  time, one message a cycle, message time `sof + offset * byte_time`, heartbeats and a counter for every drop
  class.
- Key extractor and hasher per port: templates on (feed, type) with four fields of up to 32 bytes, CRC-64/ECMA-182
  and CRC-32C with the domain seed, bank, two buckets and a 48-bit fingerprint.
- Timebase anchored to the frame starts, with time-step detection and a loop that is only a split add.
- Sequencer per feed on first-arrival rules: A, B and recovery lines with a fixed verdict latency of 5 cycles. A
  message is a first copy when its number is at or above the expected number and no packet of the session has
  received it, and in one cycle A goes before B before R. First copies on A and B are joined. The received
  numbers above expected are kept as a list of intervals with a cursor per line, so every verdict takes two
  compares, and intervals that come to touch are merged, so the run end R reaches the whole settled run. An
  event engine decides one start, END or loss step a cycle and a release step releases or passes one entry a
  cycle, both over registered summaries of the index, and losses are applied where R moves. Every admitted packet enters a per-feed index of 80 entries at its start and is streamed after its
  END in number order. Early packets wait within the reorder window, a hole gets its gap record at the reorder
  timeout and its lost record at the sum of both timeouts (both at once with both timeouts 0), and the
  window-full, quota and reorder-drop rules apply, with a window of up to 64 packets. A session change keeps
  the old session open for the drain time, flushes it (a packet cut at the drain end raises the old session's
  mark, so the numbers it announced beyond the cut are declared lost) and takes it back after a silence at its
  saved expected number. Gap and lost records wait for the record writer rather than be dropped. A/B skew samples come from a
  16-deep history of packet starts on A and B. A feed can be disabled and enabled while its lines carry
  traffic: the ports cut off the feed's packets that have not released a message, the buffer frees them
  without streaming them, the feed's STATUS register shows ABANDONING until they are gone, and an enable is
  refused until then. The sequencer passes the packets it holds with an outcome of count 0.
- Shared packet buffer: 256-byte cells over single-port banks with rotating cell starts, free list, per-feed
  admission quota, delivery lists, a discard list per lane for packets cut off by a feed disable, and one
  output lane per port with a per-feed skid, output enable and an output quota that drops the oldest
  unstreamed packets with a gap marker.
- Join crossbar with exact per-bank arrival order and one queue per bank, and hash join banks with two tables, eight ways compared per
  operation, full forwarding, a stash with relocation before any eviction, window and completion rules, the
  earlier-copy shift, and a sweeper.
- Record writer with per-domain threshold and sampling filters and reserve indices, where records that can
  wait (the sweepers' unmatched records and the sequencers' gap and lost records) are dropped only for a
  disabled, stopped or full ring, ring DMA with 4 KB-safe
  bursts, error stop and restart, a burst-completion stage on the interconnect's reset, and a reset of either
  domain alone in mid-burst (no port takes or offers a transfer while the logic behind it is in reset).
- Delay statistics: 64 join histograms and one skew histogram per feed in two update lanes, merged reads and
  snapshot swap.
- CSR with every table, 48-bit saturating counters, interrupts and initialization status. A snapshot takes
  the counters and the histograms in one cycle. When the statistics unit is still scrubbing after the previous
  snapshot, the CSR holds the new one until the scrub ends and shows it in STATUS. The testbench polls
  STATUS before it reads shadows or histograms, and `snapshot_scrub` checks a held snapshot under traffic.
  Live registers show the buffer's free cells and each feed's cells in use with their peak since the last
  snapshot.

## Testing

The test command is

```
make ci
```

which runs `make lint` (Verilator -Wall and slang on both builds, waivers with reasons in
`rtl/atk_lint.vlt` and on the lines they cover), `make test`, `make elab` (synthesis-tool read of both
builds: no latch, combinational loop, undriven or multiply driven net), `make mutants-ci` (every row of the
planted-fault table in every unit, with the proof of each row proved equivalent, ending with the count of each
status and failing on any row that is not killed, proved in that run or one of the two waivers) and `make formal`
(the crossbar, bank and buffer proofs, each task ending in PASS). `.ci/run` installs what these use and then runs
`make ci` with up to six jobs side by side. On a clean clone with an empty HOME it passed in 32 minutes on an
eight-core machine, about the half hour that lint, tests, elaboration, proofs and planted faults together
should take. Its last run, on commit a3b9671, passed in 66 minutes with nothing else running, more than
twice that aim, most of it in the top-level scenarios and the planted faults.

`make test` runs the register-header compile check, the hand-worked cases of the Python reference model
(`test-model`), the unit testbenches (`test-lib`, `test-ingress`, `test-sequencer`, `test-seq_random`, `test-xbar`, `test-bank`,
`test-join`, `test-buffer`, `test-buffer_large`, `test-records`, `test-stats`, `test-csr`), the top-level
scenarios of `dv/tests/cases/` against the Python reference model (`test-top`) and the throughput run
(`test-throughput`). All run in the team simulator with fixed seeds, the top-level ones from a random state of
every flop. The unit testbenches and the top-level testbench bind the checkers of `dv/checkers/`, and a checker
that fires fails the test. A scenario listed in `TOP_KNOWN_FAIL` or a sequencer case in `SEQ_RANDOM_KNOWN`
(`dv/tests.mk`) runs and reports without stopping the build, and has its reason in the known issues below.
`TOP_KNOWN_FAIL` and `SEQ_RANDOM_KNOWN` are empty.

The unit testbenches but the buffer's also build in Verilator with `make test SIMULATOR=verilator`, and a
top-level scenario with `dv/tb/run_scenario.py` without `--sim-cmd`; CI does not run them there. `make model`
runs the Murphi models of the feed protocol, the sequencer's coverage list and the bank pipeline (Debian package
`rumur`), and the sequencer's proof runs by hand with SymbiYosys (`make formal-sequencer`); neither is part of
CI. `make test-seq_probe` runs the random sequencer cases at seeds the suite does not use (Verification
document, Probe at other seeds). It is not part of CI either, and `SEQ_PROBE_KNOWN` is empty.
Synthesis runs with `make synth` and `make synth-units` (figures in `doc/synthesis.rst`). `make gate-small`
runs the small build's netlist in the simulator from unknown state: a control-output check through reset,
initialization and configuration, and `smoke_small` (`tools/gate.mk`, figures in `doc/synthesis.rst`, Netlist
simulation). It is not part of CI. The layout runs unit by unit with `make pnr`, outside CI, because a single
unit holds up to 486,000 cells and the large build about 10 million. `make pnr` lays out every unit of
`syn/units.mk` alone at its large-build parameters and proves its routed netlist equal to its RTL, two units at
a time. It goes on past a unit that fails, writes the table of every unit and then fails if any unit missed.
The settings, figures and misses are in `doc/synthesis.rst` (Layout).

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| throughput, large build | eight ports at 25GbE line rate, 200,000 messages of 24 bytes, 53 a 1,400-byte payload, random keys, two joined copies, every feed with a reorder window of 64, REORDER_TO 20 us and RECOVER_TO 100 us: no drop, `tready` never falls | 7,548 frames at line rate, every checker bound, `tready` never fell on any port, nothing dropped, every stream, counter and histogram equal to the model | `make test-throughput` |
| delay accuracy | every match inside the window reports the model's delay | all 49,979 match records that pass the filter equal the model | `make test-throughput` |
| latency | a match decided within 32 cycles of the message's last beat | 200,000 matches, median 17, maximum 28 cycles | `make test-throughput` |
| join eviction near 75% occupancy | every match inside the window reports its delay | one large-build bank at 74% (12,124 live of 16,384 entries), random keys: 49,157 inserts, 5,540 stashed, 5,536 relocated, 0 evicted, every second copy found its entry | `make test-bank` |
| short packets at line rate | no input stall | back-to-back 92-byte frames on every port with no stall, both builds | `make test-buffer`, `make test-buffer_large` |
| protocol models | `make model` under five minutes | 2 min 0 s on eight cores at a load of about 3 (feed-protocol model 1,087,068 states, coverage-list model 399,726) | `make model` |
| clock, 384 MHz (2.60 ns) | every unit and the whole design meet 2.60 ns | every unit but the packet buffer and the sequencer meets under the layout estimate at the slow corner. The buffer missed by 89.9 ps from its reset input to the output valids before its last two RTL changes. The sequencer misses by 116.6 ps at 32,563 um2 (-525.6 ps between registers with an ideal clock), though its layout meets, and has 31,700 registers against a budget of 20,000. The large build (`make synth`) misses by 167.7 ps on a join bank's path that the bank laid out alone meets | `make synth-units`, `make synth-unit-atk_pkt_buffer`, `make synth`, `make synth-unit-atk_sequencer` |
| layout, every unit | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners at 2.60 ns, each routed netlist proved equal to its RTL | all 17 units of `syn/units.mk`, each laid out alone at its large-build parameters, pass every check, and every routed netlist is proved equal to its RTL. The tightest is `atk_pkt_buffer` (775,496 cells), 1.6 ps at the slow corner. Plain `make pnr` has not been run as a whole: each row comes from the unit's own run on the RTL and settings as they stand, but for two guards of the obstruction script that the join bank's run did not have (`doc/synthesis.rst`, Layout) | `make pnr`, `make pnr-unit-<unit>`, `make equiv-unit-<unit>` |
| reset from unknown state, small build netlist | started from X in the simulator, leaves reset with every control output known | 8 reset cycles, `init_done` 4,609 cycles after reset (STATUS.INIT_DONE read set at 4,616), 705 cycles of configuration with every port, feed and ring enabled, 407 idle cycles, no control output unknown in any of the 5,738 cycles checked. The netlist (2,653,870 cells, synthesis at the default effort in 631 s) was built from the RTL as it stands (commit 724be56) | `make gate-small-reset` |
| proofs | each task ends in PASS | crossbar depth 13, bank depth 22, buffer ownership depth 40, all bounded, 4 min 42 s on two solvers | `make formal` |

The latency figure comes from a monitor on the banks' records and the MAC model's schedule, so it can be off by
one cycle. Synthesis covers the slow corner only, without hold timing or layout.

## Known issues

Each item is a test that fails, a target missed, a feature not yet built or a weakness found by a test or
by reading the design.

- After a feed disable STATUS.ABANDONING waits for the sequencer's passes of its ended entries until the
  buffer has taken their outcomes, not until their cells are freed. A passed packet is freed when it reaches
  the head of the feed's delivery list, so behind a packet that waits for its consumer its cells stay counted
  after the enable. `disable_passes_held` of `test-sequencer` passes six held entries, `ro_feed_disable`
  five, and `disable_full_index` of `test-seq_random` a full index of 80 ended entries (477 cycles).
- A lost record can wait past the 24 cycles of Holes and timeouts when held starts at a nearly full window,
  heartbeats or REFUSED events come in every cycle, because the timer moves R only in a cycle whose start
  decisions do not depend on it. Found by reading the design, and no case drives it. In
  `hole_timeout_under_starts`, where a copy starts in every cycle, the records leave 8 to 11 cycles after
  they are due.
- The sequencer proof (`make formal-sequencer`) has not been run on the sequencer with its event engine; its
  file list names the new units. Before that change it failed, because its `bmc` (depth 20) and `joins` (depth 14)
  tasks have not reached their depth in any run. It is bounded only. `reset1` (depth 8) passes, and `cover`
  reaches every cover by step 17, on 6884f79, before the last two changes of the window unit. On 2f536fb, before
  the slots freed by a loss over L's run, `bmc` passed steps 0 to 12 and `joins` steps 0 to 10 with no
  counterexample before we stopped them. On the merge of the window unit, da12fec, `bmc` passed steps 0 to 13. The first run leaves
  in step 15, so no run is yet checked by `bmc`, and the runs of session 2 and after a takeback lie beyond
  its depth. `past` has not run since 2534cec. Those two changes (a slot removed by a pass counts once above L's run, and its END heirs in a block of
  their own) have had no proof run.
  Figures are in the Verification document (Sequencer proof).
- `make test-seq_probe` fails in 12 of its 540 cases at seeds 101 to 120. In `zero_w8_s105`,
  `zero_w8_session_s105`, `zero_w1_s106`, `race_w1_s108`, `race_w1_s111`, `zero_w2_s111`, `zero_w8_s115` and
  `zero_w8_session_s115` a second gap record overlaps an earlier one of the same hole. In `exact_w1_s112`,
  `exact_w1_s120`, `exact_w1_session_lag_s112` and `exact_w1_session_lag_s120` the first error is a reorder
  drop (verdict DROP) where the model holds the packet. `exact_w1_session_lag_s112` shares the traffic of
  `exact_w1_s112` up to its session change and fails in the same way from cycle 54, long before it. The
  causes of these failures have not been traced. `exact_w2_session_lag_s113`, where a window-full lost
  record named the line of a freed L, passes since a loss names the heir of a freed L.
- A window-full or quota loss decided within four cycles of the END that freed L, when no held copy of L's
  first number is left to take its slot, still names the freed entry. It ends below the freed number, where
  the specification's L is the next early entry, and its records carry the freed entry's row, or the row of
  a later start that has taken the entry. Found by reading the design, and no case drives it. The timers
  declare the rest of the hole later.
- The sequencer has 31,700 registers (`make synth`, its box run) against a budget of 20,000.
  Its area (32,563 um2) is within the budget of 35,000 um2.
- The sequencer queues four finished packet outcomes per line, so the buffer must take outcomes about as fast
  as packets end. A bound assertion fires when the limit is passed. It does not happen in the tests.
- A feed's tables other than CTRL may only change while it is disabled and idle, and a feed's lane only while
  its output is disabled and its delivery list empty.
- `ro_s4_disable_mid_write` disables a feed while a port holds a packet that has released no message and while
  another packet's stream is stalled halfway, then enables it again as soon as STATUS.ABANDONING reads 0. No
  scenario disables a feed between a packet's first and last message (that path is covered only by
  `ro_feed_disable`, which cuts off no packet). The model's clearing time of ABANDONING (400 cycles after the
  cut packet's last payload beat or after the last pass at 8 cycles an entry) is an estimate, not a figure the
  specification gives.
- The sequencer takes the PKT of an admitted packet while its feed is disabled, so that the packet gets its
  outcome. The sequencer's proof and the feed-protocol model do not include disable and enable.
- `snapshot_scrub` writes its second TAKE about 3,700 cycles after the first, inside the scrub but not early
  in it, because reading a whole snapshot takes longer than the scrub. It reads only the join histogram, and
  it relies on the scrub ending within about 1,000 cycles of its nominal 6,144 (measured 6,227 cycles from the
  first snapshot to SNAPSHOT_PENDING clearing). No test reads shadows or histograms while SNAPSHOT_PENDING is
  set, which the specification leaves to software.
- Ring counters (written, dropped, filtered) are paid out at one pulse a cycle, so after a burst a snapshot can
  lag the events by a few cycles. The totals are exact once traffic stops, and `snapshot_traffic` checks the
  counters under traffic only against that rule.
- Output quota drops keep the admission quota from ever being reached only while the admission quota is at
  least the output quota plus (2 x NUM_PORTS + 2) times the largest packet in cells.
- The top-level reference model has no output quota, so it never predicts an output drop. Scenarios whose
  consumer holds `tready` low check that OUT_DROP stays 0, and `test-buffer` accepts any packets skipped
  before a streamed one that carries the gap marker. No test of the suite checks how many packets a lane
  takes ahead of a stalled consumer. The bound in the interface specification (Output enable and output
  quota) was derived from the RTL and seen in simulation runs that are not part of the suite.
- Timing at 2.60 ns in synthesis (slow corner only, no hold, no layout) is missed. Every unit but the packet
  buffer and the sequencer meets under the layout estimate (`make synth-units`, the sequencer in its own run).
  The buffer missed under the estimate by 89.9 ps on its reset input (`make synth-unit-atk_pkt_buffer`) before
  its output stream and allocator changes, and that target has not been run since. The sequencer misses under
  the estimate by 116.6 ps on a 33-bit key compare built as a ripple of full adders, and by 525.6 ps between
  registers with an ideal clock (synthesis notes, "Event engine and release step"), while its layout meets by
  93.9 ps. Plain `make synth` passes on the RTL as it stands, with the sequencers as black boxes timed by the
  model of their own netlist. The whole build is 9,987,511 cells, and its worst path (-167.7 ps) is in a join
  bank, from `cmp_wr_fwd` to `dec_expired`, which the bank laid out alone meets. Each sequencer takes
  `now` from a register of its own and sees it one cycle after the timebase. The join banks and the port
  ingress stay flat in that run, because their models failed the check against their netlists.
- The layout's equivalence proofs treat an unknown value of the reference as free. Thirteen of the 17
  units' references hold one (a read past the end of a vector, an undriven net, a full or parallel case), so a
  proof says nothing about the netlist where the RTL reads past an end. The sequencer's coverage list, release
  step and record unit read their 80-slot tables with 7-bit indexes that the RTL does not hold in range. Found
  by reading, and no test drives such a read.
- The RTL moves made for the layout (the walker's FIFOs, the sequencer index's R register and the summary and
  cursor compares, the buffer's output fields and quota test, the bank's guard register) are proved only as
  the routed netlist of each unit against its new RTL. The parser with the walker's FIFOs inside was compared
  with the parser before the move for 10 cycles after reset only. The test suite passes on the new RTL.
- Planted faults (`make mutants-ci`, table `dv/mutants/mutants.tsv`): the table has 31 rows, M38 and M39
  restoring M06 and M08, which had been dropped in error. 25 are killed, and M12, M14, M26 and M39 are proved
  equivalent by SymbiYosys miters of the unit and its faulty copy (`make mutant-proofs`). The proofs start from
  one all-zero state, M12's compares the pop response only while it is valid, and M39's holds the decide stage
  and its sample FIFO rather than the whole bank. Two rows are waived: M37 (sequencer), whose elaborated
  netlist is the same as the product's by a Yosys netlist compare rather than an eqy or mcy proof, and M31
  (buffer bank time slot), equivalent on an argument with no proof. `make mutants-ci` took about 16 minutes
  with three jobs on a loaded machine, 13 of them in M26's proof.
- `make formal` (in CI, 4 min 42 s on two solvers) runs the crossbar, bank and buffer proofs at two ports, two
  banks, eight buckets of two ways and 8-bit numbers. All are bounded and none is closed by induction: the
  crossbar's per-bank order and its wait of at most NUM_PORTS + 2 cycles while every bank is ready (depth 13),
  the bank against a one-operation model with every inserted entry leaving once (depth 22; three keys, window
  1; it leaves out the sweeper, the stash, relocation and eviction), and the buffer's cell ownership with
  abandoned packets (depth 40). The buffer's no-leak task (`make formal-buffer-drain`, depth 57) fails, because
  a lane may start a packet up to 300 cycles after its completion and a drain that long does not fit the
  solver. That property is checked in simulation by `a_drained_no_leak`. The sequencer proof runs apart
  (`make formal-sequencer`), bounded as the item above says. Line and branch coverage is not collected.
  Figures are in the Verification document (Crossbar, bank and buffer proofs).
- The packet buffer's layout meets setup at the slow corner by only 1.6 ps, after four attempts. Its paths from
  the inputs carry long chains of hold buffers (33 on the worst one, from `rst`), because its clock reaches the
  registers about 500 ps after the edge while an input may change 130 ps after it (synthesis notes, "Packet
  buffer"). Its clock pin stands
  in the middle of the die on M7, so a layout of the top level has to bring the clock down to it.
- The layout checks read no slew, capacitance, fanout or antenna report, which the requirements do not name.
  A net that loses a wire after detailed routing but keeps any wire counts as routed.
- `test-buffer` and `test-buffer_large` do not build in Verilator, which rejects the `$past` in the buffer
  checker's `a_abandon_shown`.
- The Murphi models (`make model`) check the sequencer's rules at small size: the feed-protocol model with
  numbers 1 to 3, windows of 0, 1 and 2, an index of four entries, a session change and a takeback, and the
  coverage-list model with numbers 1 to 4, two intervals and three lines' cursors. They leave out packet times
  and ages, windows above 2, reordering inside one line, feed disable, skew, counters and the queues'
  back-pressure. The bank pipeline model
  finishes only at three keys and a single time value, so it leaves out the window, the earlier-copy shift,
  eviction, the stash and relocation.
- `tb_bank` takes the timing of sweeps and the choice of the stash entry and way to relocate from the design;
  only the outcomes are checked against its model. The model of `tb_join` tracks keys but not where they sit,
  so it never covers eviction or aging.
- Every PKT, heartbeat and REFUSED event takes the block's start grant, so at most one of them reaches the
  sequencers in a cycle (bound checker `atk_fh_chk`, scenario `heartbeat_grant`). Three starts in one cycle and two losses in one cycle are tested at the unit only, and
  `ro_three_starts` meets only the three lines' first messages in one cycle. The random reorder scenarios keep
  their seeds but draw one more value a packet than before the rebuild, so their traffic is not the traffic
  they ran on the previous sequencer.
- The ring comparison leaves some records open. The model orders records only to within 4 cycles, and places a
  record's arrival at the ring only to within 64 cycles of the write that moved a consumer or restarted a
  ring, so records near the last free slot, the producer of a stop, a consumer move or a restart, or at a time
  when the DMA's queue may be full, may be written or dropped, and only their count is bounded (53 of 1,961
  records in `make test-top-reset_axi_alone`). The sweeper's visit is not modelled, so its records are
  checked for an age above the limit and not for the age itself. A reset of the AXI stage alone while the
  stage holds a burst that has not yet reached the bus stops the ring without a sign in the memory log, so
  such stops are declared by the scenario.
- The ring comparison checks the bits outside the fields only in refusal records. The reserved bits of the
  other records, which the specification gives as zero, are not compared.
- The top-level model takes the cycles of the PKT, MSG, END and REFUSED events from the ports' event buses and
  decides every sequencer outcome from them, because a port's event latency depends on the admissions of the
  other ports and the specification bounds it only. The top level therefore checks each event's contents and
  order but not its cycle, and the sequencer's same-cycle rules are checked exactly only at the unit.
- After `axi_rst` alone the testbench cannot offer a write response in the first cycle, because its memory
  model is reset with it and has nothing left to answer.
- `hist_back_to_back` and `hist_peak_lane` send 10-byte messages with joined copies at line rate, and their
  testbench allows `tready` to fall only within 16 cycles of a bank's STATS_HOLD pulse (more join samples than
  a statistics lane takes, as Frame input states). In `hist_back_to_back` ports 0 to 3 stall about 1,500
  cycles each, every stall within 4 cycles of a hold. `hist_peak_lane` does not stall. Any other fall of
  `tready` fails a run.
- The live path from a message's last beat to the join operation leaving its port takes 9 cycles, one more than
  that step's share of the budget. The whole path stays within 32 cycles (measured maximum 28).
- The packet buffer pops one feed at most every 4 cycles (a lane every 2) since its pop path was registered.
  The throughput run and the minimum-packet phases still pass.
- CI runs the testbenches in the team simulator only. The top-level scenarios were not run in Verilator with
  the checkers bound. The checkers about double the simulation time of `test-top`.
