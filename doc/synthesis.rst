Synthesis results
=================

Every unit is synthesized alone at its large-build parameters, and the whole large build (``atk_fh_large``)
once more as one design. All runs use the slow corner of ASAP7 and the 384 MHz clock (2600 ps). The figures
here are the timing evidence before layout. The targets live in ``tools/synth.mk`` and the unit list with its
parameters in ``syn/units.mk``.

Set-up
------

- Libraries: ASAP7 SS NLDM, RVT only (AO, INVBUF, OA, SEQ and SIMPLE). The cells that the platform excludes
  (the ``x1p`` and ``xp`` sizes, scan flops and clock gates) are excluded here too.
- Memories: ``ATK_SYNTH_MACROS`` is defined, so the RAM wrappers map arrays over 4,096 bits onto the
  ``fakeram`` and ``fakeregfile`` macros, which are timed from their Liberty files. The technology, cell and
  macro LEF files give the wire estimate.
- A flop array over 4,096 bits outside the wrappers is refused, as the layout flow refuses it.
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
   * - output delay, every output
     - 1040 ps maximum (40 %), 130 ps minimum (5 %)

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
     - the whole large build
   * - ``make synth-lint``
     - the elaboration checks of ``make elab`` on each unit alone
   * - ``SYNTH_MEM_MAX_BITS=<bits>``
     - raises the limit on flop arrays for one run
   * - ``SYNTH_THREADS``, ``SYNTH_VTS``, ``SYNTH_EFFORT``
     - threads (4), threshold voltages (``RVT``), effort

Each run writes into ``build/syn/<unit>/``:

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
   * - ``run.log``
     - log of the run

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
     - 5,827
     - 2,242
     - 0
     - 952
     - -1.1
     - -152.7
     - 47.4
     - 2.0
   * - ``atk_port_ingress``
     - 77,303
     - 16,759
     - 0
     - 11,529
     - 9.6
     - -288.2
     - -200.4
     - 34.4
   * - ``atk_ingress_parser``
     - 45,630
     - 12,012
     - 0
     - 6,989
     - 19.1
     - -202.4
     - -21.2
     - 21.0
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
     - 8,816
     - 2,109
     - 0
     - 1,251
     - -181.7
     - -251.2
     - -90.3
     - 4.9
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
     - 32,877
     - 7,906
     - 0
     - 4,991
     - -2.8
     - -204.0
     - -46.5
     - 12.3
   * - ``atk_join_xbar``
     - 121,746
     - 18,440
     - 0
     - 17,962
     - 4.6
     - -140.4
     - -140.4
     - 41.3
   * - ``atk_join_bank``
     - 81,521
     - 11,771
     - 256
     - 81,916
     - -122.3
     - -307.2
     - -307.2
     - 62.9
   * - ``atk_pkt_buffer``
     - 448,340
     - 103,088
     - 176
     - 182,930
     - -428.1
     - -1349.4
     - -693.9
     - 203.7
   * - ``atk_record_writer``
     - 124,680
     - 33,329
     - 0
     - 19,123
     - 64.3
     - 79.4
     - 209.1
     - 26.0
   * - ``atk_ring_dma``
     - 7,799
     - 1,978
     - 4
     - 2,029
     - 2.5
     - -202.9
     - 545.1
     - 3.8
   * - ``atk_delay_stats``
     - 29,701
     - 6,357
     - 204
     - 60,395
     - 8.7
     - -519.3
     - -226.9
     - 16.6
   * - ``atk_csr``
     - 325,577
     - 84,840
     - 0
     - 47,019
     - 16.2
     - -292.2
     - -292.2
     - 97.3
   * - ``atk_fh_large``
     - 3,242,619
     - 699,597
     - 2432
     - 1,219,702
     - -179.5
     - -1097.1
     - -1097.1
     - 1089.9

``atk_join_xbar`` holds a flop array over 4,096 bits and is refused by default (see below). Its row was made with
``SYNTH_MEM_MAX_BITS=20000``.

Units that miss 2600 ps
-----------------------

Four units and one sub-block show a negative layout estimate. Two units need an RTL change, two miss by a few
picoseconds on an input path, and the sub-block figure comes from timing it alone.

