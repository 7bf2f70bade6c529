Synthesis results
=================

Every unit is synthesized alone at its large-build parameters, and the whole large build (``atk_fh_large``)
once more, with its 32 sequencers as black boxes (see "Large build"). All runs use the slow corner of ASAP7
and the 384 MHz clock (2600 ps). The figures here are the timing evidence before layout. The targets live in ``tools/synth.mk`` and the unit list with its
parameters in ``syn/units.mk``.

Set-up
------

- Libraries: ASAP7 SS NLDM, RVT only (AO, INVBUF, OA, SEQ and SIMPLE). The cells that the platform excludes
  (the ``x1p`` and ``xp`` sizes, scan flops and clock gates) are excluded here too.
- Memories: ``ATK_SYNTH_MACROS`` is defined, so the RAM wrappers map arrays over 4,096 bits onto the
  ``fakeram`` and ``fakeregfile`` macros, which are timed from their Liberty files. The technology, cell and
  macro LEF files give the wire estimate.
- A flop array over 4,096 bits outside the wrappers is refused, as the layout flow refuses it. The limit is
  fixed and cannot be raised for a run.
- Registers keep the polarity of the RTL, so a netlist can be checked for equivalence against the source.
- Resets: ``rst``, and ``axi_rst`` where the unit has it.

Constraints
~~~~~~~~~~~

``syn/atk_fh.sdc`` serves the top level and every unit. A unit may have its own file ``syn/<unit>.sdc``, which
is then taken instead. No unit has one today.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 2600 ps
   * - input delay, every data input
     - 1040 ps maximum (40 %), 130 ps minimum (5 %)
   * - input delay, ``rst`` and ``axi_rst``
     - the same, in a placed block only
   * - output delay, every output
     - 1040 ps maximum (40 %), 130 ps minimum (5 %)

A reset drives every register of a unit and receives its buffer tree at placement, so before placement only the
data inputs are timed. Synthesis therefore never times the resets, and the layout reads the file again once the
cells are placed (see "Layout").

Because one file serves every unit, each unit boundary is budgeted as if its neighbour spent 40 % of the cycle.
A path from an input to a register therefore has 1560 ps, and a path straight from an input to an output has
520 ps.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``make synth-unit UNIT=<module> [PARAMS="-GNAME=value ..."]``
     - one module, at the parameters of ``syn/units.mk`` unless ``PARAMS`` is given
   * - ``make synth-units``
     - every unit of ``syn/units.mk``, then the table below (``build/syn/table.rst``)
   * - ``make synth``
     - the whole large build, with the units of ``UNIT_BOXES_atk_fh_large`` (the sequencer) as black boxes.
       ``BOXES=`` builds it flat, and ``BOXES="<unit> ..."`` names other boxes
   * - ``make synth-model-<unit>``
     - the unit's netlist, its timing model and the check of that model, as ``make synth`` builds them for a box
   * - ``make synth-lint``
     - the elaboration checks of ``make elab`` on each unit alone
   * - ``make gate-small``
     - the small build's netlist in the simulator from unknown state: control outputs through reset,
       initialization, configuration and an idle window (``gate-small-reset``) and one top-level scenario
       (``gate-small-scenario``, ``smoke_small``). Not part of CI
   * - ``SYNTH_THREADS``, ``SYNTH_VTS``, ``SYNTH_EFFORT``
     - threads (4), threshold voltages (``RVT``), effort

Every run is stopped when it holds more than 14 GB, when the machine has less than 2 GB free, or after
180 minutes, and its make target then fails. So does a run whose reports lack a figure or a path. Each run
writes into ``build/syn/<unit>/``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``netlist.v``
     - mapped netlist
   * - ``summary.txt``
     - cells, registers, macros, area, the three slacks below with their worst paths, run time
   * - ``estimate.rpt``
     - paths behind the layout estimate
   * - ``timing.rpt``, ``endpoints.rpt``
     - five worst paths in full and fifty worst endpoints, ideal clock
   * - ``internal.rpt``
     - five worst paths that start and end at a register or macro, ideal clock
   * - ``results.rpt``, ``area.rpt``, ``cells.rpt``
     - totals and cell usage
   * - ``paths.rpt``
     - worst register path into each endpoint group of ``UNIT_PATHS_<unit>`` (``syn/units.mk``), ideal clock
   * - ``run.log``
     - log of the run
   * - ``resources.txt``
     - how the run ended, its peak resident memory, the least free memory of the machine during the run, and the
       wall time
   * - ``model.lib``, ``model_check.lib``, ``model_check.txt``
     - for a unit taken as a black box: the timing model that the build reads, the second model built from the
       port slacks, and the comparison of the two

Reading the slack
~~~~~~~~~~~~~~~~~

Two timing views are given, and they differ by a few hundred picoseconds on some paths.

- The layout estimate counts the clock tree, the wires from the LEF and the buffer trees that the router will
  put on wide nets. Synthesis builds against this figure and trades any spare time for area, so a unit that
  meets the clock shows a slack close to zero. We take this figure to decide whether a unit meets 2600 ps.
- The ideal-clock figure is plain static timing of the netlist with an ideal clock and unbuffered nets. It is
  pessimistic in two places: on wide nets (resets, RAM addresses that reach many macros, table selects), which
  the router will buffer, and on input paths, because a register does not yet receive the clock-tree latency
  of about 165 ps that the estimate credits. It is the figure to watch for paths between registers.

Unit results
------------

The large-build parameters of each unit are those of ``syn/units.mk``. Area is that of the cells and macros, in um2. Run time is the wall time of one run on two
threads of a shared machine.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - registers
     - macros
     - area (um2)
     - slack, layout estimate (ps)
     - slack, ideal clock (ps)
     - register paths, ideal clock (ps)
     - run time (s)
   * - ``atk_timebase``
     - 5,848
     - 2,306
     - 0
     - 966
     - 12.9
     - -76.9
     - -76.9
     - 1.3
   * - ``atk_port_ingress``
     - 77,990
     - 17,008
     - 0
     - 11,758
     - 1.6
     - -271.6
     - -95.6
     - 22
   * - ``atk_ingress_parser``
     - 48,154
     - 12,129
     - 0
     - 7,153
     - 61.9
     - -222.1
     - 130.8
     - 12
   * - ``atk_ingress_header``
     - 14,474
     - 2,665
     - 0
     - 2,088
     - 12.2
     - 91.6
     - 203.3
     - 4.5
   * - ``atk_ingress_walker``
     - 23,880
     - 6,804
     - 0
     - 3,653
     - 6.0
     - -145.2
     - 114.6
     - 6
   * - ``atk_key_extract``
     - 18,406
     - 1,723
     - 0
     - 2,453
     - 421.0
     - 245.3
     - 479.4
     - 6.6
   * - ``atk_key_hash``
     - 4,645
     - 666
     - 0
     - 783
     - 701.5
     - 756.3
     - 2197.6
     - 1.1
   * - ``atk_verdict_delay``
     - 8,075
     - 2,363
     - 0
     - 1,218
     - 407.8
     - 288.6
     - 858.3
     - 1.6
   * - ``atk_sequencer``
     - 237,538
     - 31,700
     - 3
     - 32,563
     - -116.6
     - -525.6
     - -525.6
     - 65.7
   * - ``atk_join_xbar``
     - 129,017
     - 18,632
     - 0
     - 18,631
     - 5.1
     - -93.4
     - -93.4
     - 184.5
   * - ``atk_join_bank``
     - 85,574
     - 13,394
     - 256
     - 82,641
     - 78.7
     - -269.7
     - -55.8
     - 11.8
   * - ``atk_pkt_buffer``
     - 481,291
     - 106,550
     - 176
     - 187,171
     - -89.9
     - -292.9
     - -292.9
     - 56.7
   * - ``atk_record_writer``
     - 135,638
     - 37,563
     - 0
     - 21,498
     - 79.1
     - 20.7
     - 250.3
     - 9.4
   * - ``atk_ring_dma``
     - 7,824
     - 1,998
     - 4
     - 2,035
     - 2.3
     - -250.1
     - 561.5
     - 0.9
   * - ``atk_delay_stats``
     - 30,830
     - 6,388
     - 204
     - 60,458
     - 31.9
     - -516.4
     - -80.3
     - 10.2
   * - ``atk_csr``
     - 348,308
     - 86,516
     - 0
     - 49,734
     - 377.1
     - 211.9
     - 424.2
     - 103
   * - ``atk_fh_large``
     - 19,579,768
     - 1,989,686
     - 2,432
     - 3,303,673
     - -2,955.7
     - -4,257.7
     - -4,257.7
     - 703.8

The row of ``atk_join_xbar`` comes from a later run,
``make synth-units SYNTH_UNITS="atk_join_xbar atk_join_bank"``, after the changes described under "Crossbar
and bank changes" below. The ``atk_fh_large`` row is the whole build of the fourth run of ``make synth`` with
the sequencers as black boxes (see "Black boxes"), where each box counts as its whole unit. The ``atk_sequencer`` row is the sequencer with its event engine and the timing changes made for the layout
(see "Event engine and release step"), from the box run of ``make synth`` on commit 8aa6f1c at the default
effort on four threads. Every other row is from the first run unless its own paragraph below says otherwise. The run times of the later run were taken on a
machine under heavy load.

The rows of ``atk_join_bank``, ``atk_record_writer`` and ``atk_ring_dma`` were measured again on the RTL of
commit 9369e1f, after the changes to the bank's sweeper, the record writer (which now contains
``atk_rec_source``) and the ring DMA that keep a record that can wait until its ring has room. They come from
``make synth-unit-atk_record_writer synth-unit-atk_ring_dma synth-unit-atk_join_bank``, on four threads of a
lightly loaded machine. All three meet 2600 ps under the estimate.

- ``atk_join_bank`` keeps the worst paths of "Crossbar and bank changes". The estimate is worst from the input
  ``cfg_aging_guard`` into ``limit_reg`` (78.7 ps), and between registers from ``reloc_pointer_reg`` to the
  read enable of the row macros (-55.8 ps with an ideal clock).
- ``atk_record_writer`` is worst under the estimate from the input ``dma_queued`` to ``group_entry_reg``
  (79.1 ps, 29 cells). Between registers its worst path is the 32-bit add of ``written_pending_reg``
  (250.3 ps).
- ``atk_ring_dma`` is worst under the estimate from the input ``s_rec_ring`` to ``reserve_reg`` (2.3 ps,
  36 cells, 25 of them OR gates). The ideal-clock figure (-250.1 ps) is the same input path. Between
  registers it has 561.5 ps.

