Interface specification
=======================

atka-fh takes market-data feeds from its ports, decides for every message which copy came first, streams each
feed's packets in sequence order, joins copies of one message seen on different feeds and reports each later
copy's delay. Everything the block does is visible at the ports listed here and through the registers. The
block runs on one clock (``clk``, 384 MHz) with two synchronous, active-high resets: ``rst`` for the block, and
``axi_rst`` for the ring DMA's AXI write stage, which belongs with the host interconnect.

Builds
------

Two builds are shipped as wrappers that fix the parameters of ``atk_fh``.

.. list-table::
   :header-rows: 1

   * - parameter
     - ``atk_fh_large``
     - ``atk_fh_small``
   * - ports (``NUM_PORTS``), port data width (``DATA_W``)
     - 8, 128 bit
     - 4, 64 bit
   * - feeds (``NUM_FEEDS``), one output stream each
     - 32
     - 8
   * - join banks (``NUM_BANKS``), buckets a table (``NUM_BUCKETS``), ways (``NUM_WAYS``)
     - 8, 2048, 4 (two tables a bank, 131,072 entries)
     - 4, 512, 4 (16,384 entries)
   * - join domains (``NUM_DOMAINS``), templates (``NUM_TEMPLATES``)
     - 64, 64
     - 16, 16
   * - packet buffer cells of 256 bytes (``NUM_CELLS``)
     - 1024 (256 KB)
     - 256 (64 KB)
   * - join histograms
     - 64
     - 64
   * - group table entries
     - 64
     - 64

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 384 MHz
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``axi_rst``
     - in
     - 1
     - synchronous reset of the ring DMA's AXI write stage, active high, asserted with the reset of the host
       interconnect
   * - ``s_axis_tdata``
     - in
     - ``NUM_PORTS*DATA_W``
     - port ``p`` at ``[p*DATA_W +: DATA_W]``, Ethernet frame from the destination MAC address on, byte 0 in
       bits 7:0
   * - ``s_axis_tkeep``
     - in
     - ``NUM_PORTS*DATA_W/8``
     - all ones except on the last beat, where the valid bytes are contiguous from byte 0
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tlast``
     - in, out, in
     - ``NUM_PORTS`` each
     - AXI4-Stream handshake, one frame a packet, no FCS
   * - ``s_axis_tuser``
     - in
     - ``NUM_PORTS*64``
     - start-of-frame timestamp, unsigned Q48.16 ns, read on the first beat of a frame only
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - ``NUM_FEEDS*DATA_W``, ``NUM_FEEDS*DATA_W/8``
     - feed ``f`` at ``[f*DATA_W +: DATA_W]``, the UDP payload of each streamed packet from its first byte
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - out, in, out
     - ``NUM_FEEDS`` each
     - AXI4-Stream handshake, one packet a transfer
   * - ``m_axis_tuser``
     - out
     - ``NUM_FEEDS*64``
     - packet sideband on the first beat (below), zero on the other beats
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awaddr``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``,
       ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master, write channels only, 64-bit address, 128-bit data, ID 4 bits (``awid``, ``awaddr``,
       ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``)
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the enabled interrupt causes

Handshakes follow the AXI4 and AXI4-Stream rules. A source never waits for ready before it asserts valid, and
holds its data stable while valid is high and ready is low. The block never drops a port's frame once it has
taken its first beat, except on reset.

Port streams
~~~~~~~~~~~~

A port stream carries Ethernet frames without FCS. ``s_axis_tready`` is low while ``rst`` is high and until
initialization ends (``STATUS.INIT_DONE``). After that it is low only while a port's input FIFO is full, which
does not happen below the rated load. A frame is accepted whole. The parser reads the sequenced-UDP payload
described below.

Output streams
~~~~~~~~~~~~~~

Each feed has its own output stream. It carries the feed's packets in sequence order, each packet as stored,
which is the UDP payload from its first byte (sequenced-UDP header included), even when only some of its
messages were delivered. The sideband tells which messages are new.

.. list-table:: ``m_axis_tuser`` on the first beat of a packet
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - first index
     - index of the first delivered message in the packet
   * - 31:16
     - count
     - number of delivered messages, from the first index on
   * - 32
     - gap
     - a lost range or a dropped output packet comes before this packet
   * - 33
     - recovered
     - the packet came from the recovery line
   * - 34
     - truncated
     - the parser truncated the packet (early ``tlast``, a message past the payload end, or a count that
       disagrees with the payload), or fewer payload bytes arrived than were admitted
   * - 63:35
     - 
     - zero

Sequenced-UDP framing
---------------------

Frames are Ethernet II with zero, one or two VLAN tags (outer TPID 0x8100 or 0x88A8, inner 0x8100), IPv4 and
UDP. The UDP payload holds a 20-byte header and the messages. All fields are big endian.

.. list-table::
   :header-rows: 1

   * - payload bytes
     - field
   * - 0 to 9
     - session
   * - 10 to 17
     - sequence number of the first message
   * - 18 to 19
     - message count, zero for a heartbeat whose sequence number is the next one expected
   * - 20 on
     - messages, each a 16-bit length followed by that many body bytes, the first body byte being the message
       type

Time
----

Port timestamps are unsigned Q48.16 ns. All time arithmetic is modulo 2^64, so a wrap is normal operation. A
message's time is ``sof + offset * byte_time``, where ``offset`` is the byte offset of the message's length
field from the first byte of the frame and ``byte_time`` is the port's Q8.16 register (0.32 ns at 25GbE). The
join works in 0.25 ns units, ``tq = t[53:14]``, a 40-bit value taken modulo 2^40. A delay is ``tq_late -
tq_first`` modulo 2^40, read as a signed number. Windows are at most 2^31 - 1 units (about 0.53 s).

The block time ``now`` follows the port timestamps. The first frame start after reset loads it, and every
later frame start that is newer than the last one loaded becomes the new anchor. A frame start older than the
anchor by more than ``RESYNC_STEP`` ns is a time step. It loads ``now`` and is counted. Between anchors ``now``
advances by ``TICK`` each cycle. Timeouts and aging use ``now``.

Keys and hashing
----------------

A template is chosen for each message by ``(feed, type)``. The lowest-index valid template with equal feed and
type wins. It names up to four fields by offset and length, counted from the type byte, with 32 bytes in all,
plus the join domain and the feed's slot (0 to 3) in that domain. A message without a template, or shorter
than one of its fields, is delivered but not joined, and is counted.

The key is the fields concatenated in field order, each in message byte order, zero-padded to 32 bytes. The
hash input is the 32 key bytes followed by one byte holding the domain number. Two CRCs are computed over it,
both most significant bit first and without a final XOR:

* CRC-64 with polynomial 0x42F0E1EBA9EA3693 (ECMA-182) and the domain's 64-bit seed as initial value, giving
  ``H64``;
* CRC-32 with polynomial 0x1EDC6F41 (Castagnoli) and bits 31:0 of the seed as initial value, giving ``H32``.

.. list-table::
   :header-rows: 1

   * - value
     - bits
   * - fingerprint (48 bits)
     - ``H64[47:0]``
   * - bank
     - ``H64[50:48]`` modulo ``NUM_BANKS``
   * - bucket in table 0
     - ``H64[61:51]`` modulo ``NUM_BUCKETS``
   * - bucket in table 1
     - ``H32[10:0]`` modulo ``NUM_BUCKETS``

Records
-------

Records are 32 bytes, written little endian. Bit ``n`` of the table below is bit ``n mod 8`` of byte ``n / 8``.

.. list-table:: Kinds and rings
   :header-rows: 1

   * - kind
     - code
     - ring
   * - match
     - 1
     - 0
   * - unmatched (aged)
     - 2
     - 1
   * - evicted
     - 3
     - 3
   * - gap
     - 4
     - 2
   * - lost
     - 5
     - 2
   * - admission refused
     - 6
     - 3
   * - reorder drop
     - 7
     - 3

.. list-table:: Join records (match, unmatched, evicted)
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - kind
   * - 15:8
     - flags: match bit 8 the arriving copy was earlier and became first, bit 9 the entry completed;
       unmatched bit 8 aged by a later copy outside the window rather than by the sweeper
   * - 23:16
     - first feed
   * - 31:24
     - match: late feed; zero in unmatched and evicted records
   * - 39:32
     - domain
   * - 47:40
     - slot mask after the operation
   * - 111:64
     - fingerprint
   * - 167:128
     - first time (``tq``)
   * - 223:192
     - match: delay in 0.25 ns units (at least zero); unmatched and evicted: age when removed
   * - 255:224
     - match: how far the first time moved back, in 0.25 ns units (zero unless flag bit 8); zero in
       unmatched and evicted records

.. list-table:: Sequencer and buffer records (gap, lost, admission refused, reorder drop)
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - kind
   * - 15:8
     - flags: lost bits 10:8 reason (0 timeout, 1 reorder window full, 2 buffer quota, 3 session change,
       4 immediate), refused bit 8 feed quota (else no free cells)
   * - 23:16
     - feed
   * - 31:24
     - line (0 A, 1 B, 2 recovery)
   * - 55:48
     - port (refusal)
   * - 127:64
     - first sequence number
   * - 191:128
     - gap and lost: last sequence number, inclusive; refusal and reorder drop: message count in bits 143:128
   * - 231:192
     - gap and lost: packet time of the revealing packet or heartbeat; refusal and reorder drop: the
       packet's frame start

Every reserved bit is zero.

Rules settled with the reference model
--------------------------------------

The points below were open when the reference model was written. They are settled as follows, and the model
and the design follow them.

* The 16-bit message length counts the body only, which starts with the type byte.
* Header checks run in header order (ethertype, version and IHL, checksum, fragment bits, protocol, lengths),
  and the first failing check decides the counter. A bad checksum is malformed even on a frame that is not UDP.
* The UDP length must equal the IP total length minus the IP header length. Anything else is malformed.
* A frame that ends inside the headers (before the 20-byte sequenced-UDP header is complete) is malformed only
  and produces no events.
* A packet whose count is smaller than the messages present keeps its counted messages and is truncated and
  malformed. A truncated packet counts as MALFORMED and TRUNCATED, and as PACKETS and MESSAGES for what was
  released.
* PACKETS counts refused packets and does not count heartbeats, which have their own counter.
* The first packet of a feed after it is enabled opens the first session (counted in SESSIONS), and expected
  starts at that packet's own first number. Every later session starts at the feed's START_SEQ.
* An A/B skew sample compares the packet times (frame start, ``tq``) of the two copies with equal first
  numbers, and is ``tq_B - tq_A``.
* When messages of one number reach the sequencer in one cycle on several lines, A's is the first copy, then
  B's, then recovery's. Otherwise the first to reach it is the first copy.
* With both timeouts at zero, a hole gives a gap record and then a lost record with the reason "immediate" for
  the same range, at once, and the next streamed packet of the feed carries the gap marker. With the window at
  zero, a hole below an early packet is declared at its start with the reason "reorder window full". Field bits
  31:24 of both records hold the line of the packet or heartbeat that revealed the hole.
* A match record's flag bit 8 and shift also apply to a two-member match whose later arrival has the earlier
  time. The mask is the one after the arriving slot was added.
* A full ring keeps the first records it accepted, and drops the rest.
* The bank's OPS counter counts join operations only, not sweeper visits.
* With SILENCE_TO at zero (its reset value) a packet of the previous session takes that session back at once
  as a session change, so no packet is stale. A taken-back session resumes at its own old expected number.

Reset and initialization
------------------------

``rst`` resets every control register of the block except the ring DMA's AXI write stage, which follows
``axi_rst`` (the reset of the host interconnect). RAM contents are not reset. The two can be asserted together,
which is a plain reset of the whole block, or each alone. While ``rst`` is high, no port accepts or offers a
transfer: ``s_axis_tready``, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
``m_axis_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low, and the DMA starts no burst. These outputs
are gated with ``rst`` itself, so they are low from the first cycle of a reset. A reset of one cycle is
enough, and nothing that a port, the sequencer or the rings send afterwards comes from an event taken before
it.

After ``rst`` falls, the CSR answers from the first cycle. The join banks clear their rows (one a cycle, ``2 *
NUM_BUCKETS`` cycles), the buffer fills its free list (``NUM_CELLS`` cycles) and the statistics unit clears its
RAMs. ``STATUS.INIT_DONE`` rises when all three are done. Until then every port holds ``s_axis_tready`` low, the
output streams are idle and the DMA issues nothing. Configuration written during initialization stands.

A reset in the middle of traffic abandons everything in flight. A frame that was partly accepted is lost, and
the MAC must start again at a frame boundary. Counters, histograms, rings and sequencer state restart from
zero, so the host restarts its ring consumer indices at zero. A burst that the DMA had started on ``m_axi``
when ``rst`` rose is finished by the AXI write stage with write strobes low, and its response is absorbed,
unless ``axi_rst`` is asserted as well.

``axi_rst`` alone resets the AXI write stage and nothing else. The ports, the datapath and the record writer
carry on, and the DMA core treats every burst the stage held as failed (see Reset during a burst).