``atk_pkt_buffer``, -428 ps
    From ``cfg_feed`` (the lane, output enable and output quota fields) to ``u_queue.pop_rsp_trunc``, 52 cells of
    control logic and no adder. In one cycle the output lane compares the feed backlog with the quota, builds the
    pop eligibility, runs its 32-way round-robin arbiter and encodes the winner. The queue manager then checks
    ``head_ready`` of that feed, runs its own 8-way arbiter over the lanes, selects the feed, reads
    ``q_head_reg`` (32 to 1) and finally ``trunc_reg`` (1024 to 1) with the cell number. The ideal clock shows
    the same end point at -1349 ps. A register on the pop request between the lane and the queue manager would
    split the cycle, and the over-quota and eligibility terms can be formed a cycle ahead, because they depend
    on configuration and backlog only. Reading the truncation flag from the node RAM with the rest of the
    descriptor would also remove the 1024 to 1 select from the cycle. The worst path between registers
    (``u_queue.ap_data_reg`` to ``u_queue.backlog_reg``, -694 ps with an ideal clock, 12 full adders) is the
    backlog update and should be looked at in the same change.

``atk_join_bank``, -122 ps
    From ``dec_op`` (the operation's time, ``ATK_JOP_TQ``) to ``dec_within_b``, 43 cells of which 36 are full
    adders. The decision stage computes ``offset = dec_tq - cmp_low`` and then ``offset <= cmp_span`` on 40-bit
    values in one cycle. The same shape repeats for every way (``within_next``) and for the aging compare
    (``age > limit``). In the large build the same compare for one way (``cmp_low`` to ``dec_within[15]``) is
    the worst path of the whole design. The subtraction has to move a stage earlier, where the two operations
    sit in the compare and load stages, so that the decision stage keeps only the compare with ``cmp_span``.

``atk_timebase``, -1 ps
    From the input ``cfg_tick`` to ``cmp_tick_lo_reg``, the 32-bit add of the candidate frame start and the
    tick. The path starts at 1040 ps, the input budget of the constraints, so the add itself has about 1.5 ns.
    All paths between registers, the timebase loop included (``now_lo`` plus tick with the carry registered
    into ``now_hi``), have 47 ps or more with an ideal clock. A register on ``cfg_tick`` inside the unit would
    take the input budget off the adder. The value is static in operation, so one cycle of delay costs nothing.

``atk_sequencer``, -3 ps
    From the input ``cfg_feed`` (``ATK_FT_START_SEQ``) through the reference select into the 32-bit subtraction
    that loads ``pm1_lo_reg``. The same remedy applies: register the start number of the feed entry inside the
    unit. The worst path between registers (``owner_line_reg`` to ``base_reg``, -47 ps with an ideal clock)
    meets under the estimate.

``atk_ingress_walker``, -182 ps (sub-block)
    From the input ``beat_keep`` to the output ``beat_ready``, a path straight through the block, which the
    constraints give only 520 ps. Inside ``atk_ingress_parser`` and ``atk_port_ingress`` both ends are internal,
    and both units meet (19 ps and 10 ps). No change is needed for it.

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
   * - ``atk_port_ingress``
     - ``u_parser.u_walker.cur_last_reg``
     - ``u_parser.u_walker.pl_keep``
     - -200
     - 47 cells, among them 19 full adders, from the last-beat flag into the payload keep
   * - ``atk_csr``
     - ``u_counters.feed_pulse_reg``
     - ``u_counters.g_counter[482].u_counter.count_reg``
     - -292
     - the carry chain of a 48-bit saturating counter, built as a ripple of OR and AND gates
   * - ``atk_delay_stats``
     - ``g_skew_fifo[9].fifo.count_reg``
     - ``g_skew_fifo[31].fifo.tail_reg``
     - -227
     - the pop arbitration over the 32 skew FIFOs, whose select nets drive 39 loads each without buffers
   * - ``atk_join_xbar``
     - ``priority_reg``
     - ``queue_mem``
     - -140
     - 41 cells, rank of each admitted source from the priority pointer into the write select

Design-review evidence
~~~~~~~~~~~~~~~~~~~~~~

- The timebase loop closes at the slow corner. Its paths between registers have 47 ps or more with an ideal
  clock, and the only path under the estimate's zero is the ``cfg_tick`` input described above.
- The statistics sums close. The worst estimated path of ``atk_delay_stats`` is the 32-bit low limb
  (``g_lane[0].lane.c_copy_reg`` to ``g_lane[0].lane.w_lo_reg``) at 9 ps. Its worst ideal-clock path (-519 ps)
  is the host read select that drives the address pins of 48 register-file macros unbuffered, which the router
  will buffer.

Large build
-----------

The whole large build was synthesized as one flat design in 18 minutes 10 seconds of wall time on two threads
(23 minutes of processor time, 9.6 GB at the peak), so it fits in the machine's time. An earlier run on four threads
took 20 minutes 50 seconds. Both runs needed ``SYNTH_MEM_MAX_BITS=20000`` because of the
crossbar array below. Its row is the last of the table above.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 3,242,619, of which 699,597 are registers
   * - macros
     - 2,432
   * - area
     - 1,219,702 um2
   * - slack, layout estimate
     - -179 ps
   * - slack, ideal clock
     - -1097 ps

- The worst estimated path is the window compare of a join bank (``u_core.g_bank[2].u_bank.cmp_low`` to
  ``dec_within[15]``, 38 full adders), the same shape as in the unit run.
- The next one, at -9 ps, runs from ``rst`` to the counter read data of the CSR. It is a reset fan-out that the
  router buffers.
- With an ideal clock the worst path runs from the feed table registers of the CSR
  (``u_core.u_csr.u_tables.g_feed[1].entry_reg``) to ``u_core.u_buffer.u_queue.pop_rsp_trunc``. Here it starts
  at a register rather than at an input with a 1040 ps budget, and the estimate no longer lists it, but the pop
  path of the packet buffer stays the longest logic of the chip.

Flop arrays over 4,096 bits
---------------------------

``atk_join_xbar`` keeps its bank queues in one flop array, ``queue_mem``, of 16,256 bits (8 banks, 16 entries,
127 bits). Synthesis refuses it at the 4,096-bit limit that the layout flow also applies, so ``make synth`` and
``make synth-unit UNIT=atk_join_xbar`` stop with an error until it is changed. The array takes up to eight
writes a cycle and cannot become a macro. Declaring one array a bank (2,032 bits each) keeps it in flops under
the limit, with the same logic. All other arrays over the limit sit in the RAM wrappers.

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
     - ``atk_out_lane.v:303``
     - ``exp_rots_reg`` at ``exp_stripe_reg*ROT_W``
     - Harmless. In the large build a cell has one stripe, and the stripe counter stands at 1 only while the
       expander is idle. ``exp_rot`` is used only under ``exp_push``, which needs ``exp_busy_reg``.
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
     - ``atk_sequencer.v:445``, ``485``, ``488``, ``870``, ``895``, ``896``, ``atk_seq_outcome.v:67``, ``161``
     - arrays of three lines (or 3 x 3, 3 x 4, 3 x 9) at a two-bit line number
     - Harmless. ``owner_line_reg``, ``win_line``, ``look_line``, ``emit_line`` and ``from_line`` are only ever
       given the values 0 to 2.
   * - ``atk_sequencer``
     - ``atk_sequencer.v:445`` to ``452``
     - ``pm2_rel_reg`` inside ``rebase``
     - Harmless. The calling block (``decide``) also reads ``pm2_rel_reg`` directly, so it wakes on every change.
   * - ``atk_join_bank``
     - ``atk_join_bank.v:137``
     - ``limit_reg`` inside ``domain_limit``
     - Real mismatch risk. No other line of the compare block reads ``limit_reg``. After a write to a domain
       window or to ``cfg_aging_guard`` the event-driven simulator keeps the old expiry decisions until another
       input of the block changes, while the netlist uses the new limit at once. Passing the limits to the
       function as an argument, or reading them in the block itself, removes the difference.

Limits of these results
-----------------------

- One corner (slow, RVT). Hold is not timed here.
- The layout estimate is fitted to the team's router. The open flow builds longer wires and deeper clock trees,
  so its slack after layout can be lower.
- No equivalence check of these netlists against the RTL was run.