The ``atk_pkt_buffer`` row was measured again after the allocator and fetch changes (see "Buffer allocator
and cell fetch"), with ``make synth-unit-atk_pkt_buffer`` (the rule that ``make synth-units`` runs for the unit)
at the default limit of 4,096 bits, on two threads of a loaded machine. Like the other rows it covers the slow
corner only. Hold was not timed and no layout was run.

The rows of ``atk_port_ingress``, ``atk_ingress_parser`` and ``atk_ingress_walker`` were measured again with
``make synth-unit-<unit>`` after the walker took in the beat and payload FIFOs (see "Layout"), and the row of
``atk_csr`` with ``make synth-unit-atk_csr`` on the RTL as it stands, both on two threads. The port ingress's
worst path between registers with an ideal clock (-95.6 ps) runs from ``beat_base_reg`` through the beat pop
into the read enable of the beat FIFO's RAM, which drives 145 bits. Its logic did not change, and the laid-out
unit meets. The rows of ``atk_timebase`` and ``atk_delay_stats`` were made again with ``make synth-unit UNIT=<unit>`` after the changes
described under "Changed paths", with no override.

Units that miss 2600 ps
-----------------------

In the first run four units and one sub-block showed a negative layout estimate. Two units needed an RTL
change, two missed by a few picoseconds on an input path, and the sub-block figure comes from timing it alone.
All four units met after the changes below (see "Crossbar and bank changes" for the join bank). The packet
buffer misses again, on its reset input, since the later changes of its RTL (see "Buffer allocator and cell
fetch").

``atk_pkt_buffer``, -428 ps in the first run, now 24 ps
    In the first run the worst path went from ``cfg_feed`` (the lane, output enable and output quota fields) to
    ``u_queue.pop_rsp_trunc``, 52 cells of control logic. In one cycle the output lane compared the feed backlog
    with the quota, built the pop eligibility and ran its 32-way arbiter, and the queue manager then ran its 8-way
    arbiter over the lanes, selected the head cell and read the truncation bit with a 1024-to-1 select. The
    worst path between registers (``u_queue.ap_data_reg`` to ``u_queue.backlog_reg``, -694 ps with an ideal
    clock, 12 full adders) was the backlog update behind the completion lookup.

    The lanes now register their eligibility, over-quota bits and pop requests, the queue manager grants a
    request without a second head lookup, the truncation bit is read in the response cycle from the registered
    cell, and the backlog additions are registered ahead of the adders. The first attempt left the stream
    scheduler as the worst path between registers (``u_stream.out_feed`` to ``u_stream.sl_head_reg``, -296 ps
    with an ideal clock), because the arbiter's pick went on through the head slot, the beat compare and the
    slot list update. The second attempt keeps a per-feed flag for the final beat of the head slot and registers
    the lane-field match. A run of the unchanged RTL before the change gave the first run's figures again. The
    figures of the runs:

    .. list-table::
       :header-rows: 1

       * - run
         - layout estimate (ps)
         - ideal clock (ps)
         - register paths, ideal clock (ps)
       * - first run
         - -428.1
         - -1349.4
         - -693.9
       * - first attempt
         - 36.4
         - -502.4
         - -296.0
       * - second attempt
         - 0.4
         - -246.1
         - -246.1
       * - second attempt with the held fields taken out of the node RAM (table row)
         - 24.2
         - -214.5
         - -196.7

    The unit meets 2600 ps under the estimate. Its worst estimated path runs from the input ``cfg_feed`` to the
    output ``s_adm_ready`` of the allocator, which the constraints give 520 ps. Two paths between registers stay
    below -100 ps with an ideal clock and are listed under paths to watch. The second attempt was the last one,
    so neither has an RTL change yet.

``atk_timebase``, -1 ps, now 12.9 ps
    From the input ``cfg_tick`` to ``cmp_tick_lo_reg``, the 32-bit add of the candidate frame start and the
    tick. The path started at 1040 ps, the input budget of the constraints. ``cfg_tick`` and
    ``cfg_resync_step`` are now registered inside the unit, and the unit meets with 12.9 ps under the estimate
    (``make synth-unit UNIT=atk_timebase``). A tick change therefore reaches ``now_ts`` three cycles after it is
    written instead of two, as the interface specification now states under "Timebase". The tick is static in
    operation, so the extra cycle costs nothing.

``atk_sequencer``, -3 ps, now 25.0 ps
    From the input ``cfg_feed`` (``ATK_FT_START_SEQ``) through the reference select into the 32-bit subtraction
    that loads ``pm1_lo_reg``. The feed entry is now registered inside the unit, and the unit meets with 25.0 ps
    under the estimate (``make synth-unit UNIT=atk_sequencer``, without the held index). The worst path with an
    ideal clock is the rebase between registers (``chg1_line_reg`` to ``base_reg``, -26.3 ps).

``atk_ingress_walker``, -182 ps, now 6.0 ps
    From an input of the beat (``beat_keep``, later ``beat_data``) to the output ``beat_ready``, a path straight
    through the block, which the constraints give only 520 ps. The layout missed on it as well, so the beat FIFO
    and the payload FIFO moved from the parser into the walker, and the beat pop now starts from registers
    (see "Layout").

Paths to watch
~~~~~~~~~~~~~~

These units meet under the estimate, but a path between registers is negative with an ideal clock by more than
100 ps. The estimate counts shorter wires and buffered nets, so these may still close after layout, but they
leave no margin.

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - ideal clock (ps)
     - logic
   * - ``atk_pkt_buffer``
     - ``u_queue.ap_data_reg``
     - ``u_queue.q_hdone_reg``
     - -292.9
     - 30 cells, the cell of the appended outcome selects its abandon bit out of 1,024, which decides between
       the delivery and the discard list and then the feed's head update. The cell bits drive the select
       without buffers (658 ps in one INVx1 in the run before the allocator and fetch changes). The unit
       misses under the estimate on its reset input (see "Buffer allocator and cell fetch")
   * - ``atk_join_xbar``
     - first run
     - 4.6
     - -140.4
     - -140.4
   * - ``atk_join_xbar``
     - first change
     - 8.1
     - -130.0
     - -130.0
   * - ``atk_join_xbar``
     - second change
     - 5.1
     - -93.4
     - -93.4
   * - ``atk_join_bank``
     - first run
     - -122.3
     - -307.2
     - -307.2
   * - ``atk_join_bank``
     - first change
     - 3.1
     - -301.9
     - -82.9

``atk_join_xbar``
    Each bank now has its own queue array of 16 entries (2,032 bits), and the priority pointer is kept as a mask
    of the sources at or after it, so the ring order of two sources needs a few gates instead of two
    subtractions. This moved the worst path to the bank decode of a source (``g_src[4].u_slice.m_data_reg``
    to ``g_bank[5].queue_mem``, -130 ps). The second change decodes the bank one-hot ahead of the input slice
    and counts each source's queue position on its own, as a tree instead of a chain. The worst path between
    registers now runs from a slice's valid flag (``g_src[7].u_slice.m_valid_reg``) through the rank of the
    source, its admission and its queue position to the write of ``g_bank[4].queue_mem[0]``, 35 cells of which
    9 are full adders. It is -93 ps with an ideal clock and meets the estimate with 5 ps to spare.

``atk_join_bank``
    The compare stage used to subtract the window's lower end from every entry time and compare the offset with
    twice the window (``dec_op`` to ``dec_within_b``, 36 full adders). The load stage now forms both ends of the
    window and a flag for a window that passes zero, so the compare stage keeps two magnitude compares per way.
    The aging test is one three-term add whose sign is the result, and the forward select from the write
    stage is registered a stage ahead. The worst estimated path is now the configuration input
    ``cfg_aging_guard`` into ``limit_reg`` (the sum of window and guard of every domain), a 32-bit add under
    the 40 % input budget, with 3 ps of slack. It is also the worst ideal-clock path (-302 ps), which is pessimistic for
    inputs as described above. Registering the guard and the 64 window fields inside the unit would remove it,
    at about 2,000 flops, and was not done. The worst path between registers runs from
    ``reloc_pointer_reg`` through the relocation search to the read enable of the 256 row macros, a wide net
    that the router buffers, at -83 ps.

Changed paths
~~~~~~~~~~~~~

Three paths between registers that were negative by more than 100 ps with an ideal clock were changed in the
RTL. The figures come from ``make synth-unit UNIT=<unit>`` at the slow corner, before layout, and hold was not
timed.

``atk_port_ingress``, walker last beat to payload keep, -200 ps, now 63.8 ps
    The path ran from ``u_parser.u_walker.cur_last_reg`` to ``pl_keep`` through 47 cells, among them 19 full
    adders: the popcount of the keep mask, the beat end, its compare with the payload end, and a subtraction
    of the output beat's start after that compare. The walker now keeps the byte count of the current beat,
    formed when the beat is loaded, in place of its keep mask. The bytes left in the output beat are formed for
    both ends of the region beside the compare, and on the frame-end side the beat base cancels. The worst
    path between registers of ``atk_port_ingress`` is now ``u_parser.u_walker.msg_ptr_reg`` to
    ``u_parser.u_beat_fifo.head_reg`` at 63.8 ps, and the walker alone has 289.1 ps.

``atk_csr``, counter carry, -292 ps, now 334.9 ps
    The path was the carry of a 48-bit saturating counter (``u_counters.feed_pulse_reg`` to
    ``g_counter[482].u_counter.count_reg``), built as a ripple of OR and AND gates. Each counter is now two
    24-bit halves, and the carry out of the low half is added into the high half one cycle later. The shadow
    takes the high half plus the carry in flight, so a snapshot still holds every pulse up to S - 2. Saturation
    shows as a high half that passes its top, and the halves then hold still. The carries add 589 registers and
    the unit grows by 5 % in area. The worst path between registers of ``atk_csr`` is now the SNAPSHOT count
    (``access_addr_reg`` to ``snapshot_count_reg``) at 334.9 ps.

``atk_delay_stats``, skew pop arbitration, -227 ps, now -80.3 ps
    The path ran from ``g_skew_fifo[9].fifo.count_reg`` through a lane's 16-way skew arbiter into the pop of
    ``g_skew_fifo[31]``, and the grant nets drove 39 loads each without buffers. The grant is now decided one
    cycle ahead among the FIFOs that hold a sample and are not popped in that cycle, and it is registered. A
    granted FIFO is therefore never empty, which a bound assertion checks. A skew sample waits one more cycle,
    and a FIFO is popped at most every second cycle, still well above a feed's one sample per duplicate packet.
    The worst path between registers is now the 32-bit high limb of a sum into the write data of a summary
    macro (``g_lane[0].lane.w_hi_in_reg`` to ``summary_ram`` ``wdata_in``), -80.3 ps with an ideal clock. The
    macro's input pin is timed from its Liberty file, and the unit has 31.9 ps under the estimate.

Buffer allocator and cell fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two paths of ``atk_pkt_buffer`` were listed under "Paths to watch" at -197 ps and -246 ps with an ideal clock,
figures from the second attempt on the pop path. The RTL just before the changes below gave -8.0 ps and
-215.7 ps on the same paths, because later changes of the buffer had moved them.

- The allocator's decision (stage B) read the feed's count and quota through 32-to-1 selects on
  ``dec_feed_reg``, compared, and the result then gated the admitted cells into the first of three additions
  of the feed's count update. Stage A now also registers the feed one-hot (``dec_hot_reg``), both selects are
  AND-OR trees on it, and the admitted cells are added last, so the decision only chooses between two counts
  that are formed beside it. The free count is built the same way. The 32 flops are the only cost.
- The lane's fetch gate (a free output slot, no fetch in flight, the expander and the walker idle) was part
  of every request of the 32-way fetch arbiter, so the free-slot search ran ahead of the pick and the cell
  select onto the link RAM address. The gate now only enables the fetch and the arbiter's step, and the
  current cell is selected by the one-hot grant. The arbiter steps exactly as before, because its pointer
  moves only on a fetch.

Neither change moves a cycle at the ports. The figures come from ``make synth-unit-atk_pkt_buffer``, whose
``paths.rpt`` and summary give the worst register path into each endpoint group of
``UNIT_PATHS_atk_pkt_buffer`` (``syn/units.mk``), with an ideal clock.

.. list-table::
   :header-rows: 1

   * - group
     - before
     - after
   * - ``alloc_used`` (``u_alloc.used_reg``)
     - -8.0 ps, from ``dec_feed_reg``, 46 cells, 15 full adders
     - 152.3 ps, from ``dec_hot_reg``, 37 cells, 18 full adders
   * - ``alloc_avail`` (``u_alloc.avail_reg``)
     - 172.9 ps
     - 729.1 ps
   * - ``link_address`` (``link_ram`` read address)
     - -215.7 ps, from ``u_stream.slot_busy_reg``, 35 cells
     - 235.3 ps, from ``u_stream.sl_count_reg``, 29 cells
   * - worst register path of the unit
     - -510.9 ps, ``u_queue.ap_data_reg`` to ``u_queue.q_hzero_reg``
     - -292.9 ps, ``u_queue.ap_data_reg`` to ``u_queue.q_hdone_reg``
   * - layout estimate of the unit
     - -145.4 ps, ``rst`` to ``m_axis_tvalid[15]``
     - -89.9 ps, ``rst`` to ``m_axis_tvalid[13]``

The last two rows are paths that these changes did not touch. The queue's path is listed under "Paths to
watch". Under the estimate the unit now misses on the reset input, which reaches the gates that hold the
output valids low during reset. The constraints give a path from input to output 520 ps, and the buffer tree
of the reset net takes most of it. Both paths moved with the netlist around them and have no RTL change yet.

Rebuilt sequencer
~~~~~~~~~~~~~~~~~

The sequencer was rebuilt on first-arrival verdicts, a coverage list with line cursors and a packet index
that stores and forwards every packet. Its units are ``atk_seq_lines``, ``atk_seq_session``,
``atk_seq_coverage``, ``atk_seq_verdicts``, ``atk_seq_reorder`` (which holds the index with
``atk_seq_starts``, ``atk_seq_scan`` and ``atk_seq_free_pick``, and ``atk_seq_run``, ``atk_seq_release``,
``atk_seq_holes``, ``atk_seq_records``, ``atk_seq_skew`` and ``atk_seq_outcomes``). The runs below were
made before the index's start decisions moved into ``atk_seq_starts`` and the rest into
``atk_seq_reorder``, so their paths name ``u_index`` and ``u_run`` one level higher. No unit sets its own effort any more, so every run below is at the
default effort. All runs are ``make synth-unit-atk_sequencer`` on four threads of a machine at a load of 40 to
60, so their run times are long.

.. list-table::
   :header-rows: 1

   * - design
     - area (um2)
     - slack, layout estimate (ps)
     - worst path
   * - first cut of the rebuild, rerun
     - 58,332
     - -7,059.9
     - E in the release step through R's step and the start decision to a verdict cursor
       (``u_release.key_reg`` to ``u_verdicts.nxt_hi_reg``, 279 cells)
   * - R kept exact from the messages (``atk_seq_run``)
     - 67,920
     - -5,461.8
     - ``u_run.run_reg`` to ``u_verdicts.nxt_hi_reg``, 229 cells
   * - copy and received searches a cycle ahead
     - 68,514
     - -4,994.7
     - ``u_index.recent_id_reg`` to ``u_verdicts.nxt_hi_reg``, 222 cells
   * - lowest held entry by parallel compares over registered keys
     - 66,727
     - -2,662.1
     - ``u_run.msg_key_reg`` to ``u_index.ready_reg``, 132 cells
   * - run lookup of a message a cycle ahead
     - 65,415
     - -2,974.6
     - ``u_index.used_reg`` to ``u_index.ready_reg``, 156 cells, through the start decision, its loss and
       the next R + 1 into the ready flags
   * - window unit, lowest held entry and start losses from order matrices (table row)
     - 69,636
     - -2,955.7
     - ``u_reorder.u_index.line_entry_reg[1][5]`` to ``u_reorder.u_index.ready_reg[24]``, 144 cells, from a
       line's open entry through the start decision into the ready flag of the entry that a start takes
   * - slots handed on at every removal, a hole timer on the window unit's entries, and slots freed by a loss
       over L's run for the later lines of a cycle
     - 69,619
     - -2,862.6
     - ``u_session.cur_ctx`` to ``u_reorder.u_index.ready_reg[45]``, 146 cells, from the front context through
       the start decision into a ready flag

This was the second attempt at 2.60 ns for the sequencer, and it misses. The area is more than three times
the 20,307 um2 of the first held-index build, and a sequencer is about half a million cells, so the large
build with 32 of them flat was not synthesized. The changes to the list, the verdicts, the holes and the records
merged after the last run were measured in their own units only (``make synth-unit-<unit>``). The
fixes merged last (the free entry a start takes, the second context set up in one cycle, a cut packet's
outcome at its END and the flag for ABANDONING) were not synthesized:

.. list-table::
   :header-rows: 1

   * - unit
     - before (um2, ps)
     - after (um2, ps)
   * - ``atk_seq_coverage``
     - 19,788, -449
     - 18,482, -285
   * - ``atk_seq_verdicts``
     - 1,103, -1,546
     - 998, -533
   * - ``atk_seq_holes``
     - 1,415, -1,620 between registers
     - 1,143, -877 between registers

Planned and not built: the free-entry pick and the index-full test a cycle before the decision, the loss
registered with a bypass of its end, and the window count kept in a register.

The window-unit row is the sequencer as merged with the window unit (``atk_seq_window``), the start-order matrices
and all fixes above. ``make synth-unit-atk_sequencer`` at the default effort gave 539,144 cells, 47,680
registers and 69,636 um2. It misses 2.60 ns by 2,955.7 ps under the estimate and by 4,257.7 ps with an ideal
clock, where the worst path runs from ``line_entry_reg[2][5]`` to ``ready_reg[23]`` of the same index, 165
cells. Both worst paths are paths between registers, so the port budgets play no part. Synthesis reported the
clock as out of reach, so other paths may miss by as much as these. The run took 252 s of wall time on four
threads at a load of about 27 (433 s of processor time) and peaked at 2.4 GB. A second run of the same RTL
gave the same figures.

The last row is the sequencer with the window unit in its final form, measured with ``make synth-unit-atk_sequencer`` at the default
effort on three threads at a load of about 30 (772 s of wall time): 537,915 cells, 47,057 registers and
69,619 um2, a miss of 2,862.6 ps under the estimate and 4,207.0 ps with an ideal clock (``u_session.old_open``
to ``u_reorder.u_index.ready_reg[45]``, 149 cells). The unit table and the large build still hold the run of the
row before, whose netlist is the black box of ``make synth``.

Event engine and release step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer was then restructured to an event engine and a release step that act over registered summaries
of the index, with one start a cycle for the whole block and losses applied where R moves (see the
architecture notes, "Sequencer microarchitecture"). Its units are ``atk_seq_lines``, ``atk_seq_session``,
``atk_seq_messages`` (with ``atk_seq_cursors`` and ``atk_seq_coverage``), ``atk_seq_events``,
``atk_seq_engine``, ``atk_seq_summary``, ``atk_seq_index``, ``atk_seq_slots``, ``atk_seq_free_pick``,
``atk_seq_open``, ``atk_seq_run``, ``atk_seq_release``, ``atk_seq_holes``, ``atk_seq_records``,
``atk_seq_skew`` and ``atk_seq_outcomes``. Every row below is ``make synth-unit-atk_sequencer`` at the
default effort on two threads, the first two 34 s of wall time and 0.93 GB at peak each.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - area (um2)
     - slack, layout estimate (ps)
     - slack between registers, ideal clock (ps)
   * - holes unit ordering the revealing items a cycle after a loss
     - 237,838
     - 31,394
     - 32,413.7
     - 3.7, ``u_session.start_data[142]`` to ``u_holes.cut_mark_first_reg`` (46 cells, 37 of them full adders)
     - -510.8, ``u_messages.u_cursors.msg_key_reg[1][14]`` to ``u_messages.u_cursors.next_reg[0][0]``
       (67 cells)
   * - old-session starts in a drain decided by the window-full rows
     - 236,496
     - 31,394
     - 32,263.1
     - 1.8, ``u_messages.u_cursors.head_reg[1]`` to ``u_messages.u_cursors.next_reg[0][32]`` (69 cells)
     - -772.5, ``u_messages.u_cursors.ctx_reg[0]`` to ``u_messages.u_coverage.first_end_reg[1][1]``
       (64 cells)
   * - kept rows of the holes unit dropped when their entry is written again, a late END writing only the
       entry its cut kept, and the flush waiting for a loss step
     - 240,643
     - 31,420
     - 32,773.4
     - 10.6, ``u_messages.u_cursors.ctx_reg[0]`` to ``u_messages.u_cursors.next_reg[2][15]`` (69 cells)
     - -665.0, ``u_messages.u_cursors.msg_key_reg[0][19]`` to ``u_messages.u_coverage.first_end_reg[0][16]``
       (51 cells)
   * - a window-full or quota loss naming the heir of an L freed in the last six cycles
     - 238,786
     - 31,681
     - 32,601.6
     - -70.3, ``u_messages.u_run.last_reg[1][0]`` to ``u_summary.group_a_reg[334]`` (54 cells, most of them
       full adders of a key compare)
     - -737.0, ``u_messages.u_cursors.ctx_reg[2]`` to ``u_messages.u_cursors.next_reg[0][16]`` (72 cells)
   * - R kept in a register of the index, L's tree comparing its keys ahead of the candidate flags, the
       cursors comparing a stage ahead (as it stands)
     - 237,538
     - 31,700
     - 32,563.1
     - -116.6, ``u_messages.u_cursors.msg_key_reg[1][2]`` to ``u_messages.u_coverage.search_slot_reg[5]``
       (60 cells)
     - -525.6, ``u_messages.u_cursors.msg_key_reg[0][2]`` to ``u_messages.u_cursors.next_reg[2][45]``
       (55 cells)

The second change is one term in the engine's start decision. Neither worst path of the second row passes
through the engine, and no engine register is among the 50 worst endpoints with the ideal clock, so the
difference between the rows lies in how synthesis built the cursors and the coverage list, whose RTL did not
change. A second run of the second row gave the same figures.

The third change adds 26 registers: two flags in the holes unit that a row write to a kept entry clears,
and each line's cut entry in the engine. Every new compare is between registers, and neither worst path of
the third row passes through the changed units. The third row took 62 s of wall time and 0.92 GB at peak.

The fourth change adds the engine's history of the ENDs of the last six cycles that freed their entry, each
with its first key and heir (261 registers more). No engine register is on either worst path or among the
endpoints the reports list. The path that now misses under the layout estimate runs from R's last key
through a key compare into the first stage of the summary's L tree, whose RTL did not change, and the third
row met on the same units by 10.6 ps. The fourth row took 60 s of wall time and 0.93 GB at peak. At that
point the sequencer missed 2.60 ns under the layout estimate by 70.3 ps and between registers with an ideal
clock by 737.0 ps, and had 31,681 registers against the budget of 20,000.

The fifth row holds the three changes made for the layout (see "Layout"). The row comes from the box run of
``make synth`` on commit 8aa6f1c (67 s, 1.15 GB at peak). It misses under the estimate by 116.6 ps, on a 33-bit
key compare that synthesis built as a ripple of full adders and whose RTL did not change, and by 525.6 ps
between registers with an ideal clock. The laid-out sequencer meets at both corners with 93.9 ps at the slow
corner, so the estimate is pessimistic for this unit by more than 200 ps. It has 31,700 registers against the
budget of 20,000.

The sections "Held index" and "Insert stage a cycle after the decision" below, and the sequencer paths
named under "Large build" and "Division in the sequencer", describe the previous sequencer. Its units
(``atk_seq_feed``, ``atk_seq_decide``, ``atk_seq_held``, ``atk_seq_insert``, ``atk_seq_measure`` and
others) were removed in the rebuild, and the figures are kept as the record of those runs.

Held index
~~~~~~~~~~

The held index (``atk_seq_index``, 64 entries with 32-bit keys) was synthesized alone with
``make synth-unit-atk_seq_index`` and inside the sequencer with ``make synth-unit-atk_sequencer``. Before these runs
it had never been synthesized. The runs below are at the slow corner, without hold and without layout, on a
shared machine under heavy load. Four more runs of the index alone were made while its compare was changed,
and they are not listed.

.. list-table::
   :header-rows: 1

   * - run
     - unit
     - cells
     - registers
     - area (um2)
     - layout estimate (ps)
     - ideal clock (ps)
     - register paths, ideal clock (ps)
   * - first run, one query a cycle
     - ``atk_seq_index``
     - 99,103
     - 7,620
     - 12,804
     - 20.5
     - -259.3
     - -88.5
   * - first run, one query a cycle
     - ``atk_sequencer``
     - 153,118
     - 16,732
     - 20,307
     - 87.1
     - -161.1
     - -161.1
   * - three queries a cycle, sequencer split
     - ``atk_sequencer``
     - 130,673
     - 17,390
     - 17,676
     - -75.0
     - -577.6
     - -577.6
   * - base taken off with the key
     - ``atk_sequencer``
     - 144,774
     - 17,366
     - 19,193
     - -2.1
     - -292.8
     - -292.8
   * - high part tested without carries
     - ``atk_sequencer``
     - 138,073
     - 17,366
     - 18,546
     - 54.0
     - -179.1
     - -179.1
   * - release look-ahead and revealing list added
     - ``atk_sequencer``
     - 154,318
     - 19,900
     - 21,088
     - -768.1
     - -1,145.0
     - -1,145.0
   * - high part tested without carries
     - ``atk_seq_index``
     - 111,454
     - 8,284
     - 13,268
     - 19.3
     - -349.6
     - 44.7
   * - insert stage a cycle after the decision (table row)
     - ``atk_seq_index``
     - 114,226
     - 8,143
     - 13,493
     - 16.0
     - -280.2
     - 18.5

In the first run both units met under the estimate.

- In the index alone the worst path with an ideal clock ran from the input ``query_key`` through the 32-bit
  offset of an entry and the maximum of a group of eight into ``group_extent_reg``. The worst path between
  registers (-88.5 ps) took the maximum across the nine groups as a chain of compares.
- In the sequencer the worst path between registers ran from the head count (``u_index.entry_count_reg[0]``)
  through the release step, the pop and the drain of the insert stage into ``u_index.stage_key_reg``
  (62 cells).
- The end of a held packet found its entry by reading the end flags of all 64 slots at the entry's slot, a
  64-to-1 select twice per entry. Each entry now compares its slot with the slots of the three lines.

Coverage is now asked by every line that starts a packet, so three compares of 67 entries run each cycle
(see the interface specification, "Line arbiter and sequencer"). An answer is formed over two cycles and must
still hold at the decision. It covers the packets in the index and the stage at the start of the query cycle,
less a head that leaves in that cycle, with the ends of that cycle and the next applied. Packets still
arriving are compared in the second cycle from registers of their line, with an offset registered in the
first. A session change or clear in either cycle gives no coverage. Packets inserted in the query cycle or the
next are still open on their lines at the decision, where the sequencer covers them.

The three compares moved the worst estimated path to the query. The query number minus the session base was
a carry chain in front of the offset of every entry (``key_base_reg`` to ``u_index.group_extent_reg``,
-75.0 ps). These changes brought the sequencer to 54.0 ps under the estimate:

- The index takes the first number and the base, and subtracts both from an entry key in one carry-save step.
- Only the low 16 bits of the offset are added. The high part is tested for zero without a carry chain,
  against the carries its own bits would give.
- Across the groups, every pair of group results is compared at once and the one that beats all others is
  selected (45 compares of 16 bits a query), in place of a tree of compares.
- A full index drains its stage in the cycle after a pop, so the pop no longer selects the stage entries.
  The sequencer pops only with an empty stage, so this changes no outcome.

The estimate's worst path in the sequencer now lies in the measure unit (``u_measure.in1_data_reg`` to
``u_measure.pm1_lo_reg``). With an ideal clock the worst path (-179.1 ps) runs from ``owner_line_reg``
through the decision into ``u_counters.held_backlog_reg``, outside the index. The worst paths into the index
are the insert of a packet that the decision holds (``owner_line_reg`` to ``u_index.stage_tq_reg``,
-145.1 ps) and the coverage compare (``key_base_reg`` to ``u_index.group_extent_reg``, -133.4 ps). Both are
paths to watch. The index alone has 44.7 ps between registers, and its worst path with an ideal clock starts
at the input ``key_base`` under the 40 % input budget, which the sequencer feeds from a register.

The largest flop array of the index is the packet times of the slot table (``slot_tq_reg``, 64 by 40 bits,
2,560 bits), then the keys (``entry_key_reg``, 64 by 32 bits, 2,048 bits). These sizes come from the
declarations, and the runs, which refuse an array over 4,096 bits, accepted the unit. The slot table keeps
its 64 by 54 bits in flops.

The index makes the sequencer three times larger than the row measured without it (5,590 um2 and 8,815
registers). Over the 32 feeds of the large build that is about 415,000 um2 and 274,000 registers more, a
third of the area of the third run of the large build, which had no index. The large build has not been
synthesized again with the index. Moving the slot table behind a RAM wrapper would take 3,456 flops a feed
out and needs the head's slot a cycle ahead. This was not done.

The release step then gained a look-ahead of the entry behind the head, so that heads leave one a cycle, and
the hole timer gained a list of revealing packets in a RAM behind the wrapper (the two macros). With both,
``make synth-unit-atk_sequencer`` missed by 768.1 ps under the estimate and by 1,145.0 ps with an ideal clock,
and a run of the same RTL at the start of the changes below gave the same figures. The worst path ran from
the look-ahead's valid flag (``next_ahead_valid_reg``) through the head distance, the held span and the
decision into a covered count (``cover_reg[2]``) and, with an ideal clock, into the insert stage
(``u_index.stage_cell_reg``), 89 to 93 cells deep.

One change was tried before and not kept. Loading the next entry's distance into the head register at a pop,
so that the decision reads it from a register, gained 35.3 ps with an ideal clock (-1,109.7 ps) and lost
19.3 ps under the estimate (-787.4 ps), in two runs. The worst paths then started at a line's message index
(``u_measure.in3_data_reg``) and ran through the decision into the insert stage (``u_index.stage_tq_reg`` and
``stage_key_reg``, 89 to 94 cells), because a packet was decided and inserted in one cycle.

Insert stage a cycle after the decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision now sets one valid bit per line in a registered insert stage in line order
(``atk_seq_insert``), and the three-entry stage that sorts into the index takes the entry in the next cycle.
The key, count, cell and packet time of an entry come from the line's packet registers, which load at the
packet start and hold until the line's next start, so they carry the values that the decision used to insert.
A bound checker (``atk_seq_feed_chk``) asserts this for every insert. The coverage compare searches the new
stage as three more leaves of its last group, and the window counts it. The head distance register follows
the head of the next cycle after a pop or a drain, the head count leaves the decision's path through a
register before the counters, and the lines' open packets need no test against the insert of the same
cycle. The runs, all ``make synth-unit-atk_sequencer`` at the slow corner:

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - registers
     - area (um2)
     - layout estimate (ps)
     - ideal clock (ps)
     - run time (s)
   * - before the change, again
     - 154,318
     - 19,900
     - 21,088
     - -768.1
     - -1,145.0
     - 45.0
   * - registered insert stage, fields from the decision
     - 154,853
     - 19,901
     - 21,093
     - -678.7
     - -970.7
     - 53.1
   * - fields from the line registers, held count registered
     - 156,819
     - 19,501
     - 21,333
     - -288.6
     - -509.0
     - 64.7
   * - open packets without the insert test
     - 153,676
     - 19,501
     - 20,971
     - -261.1
     - -539.5
     - 71.1
   * - the same at the higher effort
     - 152,485
     - 19,501
     - 20,977
     - 0.2
     - -352.1
     - 170.4
   * - decision moved into ``atk_seq_feed`` (table row)
     - 152,485
     - 19,501
     - 20,977
     - 0.2
     - -352.1
     - 682.6
   * - decision and release fixes merged
     - 155,148
     - 19,749
     - 21,511
     - -220.5
     - -625.9
     - 163.7
   * - window owed to starts past it (table row)
     - 159,368
     - 19,754
     - 21,909
     - -132.5
     - -477.9
     - 798.3

The first five runs used four threads, the last two threads of a machine under heavy load. The split of the
decision into its own module gave the same figures. The index alone, with the insert stage, meets with 16.0 ps
under the estimate and 18.5 ps between registers (``make synth-unit-atk_seq_index``, 114,226 cells, 8,143
registers). Its worst path with an ideal clock (-280.2 ps) starts at the input ``end_valid`` under the 40 %
input budget, which the sequencer drives from its event and line registers.

At the default effort the worst path runs from ``owner_line_reg`` through the verdicts, the change of
expected, the rebase of the third line's new packet, its hold request and the window's admission into the
covered count ``cover_reg[2]`` (77 cells), all inside the decision and the release step. The stage's own
fields, the hole timer's inputs and the held count are off that path. At the higher effort the sequencer meets
the clock by 0.2 ps under the estimate, from the head count (``u_held.u_index.entry_count_reg[0]``) to
``u_feed.coverer_reg[5]``, which leaves no margin. With an ideal clock the worst path is -352.1 ps, from
``owner_line_reg`` to ``u_holes.hole_open``, and paths between registers are as negative, so the sequencer is
a path to watch after layout. The decision of a third line's packet after the verdicts of the same cycle is
what is left, and shortening it needs the decision to form its hold requests for each change of expected in
parallel.

One more change was tried and not kept. Taking the head distance in the decision's own cycle from the head
key, expected and the session base, so that it is never a cycle old after expected moves, gave -38.0 ps under
the estimate and -609.7 ps with an ideal clock at the higher effort (one run on two threads, 680.8 s). The
ideal-clock path ran from the head key (``u_held.u_index.entry_key_reg[0]``) through the held span and the
decision into ``held_count_reg``.

The decision and release fixes that followed (a coverage answer kept from each packet's start, window-full
starts placed against the head by key, heads passed by key) were merged after these runs. With them the
sequencer misses by 220.5 ps under the estimate and 625.9 ps with an ideal clock at the higher effort (one run
of ``make synth-unit-atk_sequencer`` on four threads, 163.7 s). Both worst paths end in the covered count
``u_feed.cover_reg[2]``, under the estimate from ``u_measure.in3_data_reg[0]`` and with an ideal clock from
``owner_line_reg[0]`` (75 cells). The release step's count of starts owed a head, merged last, gave
-132.5 ps under the estimate and -477.9 ps with an ideal clock (798.3 s on four threads of a loaded machine),
both from the third line's event register ``u_measure.in3_data_reg`` into ``u_feed.cover_reg[2]``. This was
the second attempt at the sequencer's clock, and the miss is listed with the known issues.

Design-review evidence
~~~~~~~~~~~~~~~~~~~~~~

- The timebase loop closes at the slow corner under the estimate (12.9 ps). With an ideal clock its worst
  path is -76.9 ps, from ``load_reg`` to ``now_lo_reg``, where it had 47 ps in the first run. With time to
  spare under the estimate, synthesis now shares one ripple adder (28 full adders) between the two relations
  of the decision stage and puts the ``load_reg`` select in front of it. The ``load`` net that follows drives
  137 loads unbuffered, which takes about 280 ps of the path and which the router will buffer.
- The statistics sums close. The worst estimated path of ``atk_delay_stats`` is the 32-bit low limb
  (``g_lane[0].lane.c_row_reg`` to ``g_lane[0].lane.w_lo_reg``) at 31.9 ps. Its worst ideal-clock path
  (-516 ps) is the host read select that drives the address pins of 48 register-file macros unbuffered, which
  the router will buffer.

Large build
-----------

We synthesized the whole large build four times as one flat design. The first run gave -179.5 ps under the
layout estimate. The second, after the changes under "Changed paths" but before the crossbar and bank changes,
gave -179.8 ps and still needed the flop-array limit raised to 20,000 bits. The third run, ``make synth`` with
the limit at its default of 4,096 bits, took the design with the crossbar split per bank, the bank's window
bounds a stage earlier, the buffer's pop path taken apart and the sequencer split, but without the held index
of the sequencer and without the output gates added for reset. It took 19 minutes 38 seconds of wall time on
four threads (25 minutes of processor time). The fourth run, ``make synth`` again, took the design with the
held index, the release look-ahead, the hole timer's revealing list and the insert stage a cycle after the
decision (the RTL before the decision moved into ``atk_seq_feed``, which gives the same sequencer netlist in
the unit runs). It ran at the default effort, took 42 minutes of wall time on four threads of a heavily
loaded machine (48 minutes of processor time) and peaked at about 17.7 GB of memory, which left the
machine with under 1 GB free. Only the slow corner was run, hold was not timed and no layout was run.

.. list-table::
   :header-rows: 1

   * - figure
     - second run
     - third run
     - fourth run
   * - cells
     - 3,278,942
     - 3,429,523
     - 7,061,909
   * - registers
     - 701,732
     - 720,264
     - 1,082,904
   * - macros
     - 2,432
     - 2,432
     - 2,496
   * - area
     - 1,222,624 um2
     - 1,242,124 um2
     - 1,731,897 um2
   * - slack, layout estimate
     - -179.8 ps
     - -104.5 ps
     - -900.2 ps
   * - slack, ideal clock
     - -901.8 ps
     - -588.7 ps
     - -1,660.1 ps

- In the third run the only path reported under the estimate runs from the write-stage forward of a join
  bank to its aging test (``u_core.g_bank[2].u_bank.cmp_wr_fwd[1]`` to ``dec_expired[7]``, 46 cells, 31 of
  them full adders). The bank alone meets with 3.1 ps on the same test, where synthesis mixes in faster cells.
  In the flat build the three-term add of the aging test is left as a plain ripple. The second run missed on
  the window compare of the bank, which the change to the load stage has removed.
- With an ideal clock the worst path of the third run runs inside a sequencer, from the event pipeline of
  ``u_measure`` (``in3_data_reg``) to ``base_reg``, -588.7 ps over 53 cells. The sequencer alone misses by
  26.3 ps with an ideal clock on the same rebase path. The estimate does not list it.
- The buffer's pop path, the worst path with an ideal clock in the first two runs (-901.8 ps to
  ``done_reg``), is no longer the worst.