.. list-table:: Outcome of each reset alone
   :header-rows: 1

   * - port
     - ``rst`` alone
     - ``axi_rst`` alone
   * - ``s_axis``
     - ``tready`` low while ``rst`` is high and until ``STATUS.INIT_DONE``, a partly accepted frame is lost
     - not affected, ``tready`` never falls for the reset
   * - ``m_axis``
     - ``tvalid`` low while ``rst`` is high, a packet partly sent is not finished, idle until a packet of the
       new session is stored
     - not affected
   * - ``s_axil``
     - ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` low while ``rst`` is high, an access
       in progress is abandoned with its response, addresses and data accepted from the first cycle after
       ``rst`` falls
     - not affected
   * - ``m_axi``
     - every burst already started is completed with strobes low and its response absorbed, no new burst until
       the last of those responses (Reset during a burst)
     - ``awvalid``, ``wvalid`` and ``bready`` low while ``axi_rst`` is high, the bursts in flight are forgotten,
       new bursts from the first cycle after ``axi_rst`` falls
   * - ``irq`` and registers
     - every register back to its reset value, so ``irq`` falls
     - registers keep their values, each ring that had a burst in flight reports an error as for an error
       response (``RING STATUS.ERROR``, ``IRQ_CAUSE.RING_ERROR``)

Register map
------------

The host reaches every register of atka-fh through the AXI4-Lite slave (32-bit data, 16-bit byte address).
All registers are 32 bits wide and word aligned. Address bits [1:0] and ``awprot``/``arprot`` are ignored.
The tables that steer the datapath (port, feed, group, template, domain and pair map) are held in flops in
the CSR and change only by a host write. Counters are 48 bits, saturating, and the host reads them through
shadow copies taken by a snapshot.

The map is the same in every build. An entry or counter that does not exist in a build (for example feed
12 in the small build) is unmapped.

Access types used below:

* ``RW`` can be read and written.
* ``RO`` is read only. A write is refused.
* ``W1C`` reads the bit, and writing 1 clears it. Writing 0 has no effect.
* ``WO`` is an action bit. It reads 0.

Bits not listed in a register read 0 and ignore writes. Every reset value is applied by ``rst``.

Bus behaviour
~~~~~~~~~~~~~

The slave may accept the next address while an access is in progress, but it executes one access at a time:
an access is finished by its B or R handshake before the next one is executed, so a read returns the register as left by every write whose B handshake came before its R response, and by
no later write. When a read and a write are both waiting, they are served alternately, and the write goes
first after reset. The slave accepts addresses and data from the first cycle after ``rst`` falls and never
while ``rst`` is high.

A write takes effect on the configuration outputs (``cfg_*``) from the first cycle in which ``bvalid`` is
asserted for it. Byte lanes whose ``wstrb`` bit is low keep their old value. For W1C and WO bits only the
strobed lanes count.

.. list-table:: Responses
   :header-rows: 1

   * - case
     - read
     - write
   * - mapped register, write allowed
     - OKAY, register value
     - OKAY, value stored
   * - mapped register, write refused (RO register, table rule below, value out of range)
     - OKAY, register value
     - SLVERR, nothing changes
   * - unmapped address
     - DECERR, ``rdata`` zero
     - DECERR, nothing changes

A refused write has no side effect at all. No snapshot, restart or histogram request is started by it.

Regions
~~~~~~~

.. list-table::
   :header-rows: 1

   * - base
     - region
     - stride
   * - 0x0000
     - global registers
     -
   * - 0x0100
     - rings 0 to 3
     - 0x40
   * - 0x0200
     - port table
     - 0x10
   * - 0x0400
     - histogram read window
     -
   * - 0x1000
     - feed table
     - 0x40
   * - 0x2000
     - group table (64 entries)
     - 0x10
   * - 0x3000
     - template table
     - 0x20
   * - 0x4000
     - domain table
     - 0x20
   * - 0x5000
     - pair map, entry ``domain * 4 + slot``
     - 0x04
   * - 0x8000
     - counter shadows
     - 0x08

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - [31:0]
     - RO
     - 0x41544B46
     - ASCII "ATKF"
   * - 0x004
     - VERSION
     - [31:0]
     - RO
     - 0x00010000
     - register map version 1.0
   * - 0x008
     - BUILD0
     - [7:0] NUM_PORTS, [15:8] NUM_FEEDS, [23:16] NUM_BANKS, [31:24] NUM_DOMAINS
     - RO
     - build
     -
   * - 0x00C
     - BUILD1
     - [7:0] NUM_TEMPLATES, [15:8] group entries (64), [31:16] NUM_CELLS
     - RO
     - build
     -
   * - 0x010
     - CONTROL
     - [0] ENABLE
     - RW
     - 0
     - global enable, see below
   * - 0x014
     - STATUS
     - [0] INIT_DONE, [1] HIST_BUSY, [2] SNAPSHOT_PENDING
     - RO
     - 0
     - initialization finished, histogram request in flight, snapshot held (see Counters)
   * - 0x018
     - IRQ_ENABLE
     - [3:0] RING_ERROR, [4] INIT_DONE
     - RW
     - 0
     -
   * - 0x01C
     - IRQ_CAUSE
     - [3:0] RING_ERROR, [4] INIT_DONE
     - W1C
     - 0
     -
   * - 0x020
     - SNAPSHOT
     - write: [0] TAKE (WO), [1] CLEAR (WO); read: [31:0] snapshots taken
     - RW
     - 0
     - see Counters
   * - 0x024
     - SCRATCH
     - [31:0]
     - RW
     - 0
     - no effect on the design
   * - 0x030
     - TICK
     - [31:0]
     - RW
     - 0x00029AAB
     - clock period, Q16.16 ns (2.6042 ns)
   * - 0x034
     - RESYNC_STEP
     - [31:0]
     - RW
     - 0x000F4240
     - time step threshold in ns (1 ms)
   * - 0x038
     - SWEEP_INTERVAL
     - [15:0]
     - RW
     - 0x0010
     - cycles between forced sweeper slots
   * - 0x03C
     - AGING_GUARD
     - [31:0]
     - RW
     - 0x00001800
     - tq units added to every domain window before aging (1,536 ns)
   * - 0x040
     - FREE_CELLS
     - [15:0]
     - RO
     - 0
     - buffer cells neither allocated to a packet nor reserved by an admission (Buffer occupancy)

CONTROL.ENABLE gates every port. While it is clear, each port's enable on ``cfg_port`` reads as disabled,
whatever its own PORT CTRL.ENABLE holds, and the port table rule below treats every port as disabled.
Software must set it after configuring the tables.

STATUS.INIT_DONE follows ``init_done`` one cycle late. IRQ_CAUSE.INIT_DONE is set in the cycle after
``init_done`` rises. IRQ_CAUSE.RING_ERROR[r] is set in the cycle after a pulse on ``ring_error_set[r]``. When
a set and a host clear meet in one cycle, the bit stays set. ``irq`` is a level, registered, and is high
exactly when ``IRQ_CAUSE & IRQ_ENABLE`` was non-zero in the previous cycle.

Rings
~~~~~

Ring ``r`` (0 match, 1 unmatched, 2 gap and lost, 3 overflow) sits at ``0x0100 + r * 0x40``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x00
     - BASE_LO
     - [31:5]
     - RW, ring disabled
     - 0
     - base address bits [31:5], bits [4:0] read 0
   * - 0x04
     - BASE_HI
     - [31:0]
     - RW, ring disabled
     - 0
     - base address bits [63:32]
   * - 0x08
     - SIZE_LOG2
     - [4:0]
     - RW, ring disabled
     - 10
     - ring size in records, log2, 4 to 20
   * - 0x0C
     - CTRL
     - [0] ENABLE (RW), [1] RESTART (WO)
     - RW
     - 0
     -
   * - 0x10
     - CONS
     - [31:0]
     - RW
     - 0
     - consumer index, free-running record count
   * - 0x14
     - PROD
     - [31:0]
     - RO
     - 0
     - producer index from the ring DMA
   * - 0x18
     - STATUS
     - [0] ERROR
     - RO
     - 0
     - ``ring_error[r]``

BASE_LO, BASE_HI and SIZE_LOG2 are refused while CTRL.ENABLE is set. A SIZE_LOG2 value outside 4 to 20 is
refused. Writing CTRL with RESTART set gives a one-cycle pulse on ``cfg_ring_restart[r]`` in the first cycle
of the B response, and the ENABLE bit of the same write is stored as well. CONS may be written at any time.

Port table
~~~~~~~~~~

Port ``p`` sits at ``0x0200 + p * 0x10``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
   * - 0x0
     - CTRL
     - [0] ENABLE
     - RW
     - 0
   * - 0x4
     - BYTE_TIME
     - [23:0] byte time, Q8.16 ns
     - RW, port disabled
     - 0

BYTE_TIME is refused while the port is enabled, that is while its CTRL.ENABLE and CONTROL.ENABLE are both
set.

Feed table
~~~~~~~~~~

Feed ``f`` sits at ``0x1000 + f * 0x40``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x00
     - CTRL
     - [0] ENABLE, [1] OUT_EN
     - 0
   * - 0x04
     - LINES
     - [2:0] LINE_EN (bit 0 A, bit 1 B, bit 2 recovery), [6:4] PORT_A, [10:8] PORT_B, [14:12] PORT_R,
       [18:16] LANE
     - LANE = f mod NUM_PORTS, others 0
   * - 0x08
     - WINDOW
     - [6:0] reorder window in packets, 0 to 64
     - 0
   * - 0x0C
     - QUOTA
     - [10:0] ADM_QUOTA, [26:16] OUT_QUOTA, in cells
     - both NUM_CELLS / NUM_FEEDS (32 in both builds)
   * - 0x10
     - START_SEQ_LO
     - [31:0] first sequence number of a new session, bits [31:0]
     - 1
   * - 0x14
     - START_SEQ_HI
     - [31:0] bits [63:32]
     - 0
   * - 0x18
     - REORDER_TO
     - [31:0] ns
     - 0
   * - 0x1C
     - RECOVER_TO
     - [31:0] ns
     - 0
   * - 0x20
     - SILENCE_TO
     - [31:0] ns
     - 0
   * - 0x24
     - DRAIN_TO
     - [31:0] ns, time the old session stays open after a session change
     - 0
   * - 0x28
     - CELLS
     - [10:0] cells the feed holds in the buffer (Buffer occupancy)
     - 0
   * - 0x2C
     - CELLS_PEAK
     - [10:0] highest CELLS since the last snapshot (Buffer occupancy)
     - 0
   * - 0x30
     - STATUS
     - [0] ABANDONING, packets cut off or held at the last disable are still in the block
     - 0

CELLS, CELLS_PEAK and STATUS are RO, and every other feed register is RW. Offsets 0x34 to 0x3C are unmapped.
CTRL can be written at any time, except that a write that sets ENABLE is refused while STATUS.ABANDONING is
set. The other RW registers are refused while the feed's ENABLE is set. LINES is also refused while ABANDONING
is set, and when PORT_A, PORT_B, PORT_R or LANE is not below NUM_PORTS, and WINDOW is refused above 64.
ABANDONING is described under Feed disable and enable in the sequencer section.

Group table
~~~~~~~~~~~

Group ``g`` (0 to 63) sits at ``0x2000 + g * 0x10``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x0
     - MAP
     - [0] VALID, [6:4] PORT, [9:8] LINE, [20:16] FEED
     - 0
   * - 0x4
     - UDP
     - [15:0] UDP destination port
     - 0
   * - 0x8
     - IP
     - [31:0] IPv4 destination address
     - 0

A group write is refused while the feed named by the entry's FEED field is enabled. A write to MAP is also
refused when the new FEED is enabled, when the new FEED is not below NUM_FEEDS, when PORT is not below
NUM_PORTS, or when LINE is 3.

Template table
~~~~~~~~~~~~~~

Template ``t`` sits at ``0x3000 + t * 0x20``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x00
     - MATCH
     - [0] VALID, [12:8] FEED, [23:16] TYPE
     - 0
   * - 0x04
     - JOIN
     - [5:0] DOMAIN, [9:8] SLOT
     - 0
   * - 0x08 + 4 * n
     - FIELDn (n = 0 to 3)
     - [7:0] OFFn, [21:16] LENn
     - 0

A template write is refused while the feed named by the entry's FEED field is enabled. MATCH is also refused
when the new FEED is enabled or not below NUM_FEEDS. JOIN is refused when DOMAIN is not below NUM_DOMAINS.
A FIELDn write is refused when the four lengths, with the new LENn in place, add up to more than 32.
Templates of one feed that name the same domain must name the same slot, because the bank keeps the mask by
slot and counts a repeat from the same feed as a duplicate only when it carries the same slot.

Domain table
~~~~~~~~~~~~

Domain ``d`` sits at ``0x4000 + d * 0x20``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x00
     - CTRL
     - [0] ENABLE
     - 0
   * - 0x04
     - CONFIG
     - [3:0] MEMBERS (feed slot mask), [12:8] SAMPLE_K
     - 0
   * - 0x08
     - WINDOW
     - [30:0] tq units, inclusive
     - 0
   * - 0x0C
     - THRESHOLD
     - [31:0] tq units
     - 0
   * - 0x10
     - SEED_LO
     - [31:0] hash seed bits [31:0]
     - 0
   * - 0x14
     - SEED_HI
     - [31:0] seed bits [63:32]
     - 0

CTRL can be written at any time. Every other domain register is refused while the domain's ENABLE is set.

Pair map
~~~~~~~~

Entry ``domain * 4 + slot`` sits at ``0x5000 + (domain * 4 + slot) * 4``. It maps the join delays whose late
copy has this slot in this domain to one of the 64 join histograms.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - reset
   * - 0x0
     - PAIR
     - [0] VALID, [13:8] HIST
     - 0

A pair map write is refused while the domain is enabled.

Write rules at a glance
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - table
     - writable at any time
     - otherwise only while
   * - port
     - CTRL
     - the port is disabled (own ENABLE or CONTROL.ENABLE clear)
   * - feed
     - CTRL, but ENABLE only while STATUS.ABANDONING is clear
     - the feed is disabled, and for LINES also ABANDONING is clear
   * - group
     - none
     - the entry's old and new feed are disabled
   * - template
     - none
     - the entry's old and new feed are disabled
   * - domain
     - CTRL
     - the domain is disabled
   * - pair map
     - none
     - the domain is disabled
   * - ring
     - CTRL, CONS
     - the ring is disabled

Counters
~~~~~~~~

Every counter is 48 bits and saturates at 0xFFFF_FFFF_FFFF. A pulse field of two bits adds 0 to 3 in one
cycle. The host never reads a live counter. Writing SNAPSHOT with TAKE set copies every counter into its
shadow in one cycle, and the reads below return the shadows. A shadow is two words: bits [31:0] at offset 0
and bits [47:32] in bits [15:0] at offset 4. Because shadows change only at a snapshot, the two halves never
tear. Counter registers are RO.

Snapshot timing is exact. A snapshot is taken in one cycle S, in which the ``snapshot`` output is asserted.
In S every counter is copied to its shadow and the statistics unit swaps its histogram copies, so the
counters and the histograms read afterwards always come from the same snapshot. The shadows hold every pulse
that was on the counter inputs in cycles up to and including S - 2. When CLEAR is written together with TAKE,
the live counters restart in S so that afterwards they count only pulses from cycle S - 1 on, and no pulse
is lost between two snapshots. CLEAR without TAKE does nothing.

The statistics unit can swap only when it is idle, which it signals with ``stats_swap_ready`` (see Delay
statistics). It cannot swap while it drains and scrubs the frozen copy after the previous swap, which takes a
little more than ``(NUM_HISTS + NUM_FEEDS) * 64`` cycles (6,144 in the large build), or while a histogram read
is in flight.
Let C be the last cycle before the B response of a SNAPSHOT write with TAKE set. S is the cycle after the
first cycle from C on in which ``stats_swap_ready`` is high. When the unit is ready in C, S is the first
cycle of the B response. Otherwise the write is still answered with OKAY and the snapshot is held:

* STATUS.SNAPSHOT_PENDING is set from the first cycle of the write's B response.
* A further TAKE whose B response begins while the snapshot is held, up to and including S, joins it. One
  snapshot is taken, with CLEAR if any of the joined writes had it.
* SNAPSHOT_PENDING reads 0 from cycle S + 1, unless a TAKE written after S is held in turn.

Until SNAPSHOT_PENDING is clear, the shadows and the frozen histograms still hold the previous snapshot.
Software must therefore poll STATUS after writing TAKE, and read shadows and histograms only once
SNAPSHOT_PENDING reads 0. The SNAPSHOT read value counts the snapshots taken since reset, modulo 2^32, so
joined writes count once.

.. list-table:: Counter blocks
   :header-rows: 1

   * - block
     - address of counter ``c``
     - counters
   * - global
     - 0x8000 + c * 8
     - 0 TIME_STEPS
   * - ring ``r``
     - 0x8100 + r * 0x20 + c * 8
     - 0 WRITTEN, 1 DROPPED, 2 FILTERED
   * - port ``p``
     - 0x8400 + p * 0x80 + c * 8
     - 0 FRAMES, 1 PACKETS, 2 MESSAGES, 3 HEARTBEATS, 4 IGNORED, 5 MALFORMED, 6 GROUP_MISS, 7 MISROUTED,
       8 TRUNCATED, 9 REFUSED, 10 NO_TEMPLATE, 11 JOINED
   * - feed ``f``
     - 0x9000 + f * 0x80 + c * 8
     - 0 DELIVERED, 1 DUPLICATE, 2 HELD, 3 GAPS, 4 LOST, 5 STALE, 6 SESSIONS, 7 REORDER, 8 LATE_RECOV, 9 SKEW,
       10 OUT_PACKETS, 11 OUT_DROP, 12 OUT_DISCARD
   * - bank ``b``
     - 0xA000 + b * 0x40 + c * 8
     - 0 OPS, 1 MATCHES, 2 DUPLICATES, 3 INSERTS, 4 COMPLETIONS, 5 AGED, 6 EVICTED, 7 STATS_HOLD

Counter ``c`` of a port, bank, ring or the global block counts bit ``c`` of its pulse vector (``cnt_port``,
``cnt_bank``, ``cnt_ring``, ``cnt_glob``, in the order of atk_defs.vh). Feed counters 0 to 9 count
``cnt_feed`` (DELIVERED and DUPLICATE are the two-bit fields, the others bits 4 to 11), and feed counters 10
to 12 count ``cnt_out`` bits 0 to 2. Addresses between the listed counters are unmapped.

Buffer occupancy
~~~~~~~~~~~~~~~~

FREE_CELLS and each feed's CELLS and CELLS_PEAK show the packet buffer's own cell accounting, the one its
admission decides on (Packet buffer and output streams, Admission). They are live values, not shadows, and a
write to any of them is refused.

* CELLS counts the cells allocated to the feed's packets or reserved by their admissions. A packet adds all
  its cells when it is admitted, each cell leaves the count when its lane frees it (read out for the stream,
  dropped or discarded), and a truncated packet returns its unused reserved cells at its last beat. ADM_QUOTA
  is compared with exactly this count.
* FREE_CELLS counts the cells that are neither allocated to a packet nor reserved by an admission. It reads 0
  after reset, rises by one a cycle while the buffer fills its free list, and reads NUM_CELLS once the fill is
  done and whenever the buffer is empty again, for example after a full drain.
* Once the fill is done, FREE_CELLS plus the CELLS of every feed equals NUM_CELLS in every cycle. The host
  reads them one register at a time, so its sum is exact only when no packet is admitted, freed or returned
  between the reads.
* CELLS_PEAK is the highest count the feed has had since the last snapshot. The ``snapshot`` pulse in cycle S
  loads it with the feed's count of cycle S, and every later cycle raises it to that cycle's count when the
  count is higher. Before the first snapshot it holds the highest count since reset, and it reads 0 after
  reset.

The buffer registers its counts once on the way out, and a read samples them three cycles before ``rvalid``
rises, so a read returns the counts of the fourth cycle before ``rvalid`` rises. CELLS_PEAK is taken from the
same counts with the same delay, so it never reads below the CELLS value of the same cycle. The snapshot
reaches the buffer in cycle S itself, so the count of cycle S is the first one a restarted peak holds.

Histogram read window
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
   * - 0x400
     - HIST_SELECT
     - [6:0] WORD, [14:8] HIST
     - RW
     - 0
   * - 0x408
     - HIST_DATA_LO
     - [31:0] bits [31:0] of the selected word
     - RO
     - 0
   * - 0x40C
     - HIST_DATA_HI
     - [31:0] bits [63:32]
     - RO
     - 0

HIST selects join histogram 0 to 63, or 64 + feed for the A/B skew histogram of a feed. WORD selects bin 0
to 63, 64 count, 65 minimum, 66 maximum or 67 sum. A write of HIST_SELECT with a HIST at or above
64 + NUM_FEEDS, or a WORD above 67, is refused.

A write to HIST_SELECT that is accepted sends one request to the statistics unit (``s_hrd_*``) and sets
STATUS.HIST_BUSY. The returned 64-bit word is captured in HIST_DATA and HIST_BUSY clears. An answer that
arrives while HIST_BUSY is clear, for example one left over from before a reset, is ignored. The values come
from the frozen copy of the last snapshot taken before the statistics unit accepts the request, so software
writes HIST_SELECT only when SNAPSHOT_PENDING is clear. While HIST_BUSY is set, a read of HIST_DATA_LO or
HIST_DATA_HI, a write of HIST_SELECT and a write of SNAPSHOT wait in the slave (no response yet), and other
accesses go ahead. The usual sequence is a write of HIST_SELECT followed by reads of HIST_DATA_LO and
HIST_DATA_HI, and both reads return the same captured word.

Port ingress
------------

Each port has one ``atk_port_ingress``. It takes the port's AXI4-Stream from the MAC, checks the Ethernet,
IPv4, UDP and sequenced-UDP headers, asks the packet buffer for room, and then walks the messages of an
admitted packet. For every packet it drives the event bus that the sequencers read, streams the UDP payload
into the buffer, and hands each live message with a key to the join crossbar once its verdict is known. The
block time ``now`` comes from one ``atk_timebase`` at the top level.

Ports
~~~~~

``atk_port_ingress #(DATA_W, PORT, NUM_FEEDS, NUM_BANKS, NUM_BUCKETS, NUM_DOMAINS, NUM_TEMPLATES)``

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``enable``
     - in
     - 1
     - initialization done, ``s_axis_tready`` stays low while it is 0
   * - ``s_axis_tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``, ``tuser``
     - in/out
     - DATA_W, DATA_W/8, 1, 1, 1, 64
     - the port's frames, with the sof time (Q48.16 ns) on ``tuser`` of the first beat
   * - ``cfg_port``, ``cfg_group``, ``cfg_feed``, ``cfg_template``, ``cfg_domain``
     - in
     - table widths
     - this port's port table entry and the shared tables
   * - ``now_ts``
     - in
     - 64
     - block time, not used by the live path
   * - ``m_sof_valid``, ``m_sof_ts``
     - out
     - 1, 64
     - pulse one cycle after the first beat of every frame is accepted, with its ``tuser``
   * - ``m_ev_valid``, ``m_ev_data``
     - out
     - 1, ATK_EV_W
     - event bus, registered, no ready
   * - ``s_vd_valid``, ``s_vd_data``
     - in
     - NUM_FEEDS*3, NUM_FEEDS*6
     - sequencer verdicts, index feed*3 + line
   * - ``m_adm_valid``, ``m_adm_ready``, ``m_adm_feed``, ``m_adm_line``, ``m_adm_bytes``
     - out/in/out
     - 1, 1, 5, 2, 16
     - one admission request per packet, bytes being the UDP payload length
   * - ``s_admr_valid``, ``s_admr_ok``, ``s_admr_quota``, ``s_admr_cell``
     - in
     - 1, 1, 1, 10
     - one response per request, in order, any latency, no ready
   * - ``start_request``, ``start_grant``
     - out/in
     - 1, 1
     - a PKT, heartbeat or REFUSED event waits to be sent; the event is sent in the cycle of the grant
   * - ``m_pl_valid``, ``m_pl_ready``, ``m_pl_data``, ``m_pl_keep``, ``m_pl_last``
     - out/in/out
     - 1, 1, DATA_W, DATA_W/8, 1
     - UDP payload of admitted packets from its byte 0
   * - ``m_jop_valid``, ``m_jop_ready``, ``m_jop_data``
     - out/in/out
     - 1, 1, ATK_JOP_W
     - live join operations
   * - ``m_rec_valid``, ``m_rec_data``
     - out
     - 1, 256
     - admission refusal records for ring 3, no ready
   * - ``m_abandon_valid``, ``m_abandon_cell``, ``m_abandon_feed``
     - out
     - 1, 10, 5
     - mark of an abandoned packet by its head cell, no ready
   * - ``abandoning``
     - out
     - NUM_FEEDS
     - the feed has abandoned packets or heartbeats in this port
   * - ``cnt_port``
     - out
     - ATK_CP_W
     - counter pulses

Frame input
~~~~~~~~~~~

``s_axis_tready`` is registered. It is low during reset and while ``enable`` is low, and afterwards it
falls only when the port's input buffers are full: 24 beats, or 8 frames whose first beat has been accepted
and whose header decision the message walker has not yet taken. At 25GbE line rate (16-byte beats, 0.32 ns
a byte) it never falls when the messages of a packet average at least 9 bytes including their length
field, nor for back-to-back 92-byte frames of one 24-byte message, while the banks of each statistics lane
make at most one join sample a cycle (about 384 million a second a lane). More matches than that hold the
banks (STATS_HOLD, see Join bank, Reset and backpressure), then the crossbar and the ports, and ``tready``
can fall. The same holds for the small build at 10GbE.

A reset abandons everything in the port: a partly accepted frame is lost, no event, request, payload beat
or join operation of it leaves after ``rst``, and the MAC must start again at a frame boundary. A beat
offered in the first cycle after reset waits until ``tready`` rises, one cycle after both ``rst`` is low and
``enable`` is high.

Header checks
~~~~~~~~~~~~~

Up to two VLAN tags are skipped: the outer TPID is 0x8100 or 0x88A8, and a second tag is taken only when
its TPID is 0x8100. The checks use header fields only, so a packet is decided as soon as its headers are
in, without waiting for ``tlast``. A frame is decided once it holds 64 bytes and every byte up to the end
of the sequenced-UDP header, or at ``tlast`` if that comes first. Bytes past the end given by the IP total
length are Ethernet padding and are ignored.

The decision is taken in cycle h + 5, where h is the cycle in which the beat that completes the headers
(or the ``tlast`` beat) is accepted. The checks read ``cfg_port`` and ``cfg_feed`` in that cycle, so a
packet is decided while its feed is enabled when a disable takes effect (cycle D) no earlier than h + 6.

The checks run in header order and the first one that fails decides the frame. A dropped frame produces
no event, no request and no payload.

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - result
   * - 1
     - ``cfg_port`` ENABLE is 0
     - IGNORED
   * - 2
     - the frame ends before its ethertype
     - MALFORMED
   * - 3
     - the ethertype behind the tags is not 0x0800 (a third tag lands here)
     - IGNORED
   * - 4
     - the frame ends inside the IPv4 header or its options, version is not 4, or IHL is below 5
     - MALFORMED
   * - 5
     - the header checksum is wrong, MF is set, or the fragment offset is not zero (DF is allowed)
     - MALFORMED
   * - 6
     - the protocol is not 17
     - IGNORED
   * - 7
     - any of: the frame ends before the UDP header and the 20-byte sequenced-UDP header are complete,
       IP total length differs from 4 * IHL + UDP length, UDP length is below 28, the IP packet would reach
       byte 65535 of the frame, or count is 0 and UDP length is not 28
     - MALFORMED
   * - 8
     - no group table entry matches
     - GROUP_MISS
   * - 9
     - the feed table names another port for the entry's line
     - MISROUTED
   * - 10
     - the feed is disabled, or its line is disabled in LINE_EN
     - IGNORED
   * - 11
     - count is 0
     - heartbeat: one PKT event with HEARTBEAT set, no request
   * - 12
     - otherwise
     - admission request

A group table entry matches when VALID is set, PORT is this port, IP equals the IPv4 destination, UDP
equals the UDP destination port, LINE is not 3 and FEED is below NUM_FEEDS. The lowest matching index
gives the feed and line.

Admission
~~~~~~~~~

A packet that passes the checks and is not a heartbeat sends one request on ``m_adm`` with its feed, line
and UDP payload length (UDP length minus 8). Requests leave in frame order, and responses are taken in the
same order. The port never has more than 8 requests without a response. Messages of a packet are released
only after its response.

* Accepted (``s_admr_ok`` high): the PKT event carries ``s_admr_cell``, and the packet is walked.
* Refused: one refusal record goes to ``m_rec``, REFUSED is counted, and the packet gives no event and no
  payload.

Events
~~~~~~

One event at most is sent a cycle. An admitted packet gives one PKT, then its MSG events in index order,
then one END (an abandoned packet may end early, see Abandoned packets). A packet refused by the feed quota
gives one REFUSED event and nothing else. Fields not listed for a kind are zero.

PKT, heartbeat and REFUSED events of all ports share one start grant at the top level, which passes one
such event a cycle, in turn over the ports. A port raises ``start_request`` when a heartbeat or an admission
response is next and holds it until it is granted. The grant is registered, and the event goes out (three
cycles later on ``m_ev``, as every event) in the cycle its ``start_grant`` is high. So at most one PKT,
heartbeat or REFUSED event of the block is on the ports' event buses in a cycle, and a port waits at most
``NUM_PORTS`` cycles for the grant. The admission grant alone
does not give this, because a response waits in the port's queue while the walker finishes the packet before
it. The MSG and END events need no grant.

.. list-table::
   :header-rows: 1

   * - kind
     - fields
   * - PKT
     - FEED, LINE, CELL, TQ = sof[53:14], COUNT, SEQ (first sequence number), SESSION. A heartbeat has
       HEARTBEAT set, COUNT 0 and CELL 0.
   * - MSG
     - FEED, LINE, INDEX, TQ = message time
   * - END
     - FEED, LINE, INDEX = number of valid messages, TRUNC
   * - REFUSED (``ATK_EV_REFUSED``)
     - as PKT, with CELL 0; sent for a refusal with ``m_admr_quota`` high only

The message time is ``t = sof + offset * byte_time`` modulo 2^64, with ``offset`` the frame byte offset of
the first byte of the message's length field and ``byte_time`` the port's BYTE_TIME, and TQ is t[53:14].

Message walk and truncation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Messages start at payload byte 20. Each is a 16-bit big-endian length L followed by L body bytes. A length
of 0 is a message with no body. An admitted packet ends with TRUNC clear and INDEX equal to COUNT when its
COUNT messages end exactly at the UDP payload end. Otherwise it is truncated: the messages released so far
stand, END carries their number with TRUNC set, and both TRUNCATED and MALFORMED are counted. The cases are:

* the frame ends before a length field or a body is complete,
* a message would run past the UDP payload end,
* the payload ends before COUNT messages (a length field would start at or cross the payload end),
* COUNT messages end before the payload end.

Abandoned packets
~~~~~~~~~~~~~~~~~

A packet is open in the port from its header decision until its END, or its
REFUSED event, has been on ``m_ev``, and a heartbeat until its PKT has. When
the ENABLE bit of the packet's feed in ``cfg_feed`` is clear in any cycle while
it is open, the packet is abandoned and ``abandoning`` of the feed is set from
the next cycle on, for as long as it is open.

An abandoned packet that has released no message releases none. In the first
cycle in which the walker holds it after its admission response, and no
earlier than the cycle after ENABLE was seen clear, it sends END with INDEX 0
and TRUNC set, and ``m_abandon_valid`` pulses in the next cycle with the
packet's head cell and feed. Its payload follows on ``m_pl`` as for any
admitted packet. The END counts neither TRUNCATED nor MALFORMED. The mark
leaves two cycles before the END reaches ``m_ev``, so the buffer always has it
before the packet's outcome.

An abandoned packet that has released a message, and a heartbeat, give their
events as before. A packet whose admission is refused gives its REFUSED event,
record and count as before.

Payload stream
~~~~~~~~~~~~~~

For an accepted packet, ``m_pl`` carries the UDP payload from its first byte (the session) up to the UDP
payload end, or up to the last byte of the frame if it ends early. Every beat but the last is full, keep is
contiguous from byte 0, and ``m_pl_last`` marks the last beat. Data bytes outside keep are undefined.

Keys and join operations
~~~~~~~~~~~~~~~~~~~~~~~~

The template of a message is the lowest valid entry whose FEED is the packet's feed and whose TYPE is the
first body byte. A message has no key when its length is 0, no template matches, or its body is shorter
than offset + length of a field with non-zero length. Such a message is counted as NO_TEMPLATE, on every
line.

The key is the template's fields in order, each taken from the body at its offset (offset 0 is the type
byte), zero-padded to 32 bytes. The hash input is the 32 key bytes, byte 0 first, and one byte holding the
domain number. H64 is CRC-64 with polynomial 0x42F0E1EBA9EA3693 and H32 is CRC-32 with polynomial
0x1EDC6F41, both MSB first without reflection or final XOR, starting from the domain's seed (its low 32 bits
for H32). The join operation carries FP = H64[47:0], BANK = H64[50:48], BKT0 = H64[61:51], BKT1 = H32[10:0]
(bank and buckets masked to the build's size), DOMAIN and SLOT from the template, TQ of the message, FEED,
and the reserved bit ``ATK_JOP_RSVD`` clear.

For a MSG event at cycle c the port reads ``s_vd_valid`` and ``s_vd_data`` of the message's feed and line at
c + ATK_SEQ_LAT. A join operation is queued only when that verdict is valid and DELIVER or HELD, the line
is A or B, and the message has a key. A held message is joined at its arrival like a delivered one, so the
join measures every first copy at the time it reached the port. Join operations leave on ``m_jop`` in message order, and JOINED is counted as
each one is queued. The queue holds 16 operations, and the walker releases a message only while fewer than
16 are in flight between the walker and ``m_jop``. A crossbar stall therefore holds the port back through
its input buffers and never drops an operation.

Refusal record
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - 7:0
     - KIND
     - ATK_RK_REFUSED
   * - 8
     - ATK_RF_REFUSE_QUOTA
     - ``s_admr_quota`` (feed quota), else no free cells
   * - 23:16
     - FEED
     - feed
   * - 31:24
     - FEED2
     - line
   * - 55:48
     - PORT
     - this port
   * - 127:64
     - SEQ_FIRST
     - first sequence number
   * - 143:128
     - count
     - message count
   * - 231:192
     - TQ_EVENT
     - sof[53:14] of the packet

All other bits are zero.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - counter
     - one pulse per
   * - FRAMES
     - frame, at its header decision
   * - PACKETS
     - admission request answered, accepted or refused
   * - MESSAGES
     - MSG event
   * - HEARTBEATS
     - heartbeat PKT event
   * - IGNORED, MALFORMED, GROUP_MISS, MISROUTED
     - frame dropped by the header checks, as in the table above, and MALFORMED also once per truncated
       packet
   * - TRUNCATED
     - END with TRUNC set, except the END of an abandoned packet
   * - REFUSED
     - refused admission
   * - NO_TEMPLATE
     - message with no key
   * - JOINED
     - join operation queued

The MALFORMED pulse of a truncated packet waits when the header checks pulse MALFORMED in the same cycle,
so it can come a few cycles after the END event.

Timebase
~~~~~~~~

``atk_timebase #(NUM_PORTS)`` keeps the block time ``now_ts`` (Q48.16 ns) for the whole block.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_sof_valid``, ``s_sof_ts``
     - in
     - NUM_PORTS, NUM_PORTS*64
     - every port's ``m_sof_valid`` and ``m_sof_ts``
   * - ``cfg_tick``
     - in
     - 32
     - Q16.16 ns a cycle
   * - ``cfg_resync_step``
     - in
     - 32
     - ns
   * - ``now_ts``, ``now_valid``
     - out
     - 64, 1
     - block time, and a sof has been loaded since reset
   * - ``cnt_time_step``
     - out
     - 1
     - pulse per time step

All compares are modular: a sof is newer than the anchor when ``(sof - anchor) mod 2^64`` lies in
1 .. 2^63 - 1, so a wrap of 2^64 is normal. In each cycle the newest of the sofs that arrive is the
candidate and the others are dropped. Candidates are judged one a cycle in arrival order, each against the
anchor left by the one before:

* The first candidate after reset loads ``now`` and becomes the anchor, whatever its value.
* A newer candidate loads ``now`` and becomes the anchor.
* A candidate older than the anchor by more than ``cfg_resync_step`` ns is a time step. It loads ``now``,
  becomes the anchor and pulses ``cnt_time_step``.
* Any other candidate, including one equal to the anchor, is ignored.

Between loads ``now`` advances by ``cfg_tick`` every cycle. A sof on ``s_sof_*`` in cycle k shows on
``now_ts`` in cycle k + 2 * ceil(log2(NUM_PORTS)) + 3 (9 cycles at eight ports) when it loads, together with
``cnt_time_step`` for a step, and ``now_ts`` grows by the tick from the next cycle on. A change of
``cfg_tick`` shows in the step of ``now_ts`` three cycles later. ``now_valid`` rises with the first load and
``now_ts`` reads 0 before it.

At the top level the ports and the join banks take ``now_ts`` as the timebase gives it. Each sequencer takes
it through a register of its own, so a sequencer's ``now_ts`` in cycle k is the timebase's value of cycle
k - 1. The lag of ``now`` in the aging guard is that of the banks and does not change.

Line arbiter and sequencer
--------------------------

Each feed has one sequencer (``atk_sequencer``). It takes the feed's three
lines (A, B and recovery) from the event buses of the ports named in the feed
table and does two jobs that share only the feed's expected number. It gives
every message a verdict at a fixed latency by first arrival, so the join sees
every first copy at the time it reached its port. It also keeps every admitted
packet in a sorted index and streams the feed's packets in number order after
their ends, declaring lost what no line delivers in time. It emits one packet
outcome per admitted packet, the gap, lost and reorder-drop records of the feed
and the A/B skew samples.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_ev_valid``, ``s_ev_data``
     - in
     - ``NUM_PORTS``, ``NUM_PORTS*ATK_EV_W``
     - event buses of all ports (PKT, MSG, END, REFUSED)
   * - ``cfg_feed``
     - in
     - ``ATK_FT_W``
     - the feed's own table entry
   * - ``now_ts``
     - in
     - 64
     - block time, Q48.16 ns
   * - ``m_vd_valid``, ``m_vd_data``
     - out
     - 3, 6
     - verdict per line, ``ATK_SEQ_LAT`` (5) cycles after the MSG event
   * - ``m_po_valid``, ``m_po_ready``, ``m_po_data``
     - out/in/out
     - 1, 1, ``ATK_PO_W``
     - packet outcomes, AXI-Stream rules
   * - ``m_rec_valid``, ``m_rec_ready``, ``m_rec_ring``, ``m_rec_data``
     - out/in/out/out
     - 1, 1, 2, 256
     - gap and lost records on ring 2, reorder drops on ring 3, AXI-Stream rules
   * - ``m_rec_drop``
     - out
     - 1
     - a reorder-drop record found the feed's reorder-drop queue full and was
       dropped (counted as dropped on ring 3)
   * - ``m_sk_valid``, ``m_sk_data``
     - out
     - 1, ``ATK_SK_W``
     - A/B skew samples, no ready
   * - ``cnt_feed``
     - out
     - ``ATK_CF_W``
     - counter pulses
   * - ``passing``
     - out
     - 1
     - the feed is disabled and its index holds an entry, or the outcome of a
       release or pass is not yet taken

Line selection
~~~~~~~~~~~~~~

Line L is taken from port ``PORT_A``, ``PORT_B`` or ``PORT_R`` of the feed
entry when the event's feed is this feed, its line is L, bit L of ``LINE_EN``
is set and the feed is enabled. Events of other feeds and of other lines on the
same port are ignored. The MSG and END events of a packet whose PKT was taken
are taken until its END, even after the feed or the line is disabled. A PKT
event that is not a heartbeat is taken whatever ``ENABLE`` and ``LINE_EN`` hold.
The ports admit no packet of a disabled feed, so such a PKT belongs to a packet
admitted before the disable, and taking it gives that packet its outcome. Such a
packet starts no session and is never current. A MSG event taken at cycle c
gets its verdict on ``m_vd_valid[L]`` and ``m_vd_data[2L+1:2L]`` at cycle c +
``ATK_SEQ_LAT`` (5), exactly. Other events get no verdict. The live path keeps
its 32 cycles from a message's last beat to the bank's decision, because the
fifth cycle is taken from its slack.

A port sends a REFUSED event (``ATK_EV_REFUSED``) for a packet that matched the
group table and was refused admission by the feed quota. It carries the fields
of a PKT event with CELL zero and is followed by no MSG or END.

The sequencer requires at most one PKT, heartbeat or REFUSED event a cycle
over its three lines and a packet's first MSG at least one cycle after its PKT.
The ports meet both, because every PKT, heartbeat and REFUSED event takes the
start grant, which passes one a cycle for the whole block (see Port ingress,
Events), and a port sends one event a cycle. MSG and END events are not
limited in this way, so a feed can take up to three MSG or END events in one
cycle, one a line, and with them at most one start. The feed's END queue (see
Event engine and release step) cannot overflow while each line starts at most
one packet every eight cycles. Frames at the wire's pace meet this, since the
shortest frame takes more than ten cycles at 25GbE, and the bound checker of
the sequencer asserts that the queue never overflows.

Terms
~~~~~

A message's number is its packet's first number f plus its index. A packet
with announced count n announces f to f + n - 1, and once its END has given v
valid messages it carries f to f + v - 1. Its start order is the cycle of its
PKT event, which no other start of the feed shares.

An event's port cycle is the cycle in which it is on its port's bus, and every
cycle in this section is counted from it. A port's events wait for its
admission response, so how many cycles a message takes from the wire to its
MSG event depends on the other ports' admissions and is bounded only as the
packet buffer's admission states. An event's time is ``now_tq =
now_ts[53:14]`` of the cycle after its port cycle. It is the start time of a
packet and the reveal time that a heartbeat or a truncated END gives.

Numbers are ``SEQ_W`` bits (64) and are compared as distances from the
session's expected number E, taken modulo 2^64:

.. list-table::
   :header-rows: 1

   * - ``(x - E) mod 2^64``
     - x is
   * - 0
     - at E
   * - 1 to 2^31 - 1
     - above E
   * - 2^31 to 2^63 - 1
     - too far ahead (a session fault for a packet or heartbeat)
   * - 2^63 and more
     - below E

So sessions of any length and a wrap of the number sort correctly. With
``SEQ_W`` of 32 or less (the proof's 8-bit numbers), a number is above E up to
2^(SEQ_W-1) - 1 and below E from 2^(SEQ_W-1), and there is no session fault.

Each session context keeps:

- E, the expected number. Every number below E has been streamed or lies in a
  lost record, and no number at or above E has been streamed.
- The settled numbers: those below E, those received, and those declared lost.
  A message is received when it gets DELIVER or HELD. At most one message of a
  number is ever received in a session.
- R, the run end. Every number from E to R is settled, R is E - 1 when E itself
  is not settled, and R only grows. Settled numbers above R + 1 may exist
  (received by held packets). The R stage moves R in cycle m + 4 for the
  messages of port cycle m: first over the numbers that those messages
  received at R + 1, in line order, then, when R + 1 was settled at the end of
  the previous cycle, to the end of the run of settled numbers that held R + 1
  then, and last over the loss applied in that cycle. So R reaches the highest
  number up to which every number is settled at most one cycle late, after a
  loss or a message that ends just below a run of settled numbers.
- The index entries of the session and its heartbeat mark (see Heartbeats).

A packet is early when its first number is above R + 1 as its start's
decision sees R (see Event engine and release step), after any loss that its
own start declares (see Window full). That R holds the messages of port cycles
up to s - 2 for a start of port cycle s. A packet whose first number follows
numbers that were received in port cycle s - 1 or s is therefore early, and
becomes ready a few cycles later. An early
packet is held: its first copies get HELD, its outcome has ``ATK_PO_HELD`` set
and it counts in ``ATK_CF_HELD``. Other packets are at the run. Whether a packet
is early never changes after its start, and because releases never change R, it
does not depend on when a packet is released.

A packet is a duplicate packet when its announced last number f + n - 1 is at or
below R as its start's decision sees it. It takes no entry, all its messages get DUP, and its
outcome has count 0.

An entry is ready when its first number is at or below R + 1. An early entry
becomes ready when R + 1 reaches its first number. An early packet is a copy
when an entry of its session with the same first number is already in the index
(in practice B's or R's copy of a packet that A started).

Message verdicts
~~~~~~~~~~~~~~~~

A message of number s gets the verdict of the first row that applies:

.. list-table::
   :header-rows: 1

   * - case
     - verdict
   * - the packet was abandoned by a disable, and the message comes after
       the disable's cycle D
     - DROP
   * - the packet is stale or a session fault
     - DROP
   * - the packet is a reorder drop
     - DROP
   * - the packet was cut by a session flush and the message comes after the cut
     - DROP
   * - s is settled in the packet's session
     - DUP
   * - the packet is early
     - HELD
   * - otherwise
     - DELIVER

Settled is taken exactly as follows. A message of port cycle m sees the
numbers settled by the messages of port cycles before m, the losses applied
up to its verdict cycle m + 4 (see Event engine and release step) and the
messages received in port cycle m on the lines before its own (A, then B, then
R). So of three first messages of one number in one cycle, A's is received and
B's and R's get DUP, and a message received in port cycle m makes every message
of its number from port cycle m + 1 on a DUP. A loss applied in cycle m + 4
acts after the messages of port cycle m, as a fourth line, and takes no number
that one of them received. Its numbers are settled for the messages of port
cycle m + 1 on, so a message of a lost number that comes later gets DUP. A
release moves E only over settled numbers and never turns a verdict.

A verdict is given for the message's own session context, so during a drain
(see Sessions) old-session messages are judged against the old context. DELIVER
and HELD on lines A and B are joined at their arrival, DUP and DROP are not, and
the recovery line is never joined.

Event engine and release step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer works in three steps that meet only in registers. The message
path gives each message its verdict and moves R. The event engine decides the
starts (PKT, heartbeat and REFUSED events), the ENDs and its own loss steps,
one a cycle, and keeps the index. The release step releases or passes one entry
a cycle. The cycles of each step, counted from the port cycle of its event, are
these:

.. list-table::
   :header-rows: 1

   * - step
     - cycle
   * - verdict of a MSG of port cycle m, its list change and its move of R
     - m + 4, and the verdict on ``m_vd`` in m + 5
   * - session class of any event of port cycle c, and a session change
     - c + 2
   * - decision of a start of port cycle s
     - s + 4, always
   * - decision of an END of port cycle e
     - e + 6 or later, in the order of the END queue
   * - decision of a loss step of the hole timers or of a flush
     - a cycle in which no start or END is decided
   * - a loss decided in cycle D
     - applied at the R stage in D + 1, after the messages of port cycle D - 3
   * - release step
     - every cycle, on the index as it stood three cycles before

The engine decides in each cycle the first of these that is waiting: the start
of port cycle D - 4, the oldest END of the END queue, the loss step. An END
enters the queue in cycle e + 4 with up to two more in line order (A, B, R) and
can be decided from e + 6 on. The queue holds ``ATK_SEQ_QUEUE`` = 8 ENDs. A
start never waits, so an END is decided after the starts that reach the engine
before it, and the next start of a line can be decided before the END of that
line's previous packet. A loss step that the hole timers or the flush ask for
in cycle t can be decided from t + 2. It waits until it is decided, and the
timer or flush that asked for it makes no other request meanwhile.

A decision in cycle D sees the state that the table below gives. The engine
reads R and E from registers and the index through summaries that take some
cycles, and it forwards the results of its own last decisions into what the
summaries do not show yet. The index count and the line's open packet are
exact.

.. list-table::
   :header-rows: 1

   * - what the decision reads
     - state it sees
   * - R and E of its context, and whether the first and last numbers are at or
       below R + 1 and R
     - at the end of D - 2, with R raised to the last number of every loss that
       a decision of D - 1 or D - 2 posted
   * - the index count and the line's open packet
     - after every decision before D and every release or pass before D
   * - the copy match (an entry of the context with the same first number)
     - the entries at the end of D - 2, with the entry inserted by the decision
       of D - 1 added and an entry it freed removed
   * - whether a ready entry of the context is still arriving
     - the entries and R at the end of D - 3, with the decision of D - 1 added
   * - the window slots taken
     - the slots of the entries and R at the end of D - 4, plus one for every
       slot taken by a decision of D - 3 to D - 1
   * - L and whether it has ended
     - the entries and R at the end of D - 5, with L lowered to an early entry
       inserted by a decision of D - 4 to D - 1 when that entry lies below it
   * - the revealing entry of a new entry (see Holes and timeouts)
     - the entries and R at the end of D - 2

A window slot that was freed, or an entry that became ready, in the last
cycles before D may therefore still count as taken or as not ready, and L may
be an entry that has become ready or left the index meanwhile. Such a
decision never declares a settled number lost, because the loss stops below
the lowest settled number when it is applied. A slot is never counted as free
while it is taken.

The release step in cycle t takes the head and the entries to pass from the
entries and E at the end of t - 3, leaving out the entries it acted on in t - 1
and t - 2. After a release that moved E in cycle t it makes no release in
t + 1 and t + 2, so releases that depend on each other come every third cycle,
and passes can come in every cycle. An END decided in cycle D makes its entry a
candidate from D + 3 on. The release step also makes no release or pass in the
cycle after a decision that inserts an entry, because the engine then reads
the slot table, whose read port the release step needs for the entry it acts
on.

With three lines of 69-byte frames at line rate on one feed, each line starts
a packet every 10.9 cycles, so the engine decides 0.28 starts and 0.28 ENDs a
cycle and is busy in 0.55 of its cycles. The worst case is three ENDs in one
cycle with a start in each of the next three cycles, which leaves five ENDs
waiting. The release step makes one
release a packet and the ENDs make the count-0 outcomes of the copies, 0.28
outcomes a cycle in all. The verdicts keep their latency whatever the queue
holds, because a start is always decided in s + 4 and its first message gets
its verdict in s + 5 at the earliest.

Packet starts
~~~~~~~~~~~~~

A PKT event of a sequenced session (see Sessions) is decided in the first row
that applies:

.. list-table::
   :header-rows: 1

   * - case
     - the packet
   * - f is too far ahead of E
     - is a session fault (DROP, ``ATK_CF_STALE``)
   * - f + n - 1 is at or below R
     - is a duplicate packet, and a late recovery when it is on line R
   * - the index holds ``ATK_SEQ_ENTRIES`` entries
     - is a reorder drop
   * - f is at or below R + 1
     - takes a ready entry
   * - early, and a copy
     - takes an entry, no window slot
   * - early, and fewer than ``WINDOW`` window slots are taken
     - takes an entry and a window slot
   * - early, window full
     - follows Window full

The window slots taken are the first numbers of the early entries that are not
ready, each number counted once per session context. A copy therefore takes no
slot of its own, and it keeps the slot when the entry it copied is freed first
(for example at an END that received nothing). A first number leaves the window
when its entries become ready, for example when a loss reaches it, and a
decision sees the slot free as the table of Event engine and release step
gives.

A window-full decision sees L as that table gives it, so it can take the slot
of an L that a decision of the last few cycles has already given to another
packet (see Window full). The window then holds more than ``WINDOW`` early first
numbers until those entries become ready. This is allowed, and the index limit
of ``ATK_SEQ_ENTRIES`` still holds.

Packet index
~~~~~~~~~~~~

Every packet that takes an entry enters the index in its start's decision
cycle. An entry keeps its first number, its last number
(the announced one while it arrives, the last valid one after its END), its
start order, its start time, its line and its packet time (TQ of the PKT event).
An entry is reached when its first number is at or below E, and passed when its
last number is below E.

The head of a session is the reached entry that is not passed and started
first. A packet that started later never takes the head from an earlier one,
so which copy is streamed follows from the start order and the ends alone, and
does not depend on when the release step acts. During a drain and a flush the
old session's entries are released before the new session's.

The index of a feed holds at most ``ATK_SEQ_ENTRIES`` = 80 entries, both sessions
included. This is the largest window (64) and 16 spare entries for packets at
the run and for copies. An entry counts from its start decision until it is
freed at its END or the release step has released or passed it. A packet whose
start finds all 80 in use is a reorder drop whatever its number, even at R + 1.

The numbers received above E are kept as intervals in a coverage list of
``ATK_SEQ_INTERVALS`` = 80 intervals a feed, shared by the two session
contexts. Every interval holds numbers received by at least one entry, so the
list cannot overflow and has no rule of its own.

A head that is still arriving holds back every entry behind it, ended or not.
This is a limit of the design. While the head arrives, the entries beyond the
slots taken must hold the head, the copies waiting above R + 1 and every packet
that starts behind the head. With the window at 64, every slot taken and no copy
waiting, the sixteenth packet that starts behind an arriving head is a reorder
drop. Otherwise an ended packet at the run is released within a few cycles, and
a copy that received nothing is freed at its END.

Packet ends
~~~~~~~~~~~

An END fixes the entry's valid count v. Then:

- If none of its messages was received (every one was DUP, or v is 0), the
  entry is freed in the END's decision cycle, and its outcome of count 0 goes to
  the line's own outcome queue. When it held its first number's window slot,
  the entry of that number that started first among those left takes the slot
  over. The numbers it carries are settled, and the packets that received them
  stay in the index until E passes them, so nothing is lost.
- Otherwise the entry waits for the release step.
- When TRUNC is set, the entry's announced end raises the heartbeat mark as a
  heartbeat of number f + n would, with the END's event time and the packet's
  line and packet time. So a truncated packet reveals the numbers it announced
  and did not carry.

An END of a packet without an entry (duplicate packet, stale, session fault,
reorder drop) makes its outcome of count 0 in its decision cycle, on the line's
own outcome queue as well (see Packet outcomes). No END waits for the release
step or for room on ``m_po``.

Release and pass
~~~~~~~~~~~~~~~~

The release step acts once a cycle on the releasing session (the old session
during a drain and a flush, else the current one), with one of:

- a release of the head once it has ended: its run is E to its last valid
  number, its outcome has first index E - f and count f + v - E, and E moves
  past the run;
- a pass of an ended entry that is passed: it leaves the index with an outcome
  of count 0.

When both are possible, the release comes first. Among several entries to pass
any one may go first, because outcomes of count 0 are compared as a set. A head that is still arriving
is waited for. An arriving entry that becomes
passed, because E has moved past its announced last number, stops being a
candidate for the head and is passed after its END. When no entry is reached, E
waits at a hole or skips numbers declared lost.

E skips numbers declared lost: whenever E reaches the first number of a lost
record, it moves to one past its last number, and the next outcome with a count
above 0 has ``ATK_PO_GAP`` set. A lost record leaves when it is declared and its
numbers are settled from that cycle, while E skips them only when it gets there.
A run that starts above the end of the previous run of its session therefore
always has ``ATK_PO_GAP`` set.
At most four lost ranges wait above E, and a timeout or flush step that would
add a fifth waits. So the gap marker sits on the first packet
streamed after the missing numbers, whenever their record was sent. A truncated
head leaves E at its first missing number, and a reached entry continues from
there. At most one packet a feed is released or passed a cycle. The stream of a
feed is therefore each number once, in increasing order.

For example, with E = 153, P3 (161-163) held and a recovery packet 153-170
starting at the run: the recovery packet's messages 153-160 and
164-170 are first copies and 161-163 are DUP. It is the head and is released
from 153 to 170 at its END, E becomes 171, and P3 is passed. Had P3 been
161-175, it would have been released from 171 with first index 10 and count 5.

A head is released, or an ended entry passed, as soon as the release step sees
it (see Event engine and release step), while the release queue has room.

Window full
~~~~~~~~~~~

An early packet that is not a copy and finds every window slot taken is decided
in the first row that applies. Let L be the lowest early entry of its session
that is not ready (among entries with that first number, the one that started
first), and X the lower of L's first number and the heartbeat mark.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a ready entry of its session is still arriving
     - reorder drop
   * - the R stage or the record queue lacks room for a loss of two holes, or
       more than two lost ranges wait for E
     - reorder drop
   * - no such L, or f below L's first number
     - the numbers from R + 1 to f - 1 are declared lost (reason
       ``ATK_LR_WINDOW``), and the packet is at the run: it takes a ready entry,
       no slot, and its first copies get DELIVER
   * - f above L's first number, L has ended, and a packet at the run of its
       session whose END is not decided announces numbers above R
     - reorder drop, nothing declared
   * - f above L's first number, and L has ended
     - the numbers from R + 1 to L's first number minus one are declared lost
       (reason ``ATK_LR_WINDOW``), L becomes ready and leaves the window, and
       the packet takes L's slot as an early packet. It is early even when the
       numbers that L's run has received reach f, because the decision does not
       see R move over them
   * - f above L's first number, and L is still arriving
     - reorder drop, nothing declared

A packet at the run is one that took a ready entry (the rows at or below R +
1 and the window-full row above). The third row reads the lines' open packets,
which are exact, and R as the decision sees it. It keeps the loss from being
dropped when it is applied (see Holes and timeouts), which would leave the
packet and L in two slots.

Numbers declared at once are cut into holes at the heartbeat mark and at the
end of a reported gap, so each hole ends just below X, f or L's first number or
at the gap's last number, and each gets a gap record (unless reported) and then
its lost record.

For example, with window 1, 102 held and 101 arriving: 100 is declared lost and
101 is at the run, then 102 is released after it. With window 1, 102 held and
103 arriving: 100-101 are declared lost, 102 becomes ready and 103 is held.

With ``WINDOW`` 0 every early packet finds the window full, so a hole below an
early packet is declared at its start with reason ``ATK_LR_WINDOW``. A packet
that starts right after numbers that other lines received two or more port
cycles before its start is not early: on a feed whose A port is slower than B,
A's P1 can be the head and still arrive while B's P1 has ended, and B's P2
(first number = P1's last + 1) is then at the run and takes no slot. No number that a line has received is ever declared lost.
An early packet of a feed with window 0 while a ready packet is still arriving
is a reorder drop, and its numbers are taken from a later copy or declared lost
by the usual rules.

Quota refusals
~~~~~~~~~~~~~~

A REFUSED event of the current session outside a drain and a flush, while no
ready entry of the session is arriving and an early entry L is not ready,
declares the numbers from R + 1 to L's first number minus one lost with reason
``ATK_LR_QUOTA``, cut at the mark as above. L then becomes ready and is released
in its turn, which frees cells. Otherwise, or when the record queue lacks room
for two holes or more than two lost ranges wait for E, the event has no effect
on the holes.

Holes and timeouts
~~~~~~~~~~~~~~~~~~

A hole is open in a session context when every ready entry of the session has
ended and an early entry or the heartbeat mark lies above R + 1. It runs from
R + 1 to X - 1, where X is the lower of L's first number and the mark, L being
the lowest early entry that is not ready (see Window full).

Every entry gets a reveal time when it enters the index, and keeps it. It is
the start time of the earliest-started early entry above it (with a higher
first number) in its session at that moment, or its own start time when there
is none. A later entry never changes it, because ``now`` only grows, and it
stays when the entry that gave it leaves the index. The mark's reveal time is
the event time at which the mark first rose above R + 1, and it is kept until
the mark is cleared. The hole's reveal time is the earlier of L's and, while
the mark lies above R + 1, the mark's. The item whose start or event time it is
gives the records their line and packet time (on a tie L before the mark). A
ready packet that starts closes the hole, and if it ends without filling it,
the hole opens again with the same reveal time.

For example, 10-12 is held at time 0 above the lost 6-9, and 20 is held at
15 us. When 6-9 is declared lost, 10-12 is streamed and the next hole 13-19
takes its reveal time from 20, at 15 us. With a mark at 120 raised at time 0 and
a straggler 105-107 held at 12 us, the hole 101-104 keeps the mark's reveal
time 0.

The engine decides that a hole is to be declared lost and posts only its reason
and upper end X. The loss is applied at the R stage after the messages of that
stage's cycle, as a fourth line after A, B and R (see Event engine and release
step). Its range then runs from R + 1 as it is after those messages to just
below the lowest settled number above R + 1, and no further than X - 1. It is
empty when a fill has closed the hole, and an empty loss sends no record. The
numbers of a loss are settled from its R stage cycle on, so no message judged
later is a first copy of them, and a number is never both received and lost.
Every loss (timeout, window, quota or flush) is applied in this way.

A loss is dropped, and nothing of it is applied, when at its R stage a packet
of its context whose END was not decided before that cycle announces numbers at
or above R + 1 and either is at the run (see Window full) and starts at or
below the posted last number, or is early and starts at or below R + 1. The
engine sees the arriving entries some cycles late, and such a loss would
declare numbers that the packet still receives, which its release would then
stream as well. An early entry that has become ready counts too, because its
release runs from E to its last valid number and E skips a lost range only
when it reaches the range's first number. The hole is declared later by the usual rules, by
the timers or the flush once it is open again, and a window-full packet whose
loss was dropped stays at the run.

Timeouts run on ``now`` in every cycle, whether or not any line is active. The
age is ``(now_tq - reveal) mod 2^40`` read as signed, and a negative age counts
as zero. The timeouts are in ns and compare as ``4 * REORDER_TO`` and ``4 *
(REORDER_TO + RECOVER_TO)`` in ``tq`` units.

- When the age reaches ``4 * REORDER_TO`` and the hole is not reported, a gap
  record for R + 1 to X - 1 is sent. The hole is then reported while R + 1 stays
  at or below the last number of that record, so what a partial fill leaves of
  it gets no second gap record and keeps the gap's age.
- When the age reaches ``4 * (REORDER_TO + RECOVER_TO)``, the timer asks the
  engine for a loss step up to X - 1 with reason ``ATK_LR_TIMEOUT``, or
  ``ATK_LR_IMMEDIATE`` when both timeouts are zero. The loss is applied like
  every loss, and its lost record is sent after the gap record if that is still
  due. Its numbers are settled from then on, R moves to the end of the loss or
  beyond, and the mark is cleared when R + 1 reaches it.
- A reported hole can grow past its gap record's last number when a higher
  heartbeat raises the mark. Its lost record then ends at the gap's last number,
  and the rest is the next hole, which gets a gap record of its own. So every
  lost number has been in a gap record first.

With both timeouts zero a hole gets its gap and lost records as soon as it
opens. Whatever lies between the new R and the next early entry is the next
hole, with the reveal time of the new L, so each number is declared lost once,
in one record. During a drain and a flush the timeouts act on the old context only.
A time step of ``now`` (see Timebase) makes the ages of the holes open at that
moment wrong, because reveal times assume that ``now`` only grows.

A record that is due is sent within 24 cycles, provided the hole is still open
then and the record queue has room. A hole that closes within 24 cycles of being
due may or may not get it, so a model should accept either there, and tests keep
timeouts away from such races. The records carry the hole's revealing item, not
the cycle they leave.

For example, a heartbeat 153 arrives at T0 with E = 100 and nothing held, and
P3 (206-258) is held at T1 later. The hole is 100-152 with age from T0. Its lost
record is 100-152, and the next hole is 153-205 with age from T1.

Heartbeats
~~~~~~~~~~

A heartbeat is a PKT with the heartbeat flag and count 0. Its number H is the
next number its line will send. A heartbeat of a sequenced session refreshes its
session's silence timer. When H is above R + 1 (up to 2^31 - 1 above E), it
raises the session's heartbeat mark: the mark's number becomes the higher of H
and the mark. A mark that was clear takes the heartbeat's event time, line and
packet time as its reveal, and a raised mark keeps the reveal it has. A heartbeat
at or below R + 1 does nothing more. A heartbeat too far ahead of E is a session
fault and counted in ``ATK_CF_STALE``. The mark is cleared when R + 1 reaches
it. A heartbeat 2^30 above E therefore opens a hole of 2^30 numbers that is
declared in one lost record.

Recovery line
~~~~~~~~~~~~~

The recovery line is sequenced like A and B: its packets take entries, fill
holes and are streamed, and their verdicts follow the same table, but the join
path never joins them. A recovery packet that is a duplicate packet at its start
(every announced number at or below R) is a late recovery, counted in
``ATK_CF_LATE_RECOV``.

Sessions
~~~~~~~~

Each feed knows its current session, during a change the old session, and the
previous session with the E and key base it had when it was left. A PKT,
heartbeat or REFUSED event with session S is handled by the first row that
applies:

.. list-table::
   :header-rows: 1

   * - S
     - when
     - action
   * - the current session
     - always
     - sequenced in the current context
   * - the old session
     - the drain is running
     - sequenced in the old context
   * - any
     - no session since the feed was enabled (or reset)
     - first session: E is the event's own first number (H for a heartbeat)
   * - any
     - a drain or flush is running
     - stale
   * - the previous session
     - the current session has been silent for ``SILENCE_TO``
     - takeback: a session change to S with its saved E
   * - the previous session
     - otherwise
     - stale
   * - any other
     - always
     - session change to S with E = ``START_SEQ``

The session rules are applied in the session stage, cycle c + 2 of an event of
port cycle c, one event a cycle. A session change makes the current context the
old one and opens a new current context with the E of the table, R = E - 1, no
entry and no mark, at the end of the session stage of the event that caused it.
That event is then decided in the new context like any later one. Every session change, the first and takebacks included, is
counted in ``ATK_CF_SESSIONS``. A stale packet or heartbeat is counted in
``ATK_CF_STALE``, its messages get DROP and its outcome has count 0. REFUSED
events take part in the session rules but are never counted as stale.

The current session is silent when no PKT, heartbeat or REFUSED event of it has
been taken for ``4 * SILENCE_TO`` ``tq`` units, measured on ``now_tq`` up to
four cycles old. With ``SILENCE_TO`` 0 a previous-session event takes its
session back at once.

The first session starts at the first start event. When A's (2,3) starts in
one cycle and B's (1) in the next, A's start opens the session at E = 2, B's
packet is a duplicate packet, and its message 1 gets DUP, is not joined and is
in no record.

The old context stays open for a drain time, so that a lagging line can still
deliver what the leading line lost. Its packets are sequenced, its holes time
out and its head is released as usual, while the new session's packets take
entries behind it, get their verdicts and are joined, and wait for their
release. The drain ends in the first cycle T after the change (the session
stage of the event that made it) in which ``now_tq`` is at least ``4 *
DRAIN_TO`` past its value in the change cycle. ``DRAIN_TO`` should be at least
the largest skew between the feed's lines.

The drain also ends early, so that the new session's packets never find the
index full behind an old session stuck at a hole. The index count changes by
increments at every insert, free and removal. When a decision in cycle D during
the drain leaves fewer than ``ATK_SEQ_FREE_RESERVE`` = 8 entries free, the
drain ends in T = D + 2 as it would at ``DRAIN_TO``, and the flush below runs.
For a start of port cycle s that takes such an entry, old-session events of
port cycle s + 4 and later are therefore stale. For example, with the old session stuck at a hole below 4 held
entries, a drain of 50 us and the new session at 2.13 M packets a second, the
drain ends at the new session's 69th entry, the old hole is declared lost once
with reason ``ATK_LR_SESSION`` and the flush releases the 4 entries, and no
new-session packet is a reorder drop. An
early new-session packet that finds the window full during a drain or a flush
is a reorder drop, and REFUSED events have no effect on the holes then.

When the drain ends in cycle T, every old-session packet still arriving is cut:
it counts as ended with its messages of port cycles up to T - 2 as its valid
messages, and its messages of later port cycles get DROP. The cut enters the
END queue in T + 2 as an END of port cycle T - 2 would, in line order after the
ENDs of that port cycle. The flush never waits for the packet's own END to
release a cut entry. The port's writer owns the packet's cells until that END,
so a cut entry that received nothing is freed by its cut and sends its outcome
of count 0 at the decision of its packet's END, and a cut entry to be passed is
not passed before that decision. The cut also raises the old session's
heartbeat mark to the packet's announced end, as a heartbeat of number f + n
would, with the event time of an END of port cycle T - 2 and the packet's line
and packet time. So the numbers that the packet announced beyond its cut are a
hole of the old session, and the flush declares them lost with reason
``ATK_LR_SESSION``. A cut packet that took no entry (a duplicate packet or a
reorder drop) raises nothing, as its END would not. The END of a cut packet gives nothing else. A cut is not a
truncation, because the payload is stored whole, so the outcome of a cut packet
has ``ATK_PO_TRUNC`` clear and its count tells how many messages were streamed. Old-session events
whose session stage is T or later are stale. The old session is then flushed,
one step a cycle:

- When the head has ended or an entry is passed, it is released or passed as
  usual.
- Otherwise the open hole (see Holes) gets a gap record if it is not reported
  and then one lost record with reason ``ATK_LR_SESSION``, cut at the mark and
  at the end of a reported gap as for every declaration. The loss is a loss
  step of the engine, applied like any other.

An END whose session stage is T or earlier is taken before the cut, so that
packet has ended and is not cut. A flush step that needs a record waits while
the record queue is full. The flush ends when, for six cycles in a row, the
index as the release step sees it holds no old entry, the old mark is clear and
no start, loss or step of the old context is in flight. Numbers above every
entry are known only through the mark, which heartbeats, truncated ENDs and cuts
raise, so the flush needs no other hole. The old
session becomes the previous one with its final E (and key base) saved, its
context is freed, and the current session's releases, holes and timeouts start.
Its entries are released from its E, and its holes open with the reveal times of
its entries, so a hole older than the timeouts gets its records at once.

For example, after reset line A already sends S2 while line B still sends S1.
S2 is taken first, then B's S1 packet starts a new session and S2 packets are
stale after the drain. Once S1 has been silent for ``SILENCE_TO`` ns, the next
S2 packet takes S2 back at its old E, and S1 packets are stale from then on. The
numbers of S2 that were dropped as stale meanwhile form an ordinary hole.

Feed disable and enable
~~~~~~~~~~~~~~~~~~~~~~~

A write that clears ``ENABLE`` of a feed takes effect in cycle D, the first
cycle of its response. From D on the ports admit no new packet of the feed
(its frames count as IGNORED), and the sequencer takes no heartbeat or REFUSED
event of the feed. Every packet of the feed that a port has accepted for
admission (its headers decided while the feed was enabled) and whose END it has
not sent by D is abandoned, and so is a heartbeat of the feed still waiting in
a port. What happens to a packet depends on how far its port has walked it.

- A packet that has released no message by the end of cycle D releases none
  from then on. Its port sends its PKT when the admission response comes, if it
  has not done so, then its END at once with INDEX 0 and TRUNC set, and marks
  it to the buffer (see Abandoned packets in the port section). Its payload is
  stored as usual. The buffer frees its cells once the payload has ended and
  its outcome has come, and never streams it. A packet whose admission is
  refused after D gives its REFUSED event and refusal record as usual.
- A packet that has released messages by then goes on to its END as before,
  and its later messages get DROP.

The sequencer handles the packets it holds and the packets still arriving as
follows. Messages of packets still arriving get DROP from the cycle after D on.
Every ended entry is passed through the release step, one a cycle, and every
packet still arriving gets an outcome of count 0 at its END, so the buffer frees
all their cells. Outcomes already sent are streamed as usual. Records already
queued are sent, and no new hole, gap or lost record is made. Other feeds are
not touched.

STATUS.ABANDONING of the feed is set while an abandoned packet or an entry of
the feed's sequencer is left in the block:

- every abandoned packet and heartbeat, in its port, from D until its END (or
  its REFUSED event, or the heartbeat's PKT) has been on the port's event bus;
- a packet that released no message, in the buffer, from the port's mark
  until its last cell is back on the free list;
- every entry of the feed's index, in the sequencer, from D until the index is
  empty and the buffer has taken the outcome of the last release or pass. The
  passes take at most 8 cycles an entry while the buffer takes the outcomes
  (640 cycles for a full index).

The sequencer shows its part on ``passing``. The output rises in the cycle
after ``cfg_feed`` shows ENABLE clear, because the entry is registered, and
falls in the cycle after the handshake of the last such outcome on ``m_po``.
The passed packets go on the feed's delivery list like any outcome of count 0,
and the lane frees them when they reach its head. ABANDONING does not wait for
that, because a packet with a count above 0 ahead of them may wait for its
consumer.

The bit is set by D + 2, so every access that starts after the disable's
response sees it. It does not rise when no packet or heartbeat of the feed was
waiting or being walked in a port at D and the feed's index was empty. Once
clear it stays clear until the next disable, because the ports accept no packet
of a disabled feed, and an entry made after D leaves the index in the next
cycle while its packet is still covered by its port or the buffer. While it is
set, a CTRL write that sets ``ENABLE`` is refused (SLVERR, nothing changes), and
so is a LINES write, because the sequencer follows the abandoned packets on the
ports they came from. The host that wants the feed back polls STATUS until
it reads 0 and then writes CTRL. A packet that had released messages is covered
only up to its END. If its outcome has a count above 0, it is then streamed at
its consumer's pace whatever ABANDONING shows.

Setting ``ENABLE`` again clears the sessions, E, the index, the heartbeat mark
and the skew history. Because the enable waits for ABANDONING, no event of a
packet decided before the disable reaches the sequencer after the enable, every
packet cut off before its first message has had its outcome and has freed its
cells, and every ended entry has been passed to the buffer. The first packet
after the enable starts the first session at its own first number. A packet
from before the disable that still waits for its consumer comes first on the
stream.

A/B skew
~~~~~~~~

Each feed keeps a history of the last ``ATK_SEQ_HISTORY`` = 16 packet starts on
lines A and B, each with its line, session, first number and packet time (TQ of
the PKT event). Every PKT event of a sequenced session on A or B that is not a
heartbeat is written, whatever becomes of the packet, after its own lookup. The
lookup finds the most recent history entry of the other line with the same
session and first number:

- When there is one, a skew sample ``tq(B) - tq(A)`` (A leading is positive,
  low 32 bits) goes to ``m_sk`` and ``ATK_CF_SKEW`` pulses.
- When there is none and the packet's first number is at or below R as its
  start's decision sees it, the packet is a lagging copy whose partner has
  left the history or had other boundaries. No sample is made, and ``ATK_CF_SKEW`` pulses as well.
- Otherwise (a leading copy) nothing happens.

So ``ATK_CF_SKEW`` counts lookups of lagging copies, and the lookups that gave
no sample are that count minus the count of the feed's skew histogram. Entries of
a session leave the history when its flush ends, and a lead of more than 16
packet starts on A and B together gives no sample. A sample leaves with the
decision of its start, so at most one leaves a cycle.

Packet outcomes
~~~~~~~~~~~~~~~

Every admitted packet (PKT without the heartbeat flag) gets exactly one outcome.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ATK_PO_CELL``
     - head cell from the PKT event
   * - ``ATK_PO_FIRST``
     - E - f at the release, the index of the first streamed message (0 when
       none)
   * - ``ATK_PO_COUNT``
     - number of streamed messages; 0 frees the packet
   * - ``ATK_PO_GAP``
     - E skipped numbers declared lost, in either session, since the previous
       outcome with a count above 0
   * - ``ATK_PO_RECOVERED``
     - the packet came on the recovery line
   * - ``ATK_PO_HELD``
     - the packet was early (held), whatever its count
   * - ``ATK_PO_LINE``
     - line of the packet
   * - ``ATK_PO_TRUNC``
     - the port's END had TRUNC set (the packet ended before its count). A cut
       at the drain end leaves it clear

A released packet's outcome is made at its release. An outcome of count 0 is
made in the decision of the packet's END (no message received, duplicate
packet, stale, session fault, reorder drop, abandoned, cut by a flush), at the
pass of an ended entry, or at the pass of an ended entry after a disable. It is never sent before the packet's END.
A release is never sent before the verdicts of the packet's messages, and the
release of a cut packet can come before its END (see Sessions).
Outcomes with a count above 0 leave in stream order, which is number order, so
the buffer's delivery list follows the numbers. Outcomes of count 0 leave in the
order they are made. A model should compare the outcomes with a count above 0 as
a sequence and those of count 0 as a set.

The outcomes of the release step wait in the release queue of 4, and the
outcomes made at an END in a queue of 4 for each line. The output takes the
four queues in turn, one outcome a cycle. The release step waits while the
release queue is full, and an END never waits. ``m_po_ready`` may be held low.
The buffer takes one outcome a cycle across all feeds, and the start grant
passes at most one packet a cycle for the whole block, so the buffer takes a
feed's outcomes at least as fast as its packets end. Three lines of 69-byte
frames at line rate end 0.28 packets a cycle on one feed, of which the line
queues take the copies, and a burst of releases waits in its own queue. So a
queue of four a line covers the bursts of ENDs, and the traffic has no limit of
outcomes waiting on a line to keep.

Records
~~~~~~~

Gap and lost records go to ring 2 and reorder-drop records to ring 3.

.. list-table::
   :header-rows: 1

   * - field
     - gap (``ATK_RK_GAP``)
     - lost (``ATK_RK_LOST``)
     - reorder drop (``ATK_RK_REORDER``)
   * - ``ATK_REC_FEED``
     - feed
     - feed
     - feed
   * - ``ATK_REC_FEED2``
     - line of the revealing packet or heartbeat
     - as gap
     - line of the packet
   * - ``ATK_REC_PORT``
     - 0
     - 0
     - the line's port from the feed entry
   * - ``ATK_REC_SEQ_FIRST``
     - first number of the hole (R + 1)
     - as gap
     - f
   * - ``ATK_REC_SEQ_LAST``
     - last number of the hole, inclusive
     - as gap
     - announced count n in bits 143:128
   * - ``ATK_RF_LOST_REASON``
     - 0
     - ``ATK_LR_TIMEOUT``, ``ATK_LR_WINDOW``, ``ATK_LR_QUOTA``,
       ``ATK_LR_SESSION`` or ``ATK_LR_IMMEDIATE``
     - 0
   * - ``ATK_REC_TQ_EVENT``
     - packet time (TQ of the PKT event) of the revealing packet or heartbeat
     - as gap
     - packet time of the packet

For a hole declared by a window-full packet, that packet is one of the items
that can reveal it, with its start cycle's ``now_tq``.

Records leave on ``m_rec`` at most one a cycle, under AXI-Stream rules, so a
record and its ring stay on the output until ``m_rec_ready`` takes them. Gap and
lost records leave in the order they are made, and a reorder-drop record may
pass a gap or lost record that waits in its queue. The queues keep four holes (a
gap and a lost record each) and eight reorder-drop records.

A gap or lost record is never dropped. While ``m_rec_ready`` is low the hole
queue fills, and then:

- a timeout or flush step waits until the queue has room, and the hole keeps
  its reveal time meanwhile,
- a window-full start finds no room for a loss and is a reorder drop (see
  Window full),
- a REFUSED event has no effect on the holes (see Quota refusals).

A reorder drop cannot wait, because its start is decided at a fixed cycle. One
that finds its queue full makes no record, ``m_rec_drop`` pulses for a cycle
and ``ATK_CF_REORDER`` still counts it. With ``m_rec_ready`` high the drop
queue never overflows, because reorder drops come at most one a cycle with the
starts, and the hole queue lacks room for a window-full or quota loss only when
holes come faster than one every eight cycles. Tests avoid this, so random
traffic makes no window-full or quota decision within eight cycles after the
decision of a loss that declared numbers. A model should compare records as a
set per ring.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - counter
     - pulse
   * - ``ATK_CF_DELIVERED``
     - number of DELIVER and HELD verdicts in the cycle
   * - ``ATK_CF_DUPLICATE``
     - number of DUP verdicts in the cycle
   * - ``ATK_CF_HELD``
     - per early packet that takes an entry, copies included
   * - ``ATK_CF_GAPS``, ``ATK_CF_LOST``
     - per gap record, per lost record
   * - ``ATK_CF_STALE``
     - per stale packet or heartbeat, per session fault
   * - ``ATK_CF_SESSIONS``
     - per session change, the first and takebacks included
   * - ``ATK_CF_REORDER``
     - per reorder drop
   * - ``ATK_CF_LATE_RECOV``
     - per late recovery packet
   * - ``ATK_CF_SKEW``
     - per lookup of a lagging copy on A or B, with or without a sample

The verdict counters pulse with the verdicts. Other pulses of one cycle that
come from more than one line are spread over the following cycles, so a model
should compare counters as totals after the traffic settles.

Meeting requests
~~~~~~~~~~~~~~~~

Events of one feed meet in the three steps of Event engine and release step.
The message path takes the messages of a cycle in line order and then the loss
applied in that cycle. The engine decides its events one a cycle, a start in
s + 4 and the ENDs and loss steps in the cycles between, and every decision
sees the state that the table of that section gives. The release step acts
once a cycle on the entries it sees three cycles late. Rules that ordered
several starts, losses or ends inside one cycle are replaced by this order.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - messages of one number on several lines in one cycle
     - A before B before R: the first line's message is received, the others get
       DUP
   * - a start and the messages of other lines just before it
     - the start sees the messages of port cycles up to s - 2. A start whose
       first number follows numbers received in s - 1 or s is early
   * - starts in consecutive cycles
     - each is decided four cycles after its port cycle and sees the decisions
       before it as the table gives them, including a window-full or quota loss
       of the start before it
   * - ENDs in one cycle and a start
     - the ENDs wait in the queue in line order and the start goes first. A
       start of port cycle s sees an END of port cycle e only when the END was
       decided before s + 4, which needs e to be s - 3 or earlier
   * - a loss and a message of one number
     - the message first when it reaches the R stage no later than the loss:
       the loss then stops below it. Otherwise the number is lost and the
       message gets DUP
   * - a timeout and a fill
     - as a loss and a message. A timeout's loss step is decided in a cycle
       without a start or END, so it may come some cycles after it is due, and
       a model accepts either result near the due time
   * - a window-full loss and a timeout
     - in the order the engine decides them. The later one sees the earlier
       one's last number and declares only what is left
   * - a release and a start
     - the start sees the index count after every release before its decision
       cycle, and nothing else of the release step
   * - a release and an END
     - the END's entry is a candidate of the release step three cycles after
       the END's decision
   * - a drain end and an old-session start
     - a start whose session stage is the drain-end cycle or later is stale
   * - a heartbeat and a start
     - in the order of their port cycles. The mark is read only where a loss is
       applied, which cuts the loss at the mark as it stands then
   * - a truncating END and a start
     - as an END and a start: the mark is raised when the END is decided
   * - an END that frees an entry and a start of its first number
     - the start is a copy of it unless the END was decided before the start's
       decision cycle
   * - a session change and a release
     - the release acts on the old context until the flush ends, and the new
       context opens at the session stage of the event that makes the change

Limits
~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - bound
   * - index entries a feed, both sessions
     - ``ATK_SEQ_ENTRIES`` = 80; a start beyond it is a reorder drop, even at
       R + 1
   * - coverage list intervals a feed, both sessions
     - ``ATK_SEQ_INTERVALS`` = 80, never full
   * - window slots
     - ``WINDOW`` first numbers, 0 to 64
   * - free entries below which a drain ends
     - ``ATK_SEQ_FREE_RESERVE`` = 8
   * - PKT, heartbeat and REFUSED events
     - one a cycle for the whole block, through the start grant
   * - END queue
     - ``ATK_SEQ_QUEUE`` = 8 ENDs, five waiting at most while each line starts
       at most one packet every eight cycles
   * - verdict latency
     - ``ATK_SEQ_LAT`` = 5 cycles, exactly
   * - start decision
     - 4 cycles after its port cycle, always
   * - lost ranges waiting above E
     - four
   * - skew history
     - ``ATK_SEQ_HISTORY`` = 16 starts on A and B a feed
   * - record queues
     - four holes (eight records), which wait for ``m_rec_ready``, and eight
       reorder-drop records, dropped with a pulse of ``m_rec_drop`` when full
   * - outcome queues
     - four of the release step, and four made at END on each line
   * - distance from E
     - below 2^31 for packets and heartbeats
   * - engine decisions
     - one a cycle a feed
   * - releases and passes
     - one a cycle a feed, releases that depend on each other every third
       cycle
   * - record after it is due
     - within 24 cycles while the hole is open and the queue has room
   * - outcomes after a disable
     - N ended entries within 8 N cycles while the outcome queue has room
       (640 cycles for a full index), counted from the cycle after the first
       cycle in which ``cfg_feed`` shows ENABLE clear to the handshake of the
       last pass on ``m_po``, and every arriving packet at its END
   * - sessions
     - a current, an old (during drain and flush) and a previous; a third
       session is stale until the flush ends

Findings of the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two Murphi models check these rules (``make model``). Their set-ups, checks and
counterexamples are given in the Verification document, section Murphi models.
The feed-protocol model runs one feed at message level with numbers 1 to 3,
windows of 0, 1 and 2, and seven set-ups (reordering with copies, different cuts
on A and B, window 1, window 0, holes declared at once, a session change and a
takeback). The coverage-list model follows the received intervals and the lines'
cursors cycle by cycle with numbers up to 4.

Their counterexamples settled these rules:

- Window slots count waiting first numbers, so a copy keeps the slot of an
  entry that was freed before it.
- The count-0 outcome of a packet cut at the drain end is sent at its END.
- A slow head holding back the index is a stated limit (see Packet index).
- The first session starts at the first start event of the feed.
- A loss takes R + 1 after the messages of its cycle and never declares a
  settled number.

The coverage model serves starts through one search port, oldest first, and
applies the list changes of a cycle in line order. Neither is a rule of the
interface, which fixes only the verdicts and their latency. Packet times and
ages, windows above 2, the skew history, counters, feed disable and the pace of
the record and outcome queues are left to the simulations and the proof.

Packet buffer and output streams
--------------------------------

The packet buffer (``atk_pkt_buffer``) holds the UDP payload of every admitted
packet in 256-byte cells until the packet has been streamed to its feed's
``m_axis`` output or dropped. It contains one writer per port, the cell
allocator, the queue manager with the per-feed delivery lists, and one reader
lane (``atk_out_lane``) per port index.

Ports
~~~~~

Buses of several ports or feeds are flattened, element ``i`` at ``[i*W +: W]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_adm_valid``, ``s_adm_ready``
     - in, out
     - NUM_PORTS each
     - admission request per port, at header time
   * - ``s_adm_feed``, ``s_adm_line``, ``s_adm_bytes``
     - in
     - NUM_PORTS x 5, 2, 16
     - feed, line and UDP payload length of the request (the line is not used)
   * - ``m_admr_valid``, ``m_admr_ok``, ``m_admr_quota``
     - out
     - NUM_PORTS each
     - response pulse, admitted, refused by the feed quota
   * - ``m_admr_cell``
     - out
     - NUM_PORTS x 10
     - head cell of an admitted packet, zero on a refusal
   * - ``s_pl_valid``, ``s_pl_ready``, ``s_pl_last``
     - in, out, in
     - NUM_PORTS each
     - payload of admitted packets, realigned to byte 0
   * - ``s_pl_data``, ``s_pl_keep``
     - in
     - NUM_PORTS x DATA_W, DATA_W/8
     - payload beat and byte enables
   * - ``s_po_valid``, ``s_po_ready``, ``s_po_data``
     - in, out, in
     - NUM_FEEDS, NUM_FEEDS, NUM_FEEDS x ATK_PO_W
     - packet outcomes from the sequencers
   * - ``s_abandon_valid``, ``s_abandon_cell``, ``s_abandon_feed``
     - in
     - NUM_PORTS each, x 10, x 5
     - marks of abandoned packets from the ports, no ready
   * - ``feed_abandoned``
     - out
     - NUM_FEEDS
     - the feed has marked packets whose cells are not all back on the free
       list
   * - ``m_axis_*``
     - out (``tready`` in)
     - per feed
     - output stream, ``tuser`` on the first beat only
   * - ``cfg_feed``
     - in
     - NUM_FEEDS x ATK_FT_W
     - feed table
   * - ``init_done``
     - out
     - 1
     - the free list has been filled after reset
   * - ``cnt_out``
     - out
     - NUM_FEEDS x ATK_CO_W
     - counter pulses
   * - ``snapshot``
     - in
     - 1
     - the counter snapshot pulse of the register block, restarts every peak
   * - ``free_cells``
     - out
     - 11
     - cells neither allocated nor reserved (FREE_CELLS)
   * - ``feed_cells``, ``feed_cells_peak``
     - out
     - NUM_FEEDS x 11 each
     - each feed's cells in use and their highest count since the last snapshot (CELLS, CELLS_PEAK)

Feed table fields
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Use in the buffer
   * - ``ATK_FT_ADM_QUOTA``
     - cells the feed may hold in the buffer, checked at admission
   * - ``ATK_FT_LANE``
     - reader lane of the feed; the low log2(NUM_PORTS) bits are used
   * - ``ATK_FT_OUT_EN``
     - 0 discards the feed's packets instead of streaming them
   * - ``ATK_FT_OUT_QUOTA``
     - output backlog in cells above which the oldest waiting packets are dropped

The lane of a feed must only be changed while its output is disabled and its
delivery list is empty. A change under traffic can split one packet across two
lanes.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

``rst`` clears every list, counter and lane. After ``rst`` falls the free list is
filled with one cell a cycle, so ``init_done`` rises NUM_CELLS cycles later
(1,024 in the large build, 256 in the small). Until then ``s_adm_ready`` is low.
``s_pl_ready`` and ``s_po_ready`` are low during reset and in the first cycle
after it, and ``m_axis_tvalid`` is low until a packet has been stored. Packets
held when ``rst`` was asserted are lost, and their cells return with the refill.

Admission
~~~~~~~~~

A request asks for ``cells = max(1, ceil(bytes / 256))`` cells. It is admitted
when both of these hold at the time it is decided:

- the feed's cells in the buffer plus ``cells`` do not exceed ``ATK_FT_ADM_QUOTA``;
- at least ``cells`` free cells are not yet reserved by other packets.

All of a packet's cells are reserved at admission, so the payload can never run
out of cells. A refused request gets ``m_admr_ok`` low. ``m_admr_quota`` is high
when the feed quota failed, whether or not cells were also short, and low when
only free cells were short. A refused packet must send no payload.

A feed's count rises by the packet's cells in the cycle its ``m_admr_valid`` pulse is high with
``m_admr_ok``, and ``feed_cells`` and ``free_cells`` show each count one cycle after the count changes.

Every request gets exactly one response, on its own port and in request order.
The response comes two cycles after the handshake when a free cell is waiting
in the prefetch, later otherwise. One request a cycle is taken across all ports,
in round-robin order, so when every port asks at once a request waits at most
NUM_PORTS - 1 cycles for ``s_adm_ready``. A port whose writer already has two
admitted packets waiting for payload is not granted until one starts.

Payload
~~~~~~~

Each port sends the payload of its admitted packets in admission order, every
beat full except the last, with ``s_pl_keep`` contiguous from byte 0. A packet
whose last beat comes before ``bytes`` have arrived is truncated: it is stored as
received, its unused reserved cells are released at its last beat, and its
stream has the truncated flag set. Sending more than ``bytes`` is a protocol
error. The payload may be sent at one beat a cycle on every port at once, and
``s_pl_ready`` falls only when the port's staging buffer (two stripes of
NUM_BUF_BANKS beats) is full.

Packet outcomes
~~~~~~~~~~~~~~~

Each admitted packet gets exactly one outcome on its feed's ``s_po_*``, naming
the packet by its head cell. Outcomes of one feed arrive in delivery order, and
that order is the order of the feed's stream. An outcome may arrive before or
after the packet's last payload beat. One outcome a cycle is taken across all
feeds, in round-robin order.

- An outcome with count above 0 puts the packet on the feed's delivery list. It
  is complete, and can be streamed, once its last payload beat has been stored.
- An outcome with count 0 delivers nothing. The packet still goes on the list
  and is freed once its payload has ended and it reaches the head. It is taken
  off the head even while the feed's stream is stalled. The outcome may come
  before the last payload beat (a feed disabled while its packets arrive), and
  the cells are then freed only after the writer has stored that beat. Because
  the list keeps delivery order, such a packet holds back the later packets of
  its feed until its payload ends.

A packet waiting in the sequencer's index is on no list. Its outcome is sent
when it is released or freed, and the buffer appends it like any other. The
buffer does not read ``ATK_PO_HELD`` or ``ATK_PO_LINE``.

Abandoned packets
~~~~~~~~~~~~~~~~~

A port marks a packet it abandoned on ``s_abandon_*`` by its head cell and
feed, two cycles before the packet's END appears on its event bus, and so
before the packet's outcome can come. Its outcome, which has count 0, may come before or after its
last payload beat. It does not go on the feed's delivery list but on the
discard list of the feed's lane, and the lane frees the packet once its payload
has ended, whatever the feed's stream is doing. The packet is never streamed,
holds back no other packet and pulses no counter. ``feed_abandoned`` of the
feed is set from the second cycle after the mark and falls in the second cycle
after the free list has taken the packet's last cell. A cell that the lane's
walker has freed waits in the lane's free queue until the allocator takes it,
and the bit covers that wait.

An abandoned packet's outcome must come after its mark, which the ports ensure,
so a sequencer may send it at any time after the packet's END. Every other
outcome is handled as above, whether or not the feed is enabled.

Output streams
~~~~~~~~~~~~~~

A complete packet at the head of its feed's list is streamed whole, as stored:
the UDP payload from its first byte, every beat full except the last, and
``tlast`` on the last beat. The packet is streamed even when only part of its
messages was delivered. ``tuser`` of the first beat carries the fields below, and
every other beat has ``tuser`` zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - first delivered index (``ATK_PO_FIRST``)
   * - 31:16
     - delivered count (``ATK_PO_COUNT``)
   * - 32
     - gap marker: the outcome's gap bit, or an earlier packet of the feed was
       dropped by the output quota since the last streamed packet
   * - 33
     - recovered (``ATK_PO_RECOVERED``)
   * - 34
     - truncated: the outcome's TRUNC bit, or fewer bytes arrived than were admitted
   * - 63:35
     - zero

Packets of one feed are streamed in delivery order and never interleave. Feeds
that share a lane alternate cell by cell, so a feed whose consumer holds
``tready`` low stops only its own stream.

Output enable and output quota
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``ATK_FT_OUT_EN`` low every packet of the feed that reaches the head of its
list is freed without being streamed and counted as discarded. No gap marker
follows a discard.

A packet starts when the lane takes it off the list to stream it, which is when
``ATK_CO_PACKETS`` pulses, and a started packet is always finished. The enable
is read at that moment, so a packet taken off before the enable falls is
streamed whole, up to its ``tlast`` and at the pace of its consumer, while the
packets behind it are discarded. The feed's stream never ends without
``tlast``, and other feeds, those of the same lane included, are not affected.

The buffer does not read ``ATK_FT_ENABLE``. When a feed is disabled under
traffic, its sequencer sends count 0 outcomes for the packets it holds and for
those still arriving. A packet whose stream has started is finished as above,
and the count 0 packets behind it are freed as they reach the head, even while
its consumer holds ``tready`` low. The packets the ports abandoned go to the
discard list instead (see Abandoned packets), so they are freed even when
complete packets wait on the list for a stalled consumer.

The output backlog of a feed is the sum of the reserved cells of its packets
that are complete and still wait on its delivery list, count 0 packets
included. The packets that the lane has taken off the list no longer count.
The lane takes a feed's next packet off the list as soon as the last cell of
the packet before it has an output slot. While its consumer holds ``tready``
low the lane therefore takes at most ``5 + floor(4 / b)`` packets ahead of the
consumer, where ``b`` is the fewest beats of a streamed packet, because it
holds one packet that waits for an output slot, one cell in each of the feed's
four output slots and the packets whose beats all sit in the feed's four-beat
skid. A streamed packet has at least 22 bytes (the sequenced-UDP header and
the length field of one message), which is two beats in the large build and
three in the small, so the bound is seven packets in the large build and six in
the small. Only the packet that waits for a slot still holds cells in the
buffer, because a cell is freed once its beats are in its output slot. While
the backlog is above ``ATK_FT_OUT_QUOTA`` the packet at the head of the list is
taken off as soon as it is complete. A packet with count above 0 is then freed,
counted as an output drop, and the next streamed packet of the feed has the gap
marker. A packet whose stream has started is never cut.

Output drops keep a stalled consumer from filling the buffer. A feed's cells
are its backlog plus the packet being streamed plus the packets still arriving
(at most two a port, one receiving payload and one admitted behind it), plus
one packet of overshoot. The output backlog therefore never causes an
admission refusal when

``ATK_FT_ADM_QUOTA >= ATK_FT_OUT_QUOTA + (2 * NUM_PORTS + 2) * Cmax``

where ``Cmax`` is the largest packet of the feed in cells. The output quota
itself must cover the complete packets that wait while the consumer keeps up.
In the tests four maximum-size packets (64 cells) never caused a drop.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit of ``cnt_out`` (per feed)
     - Pulse
   * - ``ATK_CO_PACKETS``
     - a packet starts streaming
   * - ``ATK_CO_OUT_DROP``
     - a packet is dropped by the output quota
   * - ``ATK_CO_DISCARD``
     - a packet with count above 0 is discarded because the output is disabled

Meeting requests
~~~~~~~~~~~~~~~~

- Several ports requesting admission in one cycle are served one a cycle in
  round-robin order. A feed's quota is checked against the requests decided
  before, so the order decides which of two competing requests is refused.
- An admission and a writer needing its next reserved cell in the same cycle:
  the admission takes the prefetched cell first.
- Outcomes of several feeds in one cycle are appended one a cycle in
  round-robin order.
- An outcome and the last payload beat of the same packet in one cycle: the
  packet is complete at once.

Verification numbers
~~~~~~~~~~~~~~~~~~~~

- Back-to-back 92-byte frames of one 24-byte message (46 payload bytes) on
  every port at line rate must be accepted with ``s_pl_ready`` never low and
  every admission granted within NUM_PORTS + 2 cycles, whether every packet
  delivers or every second port carries count 0 copies.
- With every consumer ready and line-rate input, a packet starts streaming
  within 300 cycles of the later of its completion and the end of the previous
  packet of its feed. The bound must hold for the other feeds while one feed's
  consumer is stalled, and the stalled feed must not be refused admission.
- After the traffic stops and the streams drain, every cell is back on the free
  list and every feed holds 0 cells.

Join crossbar and join banks
----------------------------

Every port hands its join operations to the crossbar (``atk_join_xbar``), which
queues them per bank. Each bank (``atk_join_bank``) keeps the entries of its
keys in two tables and decides one operation a cycle. Its decisions leave as
records (``m_rec_*``) and join samples (``m_js_*``).

Join crossbar
~~~~~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_jop_valid``, ``s_jop_ready``
     - in, out
     - NUM_PORTS each
     - operations, one bus a port
   * - ``s_jop_data``
     - in
     - NUM_PORTS x ATK_JOP_W
     - operation, bank in ``ATK_JOP_BANK``
   * - ``m_jop_valid``, ``m_jop_ready``
     - out, in
     - NUM_BANKS each
     - head of each bank queue
   * - ``m_jop_data``
     - out
     - NUM_BANKS x ATK_JOP_W
     - operation

Behaviour
^^^^^^^^^

- A port offers at most one operation a cycle. Every copy is joined at its
  arrival, including a message of a held packet, so there is no second input
  for replayed operations.
- The bank is ``ATK_JOP_BANK`` modulo NUM_BANKS. Every bank has a queue of
  ``2 x NUM_PORTS`` entries (rounded up to a power of two) that accepts up to
  one operation from every port in the same cycle.
- Operations enter a bank queue in the cycle they are admitted, and operations
  admitted in one cycle enter in ascending port order. This is the order in
  which the bank decides them, so two copies of one key offered in the same
  cycle are decided in port order.
- When a queue has fewer free entries than requesting ports, ports are
  admitted in priority order starting from the bank's priority pointer. The
  pointer then moves to the first port that was refused, so a refused port is
  first in line the next time.
- A port that cannot be admitted keeps its operation and lowers ready.
  Nothing is dropped.
- With every bank ready, a port waits at most NUM_PORTS cycles at the head of
  its input slice, and at most NUM_PORTS + 2 cycles for ``s_jop_ready``.
- An operation offered at cycle c reaches ``m_jop_valid`` at c + 2 when its
  bank queue is empty.

Join bank
~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_jop_valid``, ``s_jop_ready``, ``s_jop_data``
     - in, out, in
     - 1, 1, ATK_JOP_W
     - operations from the crossbar
   * - ``cfg_domain``
     - in
     - NUM_DOMAINS x ATK_DT_W
     - window and members of each domain
   * - ``cfg_sweep_interval``
     - in
     - 16
     - cycles between guaranteed sweeper slots, 0 disables the guaranteed slot
   * - ``cfg_aging_guard``
     - in
     - 32
     - tq units added to the window before the sweeper ages an entry
   * - ``now_ts``
     - in
     - 64
     - block time, ``now_tq = now_ts[53:14]``
   * - ``m_rec_valid``, ``m_rec_ring``, ``m_rec_data``
     - out
     - 1, 2, 256
     - one record a cycle at most, no ready
   * - ``m_js_valid``, ``m_js_ready``, ``m_js_data``
     - out, in, out
     - 1, 1, ATK_JS_W
     - one sample for every match
   * - ``init_done``
     - out
     - 1
     - rows cleared
   * - ``cnt_bank``
     - out
     - ATK_CB_W
     - counter pulses

Entries
^^^^^^^

A key has one candidate bucket in each table (``ATK_JOP_BKT0`` and
``ATK_JOP_BKT1`` modulo NUM_BUCKETS). A bucket holds NUM_WAYS entries. An entry
holds the fingerprint, domain, first time (tq), first feed, first slot, slot
mask and the bucket it could occupy in the other table. A stash of
2 x NUM_WAYS more entries holds keys whose two buckets were both full. A lookup
searches the ways of table 0, then table 1, then the stash, and takes the
first entry whose fingerprint and domain equal the operation's.

Outcomes
^^^^^^^^

The delay is ``d = (tq - tq_entry) mod 2^40`` read as signed, and the window
is inclusive (``|d| <= window``).

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Record
     - Counters
   * - hit, in window, slot already in the mask
     - duplicate, entry unchanged
     - none
     - OPS, DUPLICATES
   * - hit, in window, new slot
     - match, slot added to the mask
     - match, ring 0, and a sample
     - OPS, MATCHES
   * - match and the mask now covers the domain's members
     - entry freed
     - match with the complete flag
     - OPS, MATCHES, COMPLETIONS
   * - hit outside the window
     - stored entry replaced by the arrival, in place
     - unmatched with the inline flag, ring 1
     - OPS, AGED, INSERTS
   * - miss, a free way in either bucket
     - insert into the less loaded bucket, table 0 on a tie, lowest free way
     - none
     - OPS, INSERTS
   * - miss, both buckets full, stash not full
     - insert into the lowest free stash entry
     - none
     - OPS, INSERTS
   * - miss, both buckets and the stash full
     - the older of the two buckets' oldest ways is evicted and replaced
     - evicted, ring 3
     - OPS, INSERTS, EVICTED

Rules that verification needs:

- A match reports the earlier copy as first and ``delay >= 0``. When the
  arrival is the earlier copy (``d < 0``), the entry takes its time, feed and
  slot. The record then has the shift flag, ``delay = shift = -d``, the arrival
  as first feed and the entry's old first feed as late feed. With three or
  more members, a host adds the shift to the earlier records of the key to
  rebase them on the new first copy.
- The record mask is the mask after the update. The sample's slot is the late
  copy's slot and its delay is the record's delay.
- The oldest way of a bucket is the one inserted first (insertion order, not
  time). An entry moved into a bucket by relocation counts as inserted then,
  and so does an entry replaced in place by an arrival outside the window. Of
  the two oldest ways, the one with the earlier first time is evicted, table 0
  when both times are equal (``d = 0``).
- An unmatched or evicted record reports the entry as stored and its age
  (``tq - tq_entry`` of the operation, or ``now_tq - tq_entry`` for the
  sweeper) in the delay field. The field holds bits 31:0 of the difference, so
  an arrival earlier than the entry gives a negative age in two's complement.
- A domain index at or above NUM_DOMAINS reads window 0 and no members.

Stash and relocation
^^^^^^^^^^^^^^^^^^^^

We keep an entry out of a full bucket pair in the stash instead of evicting a
live one. In idle cycles the bank relocates stash entries. One relocation tries
one way of one of the entry's two full rows: if that row has a free way the
entry goes there, else if the bucket the way could move to has a free way, the
way moves there and the stash entry takes its place. Failed tries step to the
next of the 2 x NUM_WAYS ways and wrap. A stash entry that is matched,
completed or aged behaves as a row entry does.

At 74% occupancy of the large build's bank (12,124 live keys of 16,384,
uniformly random keys, two members, about 0.3 operations a cycle) about 11% of
inserts go to the stash and every one is relocated. No entry is evicted in
49,157 inserts on seeds 1 to 6. The bank without the stash evicted 6,893 of
53,157 inserts (13%) on the same traffic, and the unmatched second copies of
the evicted keys raised the occupancy to 80%. Relocation needs idle cycles, so
the rate grows with load. At 0.5 operations a cycle an earlier four-entry
stash let 0.01% to 0.03% of inserts be evicted.

Sweeper
^^^^^^^

The sweeper takes a slot every ``cfg_sweep_interval`` cycles and every cycle
that has neither a lookup nor a relocation. It visits one bucket index in both
tables and the stash, and ages the first entry (table 0, table 1, stash order)
with ``age = (now_tq - tq_entry) mod 2^40`` not negative and
``age > window + cfg_aging_guard``. It reports it unmatched on ring 1 without
the inline flag. A visit ages one entry. Indices are visited in turn, from 0
after reset. When another entry of the visit was also past its limit, the
first sweep issued five or more cycles after that visit goes to the same index
again, and does not advance the turn. Sweeps in between keep to the turn.

A sweep is issued only while the bank's sweep queue has an entry for its record
and for the record of every sweep still in the pipeline (the five cycles from
issue to the decide output). The queue holds eight unmatched records. A sweep's
record leaves the bank at once, or later from the queue in a cycle without a
lookup's record, and only while the bank holds a credit of its record path (see
Records and rings, Sources and drops). While the queue has no such entry the
sweeper takes neither its guaranteed slot nor an idle cycle, so lookups and
relocations go ahead as if no sweep were due. The timer stays due, the index and
any revisit are kept, and the next sweep goes to that index once an entry is
free. A due entry is therefore aged later, in its turn, and never skipped. A
sweep's record can leave after records of lookups issued after the sweep.

Held messages are joined at their arrival, so the guard covers no hold. A
message's time is that of its first byte, and it reaches the bank after its
last byte, the live-path latency and the lag of ``now``, so a copy within the
window always finds its entry when

``AGING_GUARD >= 4 * (Lmax * byte_time + 32 * 2.604 + lag)``

in ``tq`` units, with ``Lmax`` the longest message in bytes (length field
included), ``byte_time`` in ns at the slowest port and ``lag`` the timebase
latency in ns (9 cycles at eight ports, 7 at four). For 1,500-byte IP packets
the longest message is 1,452 bytes:

.. list-table::
   :header-rows: 1

   * - build
     - slowest port
     - wire time
     - latency and lag
     - minimum guard
   * - large
     - 25GbE, 0.32 ns a byte
     - 464.6 ns
     - 83.3 + 23.4 ns
     - 571.4 ns (2,286 units)
   * - small
     - 10GbE, 0.8 ns a byte
     - 1,161.6 ns
     - 83.3 + 18.2 ns
     - 1,263.1 ns (5,053 units)

The reset value (6,144 units, 1,536 ns) covers both builds.

Reset and backpressure
^^^^^^^^^^^^^^^^^^^^^^

After reset the bank writes zero rows, one a cycle, for NUM_BUCKETS cycles.
``init_done`` then rises and ``s_jop_ready`` may rise. Operations in flight at a
reset are lost without records.

Samples wait in an eight-entry FIFO. The bank lowers ``s_jop_ready`` while
three or more samples wait, so a stalled ``m_js_ready`` holds the bank without
losing a sample. Each cycle with a valid operation held this way pulses
STATS_HOLD.

Every entry leaves exactly once: completed, aged (inline or by the sweeper) or
evicted.

Records and rings
-----------------

Every record is 32 bytes, laid out as in the shared definitions (``atk_defs.vh``), and goes to one of four host
rings. The record writer (``atk_record_writer``) merges the record sources, and the ring DMA (``atk_ring_dma``)
writes the rings through the AXI4 master. Only records that can wait are held back (below).

.. list-table::
   :header-rows: 1

   * - ring
     - contents
     - sources
   * - 0
     - matches that pass the filter
     - join banks
   * - 1
     - unmatched (aged) entries
     - join banks
   * - 2
     - gap and lost records
     - sequencers
   * - 3
     - evicted entries, admission refusals, reorder drops
     - join banks, ports, sequencers

Match filter
~~~~~~~~~~~~

A record on ring 0 of kind match, from a domain below ``NUM_DOMAINS``, passes when its delay field is greater
than or equal to the domain's ``ATK_DT_THRESHOLD`` (32-bit unsigned compare) or when the domain's sampler fires.
Every other record passes unfiltered. A filtered record is counted as filtered on ring 0, never as dropped. The
filter sits at each bank's output, ahead of the bank's FIFO, so a filtered record never takes a FIFO slot and
the sampler numbers every match record that its bank makes.

The sampler of a domain is a 30-bit position counter ``n``:

* ``n`` counts the match records of the domain that reach the filter. It is cleared by ``rst`` and held at zero
  while the domain is disabled (``ATK_DT_ENABLE`` clear).
* Records of one cycle are numbered in bank order, so bank ``b`` takes ``n`` plus the number of lower banks that
  carry a match record of the same domain in that cycle.
* A record fires when its position is a multiple of ``2^k`` (``k = ATK_DT_SAMPLE_K``). ``k = 0`` passes every
  record and ``k = 31`` turns sampling off.

Of ``N`` match records of a domain, exactly ``ceil(N / 2^k)`` are sampled: the first, the ``(2^k + 1)``-th and
so on, whatever their banks. A test can therefore predict the sampled count without knowing the arrival order.

Sources and drops
~~~~~~~~~~~~~~~~~

Each source (bank, sequencer, port) has a two-entry FIFO, which takes records from the first cycle after
``rst``. Records that can wait without holding ingress wait for room and are never dropped at their FIFO:

* a bank's sweeper ages an entry only when the bank's record path has room for its unmatched record (see
  Join bank, Sweeper), so a sweep waits rather than lose its record,
* a sequencer holds a gap or lost record until its FIFO takes it (``m_rec_ready``), and its timers and flush
  steps wait meanwhile (see Line arbiter and sequencer, Records).

A bank's FIFO keeps two more entries for sweep records, which the bank marks (``m_rec_wait``) and sends only
against a credit. The bank holds two credits after ``rst`` and gets one back (``m_rec_credit``, one cycle) when a
marked record leaves its FIFO. A marked record may use any of the four entries, and every other bank record
finds the FIFO full when it holds two records or more after the cycle's merge. A sequencer's ready is high
while its FIFO holds fewer than two records, and depends on nothing else. A sequencer drops a reorder-drop
record itself and reports it with a pulse on ``m_rec_drop``. The writer counts every such pulse as dropped on
ring 3, and at most one sequencer pulses in a cycle.

The other records are made by decisions that ingress cannot wait for: matches, inline aged and evicted entries
of a bank's lookups, refusal records of the ports and reorder-drop records. Such a record that finds its FIFO
full is dropped and counted as dropped on its own ring. The FIFOs are merged one record a cycle, round robin in
groups of eight sources and then between groups. Each ring has a queue of 16 records in the DMA. A FIFO whose
head is a waiting record (marked by its bank, or from a sequencer) is passed over while the queue of that
record's ring holds more than ``16 - G - 2`` records, with ``G`` the number of merge groups (12 records in the
small build with two groups, 8 in the large one with six). Between its merge and its arrival at the DMA a
waiting record follows at most ``G + 1`` records of any kind, so it never finds its queue full. Other heads are
merged without this check. The merged record is accepted by ring ``r`` when all of these hold:

* ``cfg_ring_enable[r]`` is set,
* the ring is not stopped by an error and no restart is pending,
* ``reserve - consumer < size``,
* the ring's queue holds fewer than 16 records.

Otherwise it is dropped and counted on that ring. So a record that waits is dropped only when its ring is
disabled, stopped or full. The conditions are evaluated on the state of the previous
cycle, including the consumer index, so a consumer write takes effect two cycles after it reaches the DMA.

Ring indices
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - index
     - meaning
   * - consumer
     - written by the host (``cfg_ring_cons``), first slot the host has not read
   * - reserve
     - internal, advanced when a record is accepted
   * - producer
     - ``ring_prod``, advanced when a burst is answered OKAY

The three indices are free-running 32-bit record counts, and the slot of index ``i`` is ``i mod size``. A record
of slot ``s`` is written at ``base + 32 * s``. The low five bits of ``cfg_ring_base`` are ignored, and
``cfg_ring_size_log2`` is clamped to 4 to 20. The host must never set the consumer ahead of the producer, because
the ring then looks full and every record is dropped. Because acceptance compares the reserve index, and not the
producer, with the consumer, a slot the host has not read is never overwritten by a record in flight.

Base, size and enable may be changed only while the ring is disabled and idle (producer equal to reserve). A
disabled ring drops new records but still writes the records it has accepted.

AXI writes
~~~~~~~~~~

* Bursts are INCR with 16-byte beats (``awsize`` 4), ``awid`` 0, ``awcache`` 0011 and ``awprot`` 000.
* A burst carries 1 to 8 records of one ring (``awlen`` 1 to 15) in index order. It never crosses a 4 KB
  boundary or the end of the ring.
* A burst is issued as soon as a ring has queued records, the AXI stage is free and fewer than four bursts are
  outstanding. Bursts do not wait to fill.
* With the record writer, the DMA and the AXI stage idle and the ring open, ``m_axi_awvalid`` of the burst that
  carries a match record rises 8 cycles after the bank's decision (the cycle in which the bank presents the
  record on its output, where the 32-cycle match latency ends). A match decided within 32 cycles of its
  message's last beat therefore starts its burst within 40 cycles of that beat.
* W beats follow their AW handshake in address order. Every beat has all strobes set, except the beats that
  complete a burst across a reset (below).
* ``bready`` is held high. Responses return in order, because a single ID is used.

An OKAY response advances the producer by the records of its burst, and they are counted as written. Any other
response (EXOKAY, SLVERR or DECERR) stops the ring:

* ``ring_error[r]`` is set and ``ring_error_set[r]`` pulses once. The CSR raises ``irq``.
* The producer stays at the first record of the failed burst. Slots at or beyond it hold no valid record.
* Records queued but not yet in a burst are discarded at once. Responses to later bursts of the ring are
  accepted without moving the producer.
* Every record lost this way is counted as dropped. Other rings carry on.

A pulse on ``cfg_ring_restart[r]`` is held until the ring has nothing queued and no burst outstanding. Then the
error bit is cleared and the reserve index is set back to the producer. New records of the ring are dropped while
the restart is pending.

Reset during a burst
~~~~~~~~~~~~~~~~~~~~

``rst`` resets the record writer and the DMA core in one cycle, and everything they hold is abandoned. The AXI
write stage (``atk_ring_dma_axi``) keeps its own state on a separate input, ``axi_rst``, which belongs with the
reset of the host interconnect. When ``rst`` is asserted alone:

* an address already presented stays valid until it is accepted,
* a beat already presented is held unchanged until it is accepted, as AXI requires,
* a beat that the stage took from the DMA before ``rst`` rose keeps its strobes, also when it is first
  presented in the first cycle of the reset,
* the beats owed after it to every accepted address are presented with ``wstrb`` zero and ``wlast`` in place,
* responses to those bursts are accepted and not passed on,
* the DMA issues no new burst until the last of those responses has been accepted.

A late response therefore never advances a producer index of the new session, and the interconnect never sees a
short burst. After ``rst`` the producer, reserve and queue of every ring are zero, so the host restarts its
consumer indices at zero as well. With ``axi_rst`` tied to ``rst`` the stage behaves as a plain reset.

When ``axi_rst`` is asserted alone, the interconnect is reset with the stage and forgets every transaction in
flight:

* While ``axi_rst`` is high, ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low, and the stage
  takes no address or beat from the DMA core. An address not yet accepted is withdrawn, and the beats still
  owed are never sent.
* The core treats every burst it had handed to the stage and not yet seen answered as answered with SLVERR, in
  order. A response the stage took from the bus in the last cycle before ``axi_rst`` rose has not reached the
  core yet, so its burst fails with the others. Each ring with such a burst stops as after an error response: ``ring_error[r]`` is set and
  ``ring_error_set[r]`` pulses once, the producer stays at the first record of the oldest of those bursts,
  records queued but not yet in a burst are discarded, and all these records are counted as dropped. The error
  is set by the first cycle after ``axi_rst`` falls.
* Rings without such a burst carry on. Their queued records go out after ``axi_rst`` falls.
* The record writer goes on accepting and dropping records by the usual rules, so ingress never stalls. Every
  record a ring accepts is counted exactly once, as written or as dropped.
* From the first cycle with ``axi_rst`` low the stage accepts addresses from the core again, and
  ``m_axi_bready`` is high from the second cycle with ``axi_rst`` low. The host restarts each stopped ring with ``CTRL.RESTART``, which then works as
  after an error response.

Counters
~~~~~~~~

``cnt_ring`` carries one pulse a cycle for each of written, dropped and filtered on each ring. Events of one
cycle are summed into a pending count per ring that pays out one pulse a cycle, so a counter can lag its events.
The counts are exact once traffic stops and the pending counts have drained.

Delay statistics
----------------

``atk_delay_stats`` keeps ``NUM_HISTS`` join histograms and one A/B skew histogram per feed. Every histogram has
64 bins, a count, a minimum, a maximum and a sum.

Samples
~~~~~~~

A join sample of (domain, slot) goes to the histogram named by the pair map entry ``domain * 4 + slot``. It is
ignored when the entry is invalid, names a histogram at or above ``NUM_HISTS``, or the domain is at or above
``NUM_DOMAINS``. A skew sample of feed ``f`` goes to skew histogram ``f``.

Join delays ``d`` (unsigned) take two bins an octave. Skews ``s`` (signed, A leading positive) take one bin an
octave on each side of zero. ``p`` is the position of the leading one (``floor(log2 x)``).

.. list-table::
   :header-rows: 1

   * - value
     - bin
   * - join ``d < 2``
     - ``d``
   * - join ``d >= 2``
     - ``2p + bit (p - 1) of d``
   * - skew ``s = 0``
     - 0
   * - skew ``s > 0``
     - ``1 + p`` of ``s`` (1 to 31)
   * - skew ``s < 0``
     - ``32 + p`` of ``-s`` (32 to 63)

For example a delay of 6 is bin 5, a delay of 1000 (p = 9, next bit 1) is bin 19, a skew of -1 is bin 32 and a
skew of -2^31 is bin 63.

Banks ``b`` with ``b mod 2 = 0`` feed lane 0 and the others lane 1. Each bank has a four-entry FIFO and
``s_js_ready`` is low while it is full and in the first cycle after ``rst``, which holds the bank back. Skew samples have no ready. Feed ``f`` uses
lane ``f mod 2`` through a two-entry FIFO that takes samples from the first cycle after ``rst``, and skew samples
go ahead of join samples in their lane. A feed
delivers at most one skew sample per duplicate packet, far below what the lane drains, so no skew sample is lost
at line rate.

Host reads
~~~~~~~~~~

A read is accepted when ``s_hrd_valid`` and ``s_hrd_ready`` are high. ``m_hrd_data`` is valid with
``m_hrd_valid`` exactly three cycles later, and one read is in flight at a time. ``s_hrd_ready`` is low until
``init_done``, for four cycles after a swap and while a read is in flight.

.. list-table::
   :header-rows: 1

   * - ``s_hrd_word``
     - value (64 bits)
   * - 0 to 63
     - bin count, both lanes added
   * - 64
     - sample count, both lanes added
   * - 65
     - minimum of the non-empty lanes
   * - 66
     - maximum of the non-empty lanes
   * - 67
     - sum, both lanes added modulo 2^64
   * - 68 to 127
     - zero

``s_hrd_hist`` 0 to 63 selects a join histogram and ``64 + f`` the skew histogram of feed ``f``. An index with no
histogram reads zero. Bin counts and counts are 32 bits a lane and stick at all ones. A join minimum or maximum
is zero-extended and a skew minimum or maximum is sign-extended. An empty histogram reads zero in every word.

Snapshot
~~~~~~~~

Reads return the frozen copy taken at the last swap. A ``snapshot`` pulse swaps the active and frozen copies in
its own cycle, and every sample that enters a lane from that cycle on counts in the new period. No sample is
lost or counted twice across a swap. The new active copy is cleared lazily by a tag bit. After each swap the
lane pipelines drain for four cycles, and the frozen copy is then scrubbed in the background, one word a cycle
(``(NUM_HISTS + NUM_FEEDS) * 64`` cycles, 6,144 in the large build, plus one cycle for each host read taken
ahead of the scrub).

The unit cannot swap during the drain or the scrub, or while a host read is in flight. The output
``swap_ready`` (``stats_swap_ready`` at the CSR) is high in a cycle when a pulse in the next cycle can swap.
That is the case when:

* ``init_done`` is set,
* no drain or scrub is running and no host read is in flight,
* no host read is accepted and no ``snapshot`` pulse arrives in this cycle.

``snapshot`` must be asserted only in a cycle that follows a cycle with ``swap_ready`` high. The CSR holds a
SNAPSHOT write until then (see Counters), so the counters and the histograms move in the same cycle.

After ``rst`` both copies are cleared, which takes the same number of cycles, and ``init_done`` is then set.
