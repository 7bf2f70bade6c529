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
- Sequencer per feed: A, B and recovery lines with a fixed verdict latency, first copy wins, line ownership of a
  packet, A/B skew samples, heartbeat holes, session change with a start number, stale-session drop and taking
  the previous session back after a silence, gap and lost records. Holes are declared at once (see known
  issues).
- Shared packet buffer: 256-byte cells over single-port banks with rotating cell starts, free list, per-feed
  admission quota, delivery lists, and one output lane per port with a per-feed skid, output enable and an
  output quota that drops the oldest unstreamed packets with a gap marker.
- Join crossbar with exact per-bank arrival order, and hash join banks with two tables, eight ways compared per
  operation, full forwarding, a stash with relocation before any eviction, window and completion rules, the
  earlier-copy shift, and a sweeper.
- Record writer with per-domain threshold and sampling filters and reserve indices, ring DMA with 4 KB-safe
  bursts, error stop and restart, and a burst-completion stage on the interconnect's reset.
- Delay statistics: 64 join histograms and one skew histogram per feed in two update lanes, merged reads and
  snapshot swap.
- CSR with every table, 48-bit saturating counters with atomic snapshot, interrupts and initialization status.

## Testing

The test command is

```
make ci
```

which runs `make lint` (Verilator -Wall and slang on both builds, waivers with reasons in
`rtl/atk_lint.vlt` and on the lines they cover), `make test`, `make elab` (synthesis-tool read of both
builds: no latch, combinational loop, undriven or multiply driven net) and `make mutants-ci` (the planted-fault
rows of the units that have no survivor). `.ci/run` installs what these use and
then runs `make ci`.

`make test` runs the register-header compile check, the hand-worked cases of the Python reference model
(`test-model`), the unit testbenches (`test-lib`, `test-ingress`,
`test-sequencer`, `test-xbar`, `test-bank`, `test-buffer`, `test-buffer_large`, `test-records`, `test-stats`,
`test-csr`), the top-level scenarios of `dv/tests/cases/` against the Python reference model (`test-top`) and
the throughput run (`test-throughput`). All run in the team simulator with fixed seeds. The unit testbenches
bind the checkers of `dv/checkers/`; the top-level testbench does not bind them yet and checks the ports'
handshake rules itself.
The same testbenches build in Verilator with `make test SIMULATOR=verilator` (unit tests) and
`dv/tb/run_scenario.py` without `--sim-cmd` (top level); CI does not run them there because the top-level
Verilator build takes about ten minutes. `make model` runs the Murphi models (Debian package `rumur`) and is
not part of CI.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| throughput, large build | eight ports at 25GbE line rate, 200,000 messages of 24 bytes, 53 a 1,400-byte payload, random keys, two joined copies, every feed with a reorder window of 64, REORDER_TO 20 us and RECOVER_TO 100 us: no drop, `tready` never falls | 7,548 frames at line rate, `tready` never fell on any port, nothing dropped, every stream, counter and histogram equal to the model | `make test-throughput` |
| delay accuracy | every match inside the window reports the model's delay | all 49,979 match records that pass the filter equal the model | `make test-throughput` |
| latency | a match decided within 32 cycles of the message's last beat | 200,000 matches, median 16, maximum 27 cycles | `make test-throughput` |
| join eviction near 75% occupancy | every match inside the window reports its delay | one large-build bank at 74% (12,124 live of 16,384 entries), random keys: 49,157 inserts, 5,540 stashed and relocated, 0 evicted, every second copy found its entry | `make test-bank` |
| short packets at line rate | no input stall | back-to-back 92-byte frames on every port with no stall, both builds | `make test-buffer`, `make test-buffer_large` |

The latency figure comes from a monitor on the banks' records and the MAC model's schedule, so it can be off by
one cycle.

## Known issues

Each item is a test that fails, a target missed, a feature not yet built or a weakness found by a test or
by reading the design.

- The held index is built and used when a feed has a window and a timeout. Not yet built: a packet that
  delivers at expected does not deliver through the range of a held packet above it (T4), so it stops at the
  held packet and its copies of those numbers are DUP; a truncated coverer does not hand the rest of the copy
  back to the covered entry (T1); a live copy is not held from the message where it runs past the head, and
  no takeover follows a truncated head; the session flush passes the old session's held packets with count 0
  instead of releasing them with session losses between them; and a feed disable passes the held packets one
  a cycle. Coverage by the index is asked for one line a cycle, so when two lines start packets in one cycle
  the second is covered only by the packets open on the lines. A reorder-drop record that meets a second hole
  record in the same cycle is not sent. Releases are spaced three cycles apart, not one a cycle.