- In the fourth run the worst path under the estimate is a sequencer's decision, from the head distance
  (``u_core.g_feed[12].u_sequencer.u_held.head_ahead_reg``) through the held span, the verdicts and the
  window's admission into the covered count ``cover_reg[2]`` (93 cells). With an ideal clock it is the same
  decision in another feed, from ``owner_line_reg`` to ``cover_reg[2]`` (97 cells). The fifty worst endpoints
  are all in sequencers. The sequencer alone meets only at the higher effort, and this run used the default
  effort for the whole design. With the clock out of reach by that much, synthesis aims only at what it can
  reach, so other paths may miss by as much as the worst, and the run says nothing about them. The next worst
  paths it lists start at the reset input (to ``s_axis_tready[0]``, -603.3 ps, and to the ring DMA's
  ``prod_reg``, -542.9 ps), nets that the router will buffer.
- The held index, the revealing list and the insert stage double the cell count of the third run and add
  about 490,000 um2 (39 %) and 363,000 registers over the 32 feeds. The 64 more macros are the revealing
  lists, two per feed.

Black boxes
~~~~~~~~~~~

One sequencer with the window unit is 539,144 cells and took 2.4 GB alone, and the fourth flat run already
peaked at 17.7 GB, above the limit of 14 GB that every run now has. ``make synth`` therefore takes the units of
``UNIT_BOXES_atk_fh_large`` (``syn/units.mk``) as black boxes. Each box unit is synthesized once, flat and at
its large-build parameters (``FEED=0`` for the sequencer). OpenSTA writes a Liberty model of that netlist with
the setup time of every input and the clock-to-output delay of every output, and a second model is built from
the port slacks of the same netlist. The top run reads the first model only after the two agree within 1 ps on
every setup time and 10 ps on every output delay (``model_check.txt``). The top run times every path that
crosses a box through its model, so a box adds only its paths between registers, which its own run gives. The
build's worst path is the worst of the top run and of the boxes' own runs, and ``summary.txt`` names it with its
start, end and run (``build_slack``, ``build_run``, ``build_startpoint``, ``build_endpoint``).

We checked the models of three units, each made with ``make synth-model-<unit>``:

.. list-table::
   :header-rows: 1

   * - unit
     - setup times
     - output delays
     - input-to-output arcs
     - largest output difference
     - check
     - model and check (s)
   * - ``atk_sequencer``
     - 2,158
     - 284
     - 0
     - 7.6 ps (``m_rec_ring[0]``)
     - pass
     - 171 and 304
   * - ``atk_join_bank``
     - 2,454
     - 230
     - 16
     - 138.1 ps (``init_done``)
     - fail
     - 83 and 196
   * - ``atk_port_ingress``
     - 13,725
     - 790
     - 1
     - 29.2 ps (``m_ev_data[4]``), 15 outputs over 10 ps
     - fail
     - 423 and 876

Setup times agree within 0.002 ps in all three. The failing outputs share their net with loads inside the unit.
In the bank, ``init_done`` is driven by the same INVx8 as 325 loads inside, which takes it to 264.2 ps, where
the written model gives 126.1 ps. A box with such a model would be timed short in the top run, so only the
sequencer is a box, and the join banks and the port ingress units stay flat.

The first three runs of ``make synth`` with the sequencers as boxes were stopped by the memory guard, each
because the machine fell below its floor of 2 GB free while other jobs, mostly simulations, held about 10 GB,
and never because the run itself passed 14 GB. Each time the make target failed and no summary was written.
The later runs were given ``-o syn/units.mk``, because only a comment of that file had changed since the
sequencer netlist was built.