- The sequencer proof's `bmc` task fails at step 11: its delivery accounting follows DELIVER verdicts only,
  and a release delivers its numbers through an outcome, so the proof needs to count releases before it holds
  with a window. The `immediate` task passes.
- The reorder scenarios that need these fail and are listed in `TOP_KNOWN_FAIL` (`dv/tests.mk`):
  `ro_t1_truncated_coverer`, `ro_t4_straddle`, `ro_session_two_holes`, `ro_feed_disable` and the three random
  ones.
- The sequencer can declare one number lost at a handover when one line overtakes the current owner across a
  packet boundary, although the overtaking copy carried it. It follows from declaring holes at once.
- The sequencer queues four finished packet outcomes per line, so the buffer must take outcomes about as fast
  as packets end, and holes must average no more than one every four cycles. A bound assertion fires when
  either limit is passed. Neither happens in the tests.
- A feed's tables may only change while it is disabled and idle. Enabling or disabling a feed while its lines
  carry traffic, and changing a feed's lane while its output is not drained, are not handled or tested.
- Ring counters (written, dropped, filtered) are paid out at one pulse a cycle, so after a burst a snapshot can
  lag the events by a few cycles. The totals are exact once traffic stops.
- When a snapshot arrives while the statistics unit is still scrubbing the frozen copy (6,144 cycles after the
  previous one in the large build), the histogram swap lands after the counter snapshot, not in the same cycle.
- Output quota drops keep the admission quota from ever being reached only while the admission quota is at
  least the output quota plus (2 x NUM_PORTS + 2) times the largest packet in cells.
- The proofs are not in CI: a bounded crossbar proof (11 cycles), a bounded sequencer proof at 8-bit sequence
  numbers and a bounded buffer ownership proof (36 cycles) were run by hand; there is no bank proof, and the
  buffer's no-leak proof was written but not run. Coverage and planted-fault runs are not in CI yet.
- The top-level reference model orders events by the estimated beat cycle, so it is exact only when copies of
  one key or one sequence number are a few cycles apart. The one-in-2^k sampler is not exercised at the top
  level.
- The live path from a message's last beat to the join operation leaving its port takes 9 cycles, one more than
  that step's share of the budget. The whole path stays within 32 cycles (measured maximum 27).
- Timing misses 2.60 ns in the synthesis estimate at the slow corner before placement (`make synth`, first
  attempt): the large build by 179 ps, `atk_pkt_buffer` by 428 ps (configuration to the output lane's
  truncated flag through two arbiters and a 1024-way read in one cycle) and `atk_join_bank` by 122 ps (a 40-bit
  window subtract and compare in one stage). `atk_timebase` and `atk_sequencer` miss by 1 and 3 ps on paths
  from configuration inputs under the 40% input budget. The other units meet the estimate. Only the slow corner
  was run, hold was not timed, and no layout was run. Figures per unit are in `doc/synthesis.rst`.
- The crossbar keeps its queues in one flop array of 16,256 bits, over the 4,096-bit limit for flop arrays, so
  synthesis of the crossbar and of the whole design needs `SYNTH_MEM_MAX_BITS=20000` until the array is split
  per bank.
- Planted faults (`make mutants`, table `dv/mutants/mutants.tsv`): of the 30 rows, 24 are killed and 6
  survive. Two rows of the first draw left the table because the bank split moved their lines, and two rows
  drawn with a second seed replaced them. The survivors are M07 and M09 (join bank: the bank's eviction and
  relocation paths are barely exercised by `test-bank`), M12 and M14 (buffer: reset values that are
  overwritten before use; M12 passed a bounded equivalence run of 13 cycles, M14 has only a written
  argument), M31 (buffer: the reset value of the bank time slot, not yet analysed) and M26 (ingress header: a reset value that cannot reach a port, with a bounded equivalence run of
  24 cycles in `dv/ingress/formal/`). None is waived and none has an unbounded proof, so the rows of the bank,
  buffer and ingress units are not in `make mutants-ci`.
- The Murphi model of the bank pipeline finishes only at three keys, two buckets a table, two ways and a single
  time value, so it leaves out the window, the earlier-copy shift, eviction, the stash and relocation, domains
  and masks; no bank proof exists.
- The bound checkers of `dv/checkers/` run only in the unit testbenches. The top-level testbench does not
  bind them yet.
- CI runs the testbenches in the team simulator only. In Verilator, the unit testbenches passed when their
  designers ran them (the large-build buffer testbench was not run there to the end) and the smoke scenarios
  of both builds pass at the top level; the other top-level scenarios ran there only on an earlier design,
  because a top-level Verilator build takes about ten minutes. Line and branch coverage is not yet collected.
- `atk_out_lane.v` (757 lines) is longer than the house limit of about 600 lines of logic and is still to be
  split.