.. list-table::
   :header-rows: 1

   * - run
     - end
     - wall time (s)
     - peak of the run (GB)
     - least free on the machine (GB)
   * - first
     - stopped
     - 690
     - 7.09
     - 1.93
   * - second
     - stopped
     - 350
     - 4.70
     - 1.96
   * - third
     - stopped
     - 599
     - 8.02
     - 1.72
   * - fourth
     - finished
     - 706
     - 7.88
     - 2.85

The fourth run (``make synth -o syn/units.mk``, default effort, four threads at a load of about 30) gave the
figures below. The build counts every box as its whole unit from the sequencer's own run
(``make synth-unit-atk_sequencer``, whose netlist the model was made from). The top's own area includes the
model area of each box.

.. list-table::
   :header-rows: 1

   * - figure
     - top run, 32 boxes
     - whole build
   * - cells
     - 2,327,192
     - 19,579,768
   * - registers
     - 463,926
     - 1,989,686
   * - macros
     - 2,432
     - 2,432
   * - area
     - 3,301,846 um2
     - 3,303,673 um2
   * - slack, layout estimate
     - -38.5 ps
     - -2,955.7 ps (sequencer run)
   * - slack, ideal clock
     - -883.7 ps
     - -4,257.7 ps (sequencer run)

- The build's worst path under the estimate is the sequencer's own, from
  ``u_reorder.u_index.line_entry_reg[1][5]`` to ``u_reorder.u_index.ready_reg[24]`` (144 cells), in each of
  the 32 sequencers. With an ideal clock it is the sequencer's path from ``line_entry_reg[2][5]`` to
  ``ready_reg[23]`` (165 cells).
- The top run's own worst path runs from the timebase (``u_core.u_timebase.out_lo_reg[14]``) to the
  ``now_ts[14]`` pin of a sequencer, -38.5 ps under the estimate over two cells. The model gives ``now_ts`` a
  setup time of up to 2,340 ps, so the pin leaves the top about 260 ps. With an ideal clock the same net
  (``now_ts[16]``) is one INVx1 that drives the 32 sequencers without buffers (174 fF), -883.7 ps, which the
  router will buffer.
- The whole build is 3,303,673 um2, of which the 32 sequencers are 2,228,343 um2 (67 %). That is almost twice
  the 1,731,897 um2 of the fourth flat run.
- The top run took 706 s of wall time (1,212 s of processor time) and peaked at 7.9 GB. Building the box took
  the sequencer run (252 s), its model (171 s) and the check of the model (304 s) before it.

Two more runs of plain ``make synth`` built the box from the sequencer with its event engine and passed. The
first, on commit 8aa6f1c before the join bank's registered aging guard, gave a whole build of 9,985,551 cells,
with the sequencer's own path (-116.6 ps, see "Event engine and release step") as its worst and the top run
alone at -111.8 ps. The second, on the RTL as it stands (commit 7041192), gave the figures below. The top run
took 404 s on four threads and peaked at 7.99 GB.

- The whole build is 9,987,511 cells, 1,497,988 registers and 2,127,501 um2.
- Its worst path under the estimate is the top run's, -167.7 ps, in a join bank from ``cmp_wr_fwd[0]`` to
  ``dec_expired[3]`` (44 cells). The first run missed on the same kind of bank path from ``cmp_wr_fwd[0]`` to
  ``dec_delay[1][39]`` by 111.8 ps. The bank laid out alone meets by 42.0 ps at the slow corner.
- With an ideal clock the top run's worst path is -492.2 ps, in port 0's walker from ``msg_ptr_reg[0]`` to
  the beat FIFO's ``head_reg[70]``, and the build's is the sequencer's (-525.6 ps). The walker and the port
  ingress laid out alone meet.

Block time into the sequencers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer uses ``now_ts`` in the cycle it arrives, and its model gives the pin a setup time of about
2,440 ps, so the net that brings it has about 160 ps with an ideal clock. In the fourth run one register of the
timebase drove all 32 sequencers through one inverter. The top level now puts a copy of ``now_ts`` in a register
in front of the sequencers, which adds one cycle of lag for them (Interface specification, Timebase). The
copies carry the ``keep`` attribute, because synthesis would otherwise join equal registers into one. We ran
``make synth -o build/syn/atk_sequencer/netlist.v`` for each step, since the sequencer's RTL and netlist did
not change, and the group ``now_sequencer`` of ``UNIT_PATHS_atk_fh_large`` gives the worst path into the
sequencers' ``now_ts`` pins with an ideal clock.

.. list-table::
   :header-rows: 1

   * - run
     - worst path of the top, layout estimate
     - ``now_sequencer``, ideal clock
     - worst register path of the top, ideal clock
   * - fourth run, no copy
     - -38.5 ps, ``u_timebase.out_lo_reg`` to ``now_ts``
     - -883.7 ps (one INVx1 into 32 sequencers)
     - -883.7 ps, the same net
   * - one copy for each group of eight
     - -28.6 ps, ``now_group_reg[2]`` to ``now_ts`` of feed 16 (DFFHQNx1 and INVx4)
     - 27.4 ps
     - -382.1 ps, ``u_walker.msg_ptr_reg`` to ``u_beat_fifo.head_reg`` of port 2
   * - one copy for each sequencer
     - not among the worst listed, so no worse than the run's -14.9 ps, a join bank's aging test
       (``g_bank[0].u_bank.cmp_op`` to ``dec_expired_b``, 44 cells, 31 of them full adders)
     - 55.4 ps (DFFHQNx1 and INVx4 into one sequencer)
     - -351.1 ps, the same aging test in ``g_bank[4]`` (from ``cmp_wr_fwd`` to ``dec_expired``)

One copy for eight sequencers left the estimate 28.6 ps short, because the inverter behind the register still
drives eight boxes across a wide area. With a copy for each sequencer the estimate no longer lists the path. It
gives only the worst path of each kind, so the copy's own figure under the estimate is not known beyond that
bound. The top now misses under the estimate by 14.9 ps on the aging test of a join bank, the path that the
third flat run missed on. The bank alone meets on it with 3.1 ps, and the flat top builds its three-term add
as a plain ripple. It has no RTL change yet. The build's worst path stays the sequencer's own
(``build_slack``, -2,909.0 ps in both runs).

The run with a copy for each sequencer gave 2,335,072 cells, 465,986 registers and 3,304,423 um2 for the top
(19,559,200 cells and 3,306,337 um2 with the boxes counted whole). It took 681 s of wall time on four threads
and peaked at 7.9 GB, and the group run 639 s on two threads at 6.6 GB. Three more runs were stopped by the
memory guard, when other jobs took the machine's free memory down to between 0.5 GB and 1.6 GB.

Netlist simulation
------------------

``make gate-small`` runs the netlist of the small build (``atk_fh_small``) in the simulator with the cell models
of the PDK and our macro models, timing checks off, from unknown state. The netlist keeps no hierarchy, so the
checkers and the monitors of the event buses and the banks are not bound.

``gate-small-reset`` (``dv/gate/tb_gate_reset.sv``) holds both resets for eight cycles with every input idle.
It then writes IRQ_ENABLE.INIT_DONE and polls STATUS until INIT_DONE is set, and fails if that has not
happened within 20,000 cycles (``GATE_INIT_LIMIT``). Next it enables every ring (its own base, SIZE_LOG2 12),
every port (BYTE_TIME 0.8 ns), domain 0 and all eight feeds (lines A and B on two neighbouring ports, WINDOW
64, REORDER_TO 20 us, RECOVER_TO 100 us, output enabled), sets CONTROL.ENABLE and clears IRQ_CAUSE. It then
idles for ``GATE_CHECK_CYCLES`` (400) cycles with no traffic. In every cycle from the first reset edge to the
end it checks these outputs for X and Z:

* ``s_axis_tready`` and ``m_axis_tvalid`` of every port and feed
* ``s_axil`` ``awready``, ``wready``, ``bvalid``, ``arready`` and ``rvalid``
* ``m_axi`` ``awvalid``, ``wvalid`` and ``bready``
* ``irq``

Each access must also end with a known OKAY response and known read data. The levels the specification gives
are checked as well. Every one of these outputs must be low during reset, ``tready`` must stay low until
``init_done`` (two cycles before ``irq`` rises) and be high on every port in the idle window, where no stream
or burst may start and ``irq`` must be low. ID, CONTROL, IRQ_CAUSE, STATUS and FREE_CELLS (256) are read back.
``make gate-small-reset-rtl`` runs the same testbench on the RTL in four states.

``gate-small-scenario`` runs ``smoke_small`` with the scenario runner's ``--netlist`` option. The expectations
come from the model with the events at the cycles of their beats. For ``smoke_small`` the port-timed model
gives the same expectations.

The table's runs used a netlist synthesized from commit fce8e9f at effort ``low`` on three threads (307 s,
7.1 GB, 2,494,148 cells, 415,697 registers and 490 macros). ``gate-small-reset`` was run once more, with its
defaults, on a netlist of commit 03292aa. That netlist took 263 s at effort ``low`` on four threads (7.8 GB
at peak) and holds 2,676,033 cells, 430,705 registers and 490 macros. It was run again on a netlist of the
RTL of commit aced63c, synthesized with the defaults (effort ``medium``) in 611 s and 8.3 GB at peak, with
2,646,171 cells, 430,913 registers and 490 macros, and on a netlist of the RTL as it stands (commit 724be56),
synthesized the same way in 631 s and 8.8 GB at peak, with 2,653,870 cells, 433,002 registers and 490
macros. All three runs passed with the same cycle counts as the first row, 5,738 cycles checked and no
control output unknown.

.. list-table:: Netlist runs on fce8e9f
   :header-rows: 1

   * - run
     - cycles
     - result
     - wall time
   * - ``gate-small-reset``
     - 8 in reset, 4,616 to STATUS.INIT_DONE read set (``init_done`` in cycle 4,609), 705 configuring with 70
       writes, 407 idle, 5,738 checked in all
     - pass, no unknown control output
     - 36 s to 69 s
   * - ``gate-small-reset`` with ``GATE_CHECK_CYCLES=3000``
     - as above with 3,007 idle, 8,338 checked
     - pass
     - 77 s
   * - ``gate-small-reset`` with ``GATE_RESET_CYCLES=1``
     - 1 in reset, then as above, 5,731 checked
     - pass
     - 45 s to 57 s
   * - ``gate-small-reset`` with ``GATE_RESET_CYCLES=0 GATE_INIT_LIMIT=6000``
     - 6,006 checked
     - fails as it should: every control output unknown from the first cycle, no write answered, INIT_DONE
       never read
     - 43 s to 60 s
   * - ``gate-small-scenario`` (``smoke_small``)
     - 20,998, 16 frames, 7 bursts on ``m_axi``
     - pass: both feeds' streams, the ring records, 68 counters and 4 histograms equal the model, every cell
       back on the free list
     - 186 s

The wall times were taken on the shared machine at a load average of 20 to 30, with three simulator threads.
The RTL gives the same cycle counts in four states and with a random two-state start (seeds 2 and 3).

Flop arrays over 4,096 bits
---------------------------

No flop array outside the RAM wrappers holds more than 4,096 bits. The largest ones left are the packet
times of the held index's slot table (64 entries of 40 bits, 2,560 bits), one per feed, and a bank queue of
``atk_join_xbar`` (16 entries of 127 bits, 2,032 bits), one per bank. The queue takes up to eight writes a cycle
and so stays in flops.

Division in the sequencer
-------------------------

``line_ref`` in ``atk_sequencer`` computes ``(other_line + LINES - line_index - 1) % LINES``. Where it is called
with a signal (``from_line`` in ``rebase``) synthesis builds nine 32-bit dividers per sequencer before it
reduces them. They made up about 14 % of the large build's gates at the start of the run, and they break the
rule against division on signals. A case on the two-bit line number gives the same result.

Lint of each build
------------------

The elaboration checks of ``make elab`` pass on both builds, and on every unit alone (``make synth-lint``), with no
error. The warnings are of two kinds.

- A read whose index has enough bits to pass the end of its array. Simulation returns unknown there and the
  netlist any value, so the two differ only if the index really passes the end.
- A register read inside a function instead of through an argument. A combinational block that calls the
  function does not wake when that register alone changes in an event-driven simulator, while the netlist
  follows it at once.

.. list-table::
   :header-rows: 1

   * - unit
     - location
     - read
     - judgement
   * - ``atk_port_ingress``, ``atk_ingress_parser``, ``atk_ingress_header``
     - ``atk_ingress_header.v:138``
     - ``hdr_reg`` at ``l2_bytes*8``
     - Harmless. ``l2_bytes`` only takes 14, 18 or 22, and the highest slice ends at bit 879 of 896.
   * - ``atk_port_ingress``, ``atk_ingress_parser``, ``atk_verdict_delay``, ``atk_join_bank``
     - ``atk_ram_1r1w.v:284``
     - flop array of a wrapper of 6, 14 or 22 words
     - Harmless. These are FIFOs whose pointers wrap at the last word.
   * - ``atk_delay_stats``
     - ``atk_ram_1r1w.v:284``
     - flop arrays of 96 and 6,144 words (72 and 4,608 in the small build)
     - Harmless. Rows come from histogram numbers below 96, and a host read is issued only after the range
       check (``hist_ok``).
   * - ``atk_pkt_buffer``
     - ``atk_out_window.v:91``
     - ``exp_rots_reg`` at ``exp_stripe_reg*ROT_W``
     - Harmless. In the large build a cell has one stripe, and the stripe counter stands at 1 only while the
       expander is idle. ``exp_rot`` is used only under ``exp_push``, which needs ``busy``.
   * - ``atk_pkt_buffer`` (small build)
     - ``atk_buf_alloc.v:179``
     - ``cfg_feed`` at the feed of an admission request
     - Harmless. Feed numbers come from group entries, and the ingress accepts a group entry only if its feed
       is below ``NUM_FEEDS``.
   * - ``atk_port_ingress`` (small build)
     - ``atk_ingress_header.v:373``
     - ``cfg_feed`` at ``s4_feed_reg``
     - Harmless, for the same reason.
   * - ``atk_csr``
     - ``atk_csr_tables.v:353`` to ``358``
     - the six tables at their selected entry
     - Harmless. Each select is forced to zero outside its region and is bounded by the table size.
   * - ``atk_csr``
     - ``atk_csr_counters.v:176``
     - ``shadow`` at ``index_reg`` (10 bits, 589 counters)
     - Harmless. The value is used only under ``hit_reg``, which is set only for an index in range.
   * - ``atk_sequencer``
     - ``atk_seq_session.v:394`` to ``396``
     - ``key_from``, ``far_from`` and ``fault_from`` (nine entries) at line x 3 + source
     - Harmless. The source is 0 to 2, so the index is at most 8.
   * - ``atk_sequencer``
     - ``atk_seq_coverage.v:113`` to ``117``, ``196``
     - the slot table (96 slots) at a seven-bit slot number
     - Harmless. Slot numbers come only from the free pick and the links, which hold slots below 96.
   * - ``atk_sequencer``
     - ``atk_seq_index.v:173`` to ``184``
     - the entry table (80 entries) at a seven-bit entry number
     - Harmless. Entry numbers come only from the free pick and the scan, which give entries below 80.

These sequencer rows come from ``make synth-lint-atk_sequencer`` on the rebuilt sequencer (20 warnings, all
of the first kind).

Layout
------

Every unit of ``syn/units.mk`` is laid out alone at its large-build parameters, with the stock OpenROAD flow
scripts on ASAP7. The large build holds about 10 million cells and a single unit up to 486,000, far past the
40,000 cells up to which a block is laid out whole, so the layout is made unit by unit and no layout of a whole
build was run. The sequencer is laid out once, at ``FEED=0``, as in synthesis (see "Limits of these results").
Every run takes the netlist of the unit's own synthesis run, the constraints of ``syn/atk_fh.sdc`` and the
settings of ``syn/pnr/config.mk``. These serve every unit, and four units add settings of their own (see
"Unit settings").

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``make pnr-unit-<unit>``
     - synthesis of the unit with its inner stages, then the flow from floor plan to the final report, in
       ``build/pnr/<unit>/``. Fails on any miss of the pass rule below
   * - ``make equiv-unit-<unit>``
     - the layout, then the proof of the routed netlist (``6_final.v``) against the RTL of the unit. With
       ``-o pnr-unit-<unit>`` it proves the layout that stands, without a new one
   * - ``make pnr``
     - ``make equiv-unit-<unit>`` for every unit, ``PNR_JOBS`` (2) at a time. It goes on past a unit that
       fails, writes the table below to ``build/pnr/table.rst`` and then fails if any unit missed, has no
       report or was not proved
   * - ``make pnr-table``
     - the table from the reports as they stand
   * - ``PNR_CORES``, ``PNR_TIME_LIMIT_MIN``
     - cores of one run (3) and its time limit (120 minutes)

Plain ``make pnr`` has not been run as a whole. The runs of the table below took from about 75 s
(``atk_timebase``) to 41 minutes of layout and 5 minutes of proof (``atk_pkt_buffer``) each, on two to four cores
of a shared machine. The packet buffer held up to 9.1 GB in the router and about 10.5 GB in its proof (second
attempt, see "Packet buffer"), so ``PNR_JOBS`` should not be raised on a machine of 24 GB.

Set-up
~~~~~~

- Corners: slow (``WC``, SS libraries) and fast (``BC``, FF libraries). The RAM macros have one Liberty file
  each, which serves at both corners.
- RAM macros: the ``fakeram`` and ``fakeregfile`` views of the platform, placed by the flow with a halo of
  2 um unless a unit sets its own.
- Floor plan: 50 % core utilization. A unit alone has up to 29,411 pins, so pins take every track of M4 and M6
  on the sides and of M5 and M7 at the top and bottom. The ingress header and the key extractor start at 15 %,
  the port ingress at 20 % and the record writer at 40 %, so that their pins fit on the die edge. The delay
  statistics and the join bank, whose area is mostly macros, start at 30 %.
- Resets: the flow reads the constraints again before the clock tree, and from then on the resets carry the
  same delays as the data inputs (see "Constraints").
- Hold: the flow repairs hold at both corners after the clock tree and after global routing. The clock tree of
  a large unit is several hundred picoseconds deep, while the minimum input delay is 130 ps, so every input
  bit needs a chain of hold buffers. The flow's own repair stops at a buffer count of a fifth of the cells, so
  a second hold repair without that cap follows the clock tree.
- Final timing uses the parasitics extracted from the routed layout.

A run passes when every net is routed, the router leaves no DRC violation, and setup and hold slack are zero
or more at both corners. ``syn/pnr/pnr_report.py`` reads the figures of a run from the flow's final report
(``6_signoff.rpt``, written by a hook of the final step), the router's DRC report and the router's log. It
fails on a missing report, a missing or repeated line, a line it cannot parse, a DRC count that differs from
the router's own, a slack printed as ``-0.00`` and a slack of a corner where no path is timed (the timer then
gives about 1e42 ps).

Unit settings
~~~~~~~~~~~~~

Three faults kept units from closing. Their settings are in ``syn/pnr/config.mk``, and for the clock tree in
``tools/pnr.mk``.

- Register file pins. The ``fakeregfile`` views leave M4 open in a strip 76 nm wide beside their signal pins,
  and their supply pins start 24 nm past the signal pins. The router put wire ends and vias into that strip
  and left spacing, end-of-line and short faults against the supply pins at every such macro, about 17,000 of
  the 20,094 faults of the delay statistics. ``syn/pnr/macro_obstruction.tcl`` widens the M4 obstruction of
  each register file view in the database to its whole outline, as the ``fakeram7`` views already have it, so
  the pins are reached from outside the macro only. The LEF files are not changed. The delay statistics, the
  join bank and the packet buffer run it.
- Macro placement. The macro placer set macros in clusters with pin edges facing each other about 2 um apart.
  The delay statistics' 204 register files are placed by ``syn/pnr/place_macros.tcl`` instead, in groups of
  two columns that face one channel of 26 um, with the tiles that share data bits on the same channel. The
  same array did not route in the join bank, whose wide forwarding logic then had only M6 free over the
  macros, so the bank keeps the macro placer with a halo of 4 um. The sequencer's three register files are
  stacked unmirrored in one column at the middle of the core by ``syn/pnr/place_slot_table.tcl``, because the
  router left about 500 faults at the pins of the mirrored copies the placer made and none at an unmirrored
  one. The packet buffer's macros are fenced 25 um inside the core (``syn/pnr/buffer_macros.tcl``), because
  the placer set 37 of them within 20 um of the die edge, one with 452 pins behind it.
- Clock tree and hold buffers. In units with macros the clock tree reached 330 to 390 ps of skew, against
  under 10 ps in the others. The hold buffers that the late registers asked for on the inputs then sat on
  setup paths from the same inputs. The packet buffer's die is smaller (50 %, 617 um), its clock enters at an
  M7 pin in the middle of the die, and its tree is bounded to 40 ps of skew (``tools/pnr.mk``). Its reset pin
  stands in one group with the output valids, which the reset gates directly (``syn/pnr/buffer_pins.tcl``).
  The join bank repairs setup to a margin of 100 ps before routing, because its routed layout lost 80 ps
  against global routing on inputs whose hold buffers sit on the same nets.

Some units needed an RTL change, each cycle-exact at the ports of the unit around it unless said otherwise:

- ``atk_ingress_walker``: the beat FIFO and the payload FIFO moved from the parser into the walker, so the beat
  pop starts from registers. Before, the walker's worst path ran from its beat inputs to ``beat_ready``
  (-132.0 ps at the slow corner, against 520 ps for a path from input to output). The ``abandoning`` bits
  read each feed's ENABLE after the feed decode.
- ``atk_seq_index``: R is kept in a register of the index, loaded from the next value of the R stage, so the
  compare starts from a register. Alone, the index missed by 135.2 ps from ``run_key`` to ``entry_ready_now``.
- ``atk_sequencer``: the first level of L's tree compares its keys ahead of the late candidate flags, and the
  cursors compare the lines' numbers a stage ahead and run their compares before the head pick.
- ``atk_pkt_buffer``: the output stream forms the fields of each feed ahead of the one-hot grant, and the
  allocator tests each feed's quota beside the decision.
- ``atk_join_bank``: the aging guard is registered ahead of the 64 limit adders. This moves the effect of a
  write of the guard by one cycle, which no port timing of the interface specification fixes.

Equivalence
~~~~~~~~~~~

The routed netlist of every unit is proved equal to the RTL of the unit at the same parameters, with the
macros compared at their pins. The proof starts from two cycles of reset and lets registers be merged or
moved. Where the reference holds an unknown value (a read past the end of a vector, an undriven net, a
``full_case`` or ``parallel_case``), the netlist may give any value there. The reference of every unit but
``atk_timebase``, ``atk_key_extract``, ``atk_key_hash`` and ``atk_record_writer`` holds such a value, so
these proofs say nothing about a netlist's value where the RTL gives an unknown one. In ``atk_csr`` every
such read has its index held in range, so no such value is reached. The sequencer's coverage list, release
step and record unit read their 80-slot tables with 7-bit indexes that are not held in range by the RTL, and
we have not read the other units for it. Only a proof counts as a pass. An undecided check or one that ran out of time is a miss.

The moves of the RTL above are proved only as far as each unit's own routed netlist is proved against its new
RTL. The parser with the walker's FIFOs inside was compared with the parser before the move by a bounded
check of every output, equal for 10 cycles after reset. No proof of the other moves against the RTL before
them was run, and the whole test suite passes on the new RTL.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - utilization (%)
     - setup slack / TNS, slow (ps)
     - setup slack / TNS, fast (ps)
     - hold slack, slow / fast (ps)
     - DRC
     - unrouted
     - equivalence
     - make target
   * - ``atk_timebase``
     - 7,094
     - 1,053
     - 54.9
     - 390.4 / 0.0
     - 1292.8 / 0.0
     - 18.4 / 20.1
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_timebase``, ``make equiv-unit-atk_timebase``
   * - ``atk_port_ingress``
     - 110,285
     - 14,032
     - 23.9
     - 132.2 / 0.0
     - 326.6 / 0.0
     - 42.9 / 14.4
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_port_ingress``, ``make equiv-unit-atk_port_ingress``
   * - ``atk_ingress_parser``
     - 58,900
     - 7,952
     - 55.8
     - 117.2 / 0.0
     - 350.4 / 0.0
     - 45.2 / 16.6
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_ingress_parser``, ``make equiv-unit-atk_ingress_parser``
   * - ``atk_ingress_header``
     - 21,872
     - 2,573
     - 18.6
     - 93.9 / 0.0
     - 317.7 / 0.0
     - 40.2 / 18.4
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_ingress_header``, ``make equiv-unit-atk_ingress_header``
   * - ``atk_ingress_walker``
     - 28,059
     - 3,954
     - 54.2
     - 151.1 / 0.0
     - 404.3 / 0.0
     - 34.9 / 21.5
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_ingress_walker``, ``make equiv-unit-atk_ingress_walker``
   * - ``atk_key_extract``
     - 32,476
     - 3,414
     - 20.9
     - 634.1 / 0.0
     - 1125.0 / 0.0
     - 40.6 / 18.9
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_key_extract``, ``make equiv-unit-atk_key_extract``
   * - ``atk_key_hash``
     - 5,618
     - 840
     - 53.9
     - 972.2 / 0.0
     - 1282.9 / 0.0
     - 63.0 / 28.4
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_key_hash``, ``make equiv-unit-atk_key_hash``
   * - ``atk_verdict_delay``
     - 9,538
     - 1,350
     - 54.4
     - 835.3 / 0.0
     - 1231.6 / 0.0
     - 14.3 / 17.0
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_verdict_delay``, ``make equiv-unit-atk_verdict_delay``
   * - ``atk_sequencer``
     - 282,048
     - 35,965
     - 55.2
     - 93.9 / 0.0
     - 905.4 / 0.0
     - 42.6 / 13.5
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_sequencer``, ``make equiv-unit-atk_sequencer``
   * - ``atk_seq_index``
     - 83,947
     - 9,951
     - 62.7
     - 28.9 / 0.0
     - 254.3 / 0.0
     - 65.9 / 41.6
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_seq_index``, ``make equiv-unit-atk_seq_index``
   * - ``atk_join_xbar``
     - 160,841
     - 20,996
     - 56.4
     - 483.6 / 0.0
     - 1000.2 / 0.0
     - 45.8 / 28.0
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_join_xbar``, ``make equiv-unit-atk_join_xbar``
   * - ``atk_join_bank``
     - 247,560
     - 93,818
     - 33.4
     - 42.0 / 0.0
     - 905.7 / 0.0
     - 5.1 / 10.6
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_join_bank``, ``make equiv-unit-atk_join_bank``
   * - ``atk_pkt_buffer``
     - 775,496
     - 212,245
     - 55.8
     - 1.6 / 0.0
     - 291.5 / 0.0
     - 31.5 / 11.1
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_pkt_buffer``, ``make equiv-unit-atk_pkt_buffer``
   * - ``atk_record_writer``
     - 262,757
     - 32,712
     - 60.8
     - 297.1 / 0.0
     - 1012.6 / 0.0
     - 44.2 / 13.4
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_record_writer``, ``make equiv-unit-atk_record_writer``
   * - ``atk_ring_dma``
     - 11,493
     - 2,289
     - 55.9
     - 330.8 / 0.0
     - 418.4 / 0.0
     - 37.4 / 27.3
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_ring_dma``, ``make equiv-unit-atk_ring_dma``
   * - ``atk_delay_stats``
     - 147,260
     - 69,558
     - 33.9
     - 133.6 / 0.0
     - 333.3 / 0.0
     - 20.3 / 23.2
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_delay_stats``, ``make equiv-unit-atk_delay_stats``
   * - ``atk_csr``
     - 424,922
     - 55,572
     - 55.9
     - 189.1 / 0.0
     - 359.6 / 0.0
     - 62.2 / 21.2
     - 0
     - 0
     - proved
     - ``make pnr-unit-atk_csr``, ``make equiv-unit-atk_csr``

Cells and area count every cell of the layout but fillers, with taps, clock tree, port and hold buffers and
macros. The utilization is that area over the core. Setup slack is the worst slack (positive or negative)
and TNS the total negative slack, both at the slow corner and the fast corner, and hold is the worst hold
slack at each corner. All figures are in picoseconds. The table is written by ``make pnr-table`` from the
reports of these runs, each on two to four cores of a shared machine:

- ``atk_timebase``, ``atk_port_ingress``, ``atk_ingress_parser``, ``atk_ingress_header``,
  ``atk_ingress_walker``, ``atk_key_extract``, ``atk_key_hash``, ``atk_verdict_delay``, ``atk_join_xbar``,
  ``atk_record_writer`` and ``atk_ring_dma``: ``make equiv-unit-<unit>`` with the walker's FIFOs in place,
  from 75 s (``atk_timebase``) to 15 minutes (``atk_record_writer``), synthesis and proof included.
- ``atk_csr``: ``make equiv-unit-atk_csr`` on the RTL as it stands, whole, 17 minutes of layout at 5.3 GB and
  11 minutes of proof at about 8 GB. An earlier ``make pnr-unit-atk_csr`` gave the same figures.
- ``atk_sequencer`` and ``atk_seq_index``: ``make equiv-unit-<unit>`` on the RTL as it stands, 30 minutes and
  8 minutes with the proofs.
- ``atk_delay_stats``: ``make equiv-unit-atk_delay_stats`` on the settings as they stand, 14 minutes with the proof.
- ``atk_join_bank``: ``make equiv-unit-atk_join_bank`` with the registered aging guard, 26 minutes of
  synthesis and layout and 4 minutes of proof.
- ``atk_pkt_buffer``: ``make pnr-unit-atk_pkt_buffer``, 41 minutes on three cores, then the proof of that
  layout with ``make equiv-unit-atk_pkt_buffer -o pnr-unit-atk_pkt_buffer``, which took 5 minutes.

The bank's run took the obstruction script before it gained its two guards (a view with no signal pin, an
obstruction reaching past the outline), which no view of the bank meets. The other settings and the RTL of
every run are those of the repository as it stands.

Every unit passes every check.

The netlists of these runs were synthesized with the resets untimed, so the figures of the layout runs'
synthesis differ by a few picoseconds from the unit table above (``atk_timebase`` 7.2 ps under the estimate
instead of 12.9 ps).

Packet buffer
~~~~~~~~~~~~~

The packet buffer is laid out whole at its large-build parameters: 486,479 cells and 176 macros in synthesis,
775,496 cells after layout. It took four attempts, all of ``make pnr-unit-atk_pkt_buffer``:

.. list-table::
   :header-rows: 1

   * - attempt
     - settings
     - result
   * - first
     - 30 % utilization, clock pin on the die edge, macros placed by the flow, RTL before the changes above
     - clock tree 633 to 1,006 ps deep. -441.9 ps at the slow corner after the clock tree and -495.6 ps
       (TNS -7,101 ps) at global routing. The router stopped with 11,043 violations, 9,705 of them on M4,
       and unrouted nets
   * - second
     - 45 %, clock pin in the middle, macros fenced, the register file obstruction, reset beside the output
       valids, with the output stream and allocator changes
     - clock skew 383 ps. Every net routed, no DRC violation, -54.6 ps (TNS -1,065.5 ps) at the slow corner,
       hold 20.3 and 14.0 ps, proved. The disk ran full during routing, so this run was finished by hand:
       routing was run again from global routing and the final report hook alone after it
   * - third
     - as the second, with the clock tree bounded to 60 ps of skew
     - clock tree 561 to 590 ps deep. 775,980 cells at 50.4 %, every net routed, no DRC violation, -18.6 ps
       (TNS -28.1 ps) at the slow corner, hold 40.6 and 12.1 ps, 287.0 ps at the fast corner
   * - fourth
     - as the third, at 50 % and with the tree bounded to 40 ps (the settings as they stand)
     - clock tree 504 to 532 ps deep. The row of the table above

In the third attempt the worst path ran from the input ``m_axis_tready[18]`` through the lane's skid buffer
into the read data register of its RAM, and about 1,000 ps of it were hold buffers. The clock reaches the
registers about 500 ps after the edge, while an input may change 130 ps after it, and the hold repair puts
the buffers on the input's trunk, which the setup path shares. In the fourth attempt the worst path runs from
``rst`` into a skid buffer's ``head_reg``, through 33 hold buffers, and meets by 1.6 ps, which leaves no
margin.

Limits of these results
-----------------------

- One corner (slow, RVT). Hold is not timed here. The layout times both corners and hold (see "Layout").
- The layout estimate is fitted to the team's router. The open flow builds longer wires and deeper clock trees,
  so its slack after layout can be lower.
- No equivalence check of the netlists of the unit table against the RTL was run. The netlists of the layout
  runs are proved after routing (see "Layout").
- A box is timed by the model of one netlist, built at ``FEED=0``. The feed number enters only compares with
  constants and constant fields of the records, so the other feeds are taken to time alike. The top's netlist
  holds each box as one cell and is no netlist of the whole build.
- A box's estimate comes from its own run, where its ports carry the 40 % budgets of the constraints. The
  sequencer's worst paths are between registers, so this does not enter its figures.
