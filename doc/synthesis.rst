Synthesis
=========

The block is synthesized with the OpenROAD flow scripts and the ASAP7 platform for one clock
of 575 MHz (1,739 ps), from the bottom up. Each unit is synthesized flat in its own run, the
engine once for all 16 instances, the cluster with its engines as black boxes and ``kn_top``
with every unit as a black box, so that its run holds only the glue. One OpenSTA run then
reads all these netlists, links ``kn_top`` and times the whole block at the slow corner.
Synthesis reads the same source files as simulation with ``KN_SYNTH_MACROS`` defined, so every
array above 4,096 bits becomes tiles of the platform's fakeram macros behind the RAM wrappers.
Neither step runs in CI.

Running synthesis
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Every unit run that is out of date, the glue run of ``kn_top``, then the timing of the
       whole block with each unit reported apart
   * - ``make synth-sta``
     - The timing of the whole block again, from the netlists already built
   * - ``make synth-<unit>``
     - One unit alone, with its own constraints: ``fex``, ``dsp``, ``fsc``, ``flk``,
       ``cluster``, ``pbuf``, ``ord``, ``fmo``, ``tx``, ``csr``, ``err``, ``hif`` and ``age``
       (``rx``, ``eng`` and ``mtr`` have their own rules in their units' make files)
   * - ``make synth-netlist-<unit>``
     - Only the synthesis of one unit (also ``rx``, ``eng``, ``mtr`` and ``top`` for the glue)
   * - ``make synth-sta-<unit>``
     - The timing of one unit's netlist again (also ``rx``, ``eng`` and ``mtr``)
   * - ``make synth-stat-<unit>``
     - The generic gates of every module of ``kn_dsp``, ``kn_flk`` or ``kn_fsc`` before
       flattening, from Yosys without ABC, in ``build/stat_<unit>``

Run ``make -j3 synth`` to let three unit runs go side by side. Each run writes to
``build/syn_<unit>`` (``build/syn_top`` for the glue), or below the ``BUILD_DIR`` you give.
The flow's logs are in ``logs/asap7/<design>/base``, with the run time and peak memory on the
last line of ``1_2_yosys.log``, and the netlist is ``results/asap7/<design>/base/1_2_yosys.v``.
The timing run prints the figures listed below to ``build/syn_top/reports/asap7/kn_top/base/timing.log``
and writes the full worst paths to ``timing.rpt`` beside it.

The flow runs a design again only when a file in its list or a library is newer than its
netlist. Each unit config therefore lists only its own source folders in ``KN_UNIT_FILES``, so
that a change to one unit leaves the netlists of the others in place. A change to a config or
an SDC file is not seen, so remove ``build/syn_<unit>`` after one.

Each unit run is given the parameters that ``kn_top`` gives the unit. Today these are all the
modules' defaults (``PBUF_RD_LATENCY`` of 3 for ``kn_fex`` and ``kn_tx``, ``SOURCES`` of 9 for
``kn_err``), and ``kn_eng`` has no parameters, so one engine netlist serves all 16 instances.
A unit that ``kn_top`` gives another value must set it in ``VERILOG_TOP_PARAMS`` of its config.

Configuration
-------------

Every design config in ``syn/<unit>/config.mk`` sets the design name and its source folders and
includes ``syn/flow.mk``, which holds the settings common to all of them:

- the slang front end and the file list of ``kn_top`` with the macro wrappers;
- every fakeram macro's LEF and Liberty file, the worst and best corners, and the macro halo;
- a flop-array limit of 10,496 bits instead of the flow's 4,096, for the lock table's hash
  column (256 × 41 bits), which the architecture keeps in flops so that it can be searched
  every cycle. The read slots' line addresses of ``kn_flk`` (128 × 34 bits) also pass only
  because of this limit.

The configs of ``kn_rx``, ``kn_eng`` and ``kn_mtr`` list their files and macros themselves.
``syn/dsp/config.mk`` turns on the flow's hierarchical synthesis with a minimum kept size of
25,000 NAND2 equivalents, so that the largest modules of ``kn_dsp`` are mapped by ABC one at
a time, because ABC's speed script does not finish the flat netlist (about 150,000 gates) in
practical time. The kept modules stay as modules in the netlist.
``syn/flk/config.mk`` does the same for ``kn_flk`` with a minimum kept size of 1,000, which
keeps the write buffer, its eight patch word trees, the return pipeline and the other large
submodules, for the same reason.
``syn/cluster/config.mk`` makes ``kn_eng`` a black box and ``syn/top/config.mk`` every unit.

Each ``syn/<unit>/constraint.sdc`` creates ``core_clock`` on ``clk`` at 1,739 ps and declares
the asynchronous reset a false path. Every input port gets a maximum delay of 40% of the period
(695.6 ps) and every output port a maximum output delay of 60% (1,043.4 ps), both with a
minimum of 0. A unit must therefore deliver each output within 40% of the period, and the
unit that receives it has the other 60%, so the budgets of two connected ports add up to the
period and a unit timed or laid out alone also covers its share of every path between units.
The split gives the receiving side the larger share because most unit outputs leave a flop
after a few gates. A path that runs through a unit from an input port to an output port
combinationally has no share of its own under this split, so it fails its unit run by its own
delay (see Results). The SDC of ``kn_top`` gives the block's own ports 30% of the period each
and also excludes the synchronized reset net (``rst_n_sync``), which is not buffered before
placement either and reaches every unit. In the whole-block timing the unit budgets do not
apply, and a path between two units is timed from flop to flop.

Timing report
-------------

``syn/sta.tcl`` reads the slow-corner (SS) libraries of the standard cells and the macros and
the netlists. A module without a netlist is reported, the rest is timed, and the run then ends
with an error. Yosys writes the parameter
values of a black-box instance, which OpenSTA cannot read, so the make rule removes them from
the glue and cluster netlists first. The script prints:

- the number of cells, flip-flops and macros, and each macro type with its instances;
- the worst path into the data pins of the flip-flops, into the macro input pins and to the
  output ports;
- for ``make synth``, each unit's cells, flip-flops and macros and the worst paths into its own
  flip-flops and macro pins. A path between two units shows up here when it is the worst into
  the unit, and its startpoint then lies in the other unit;
- the total negative slack.

The figures are taken before placement. Clocks are ideal, wires have no load, and the
asynchronous reset is not timed, because its tree is not buffered before placement. Nets
with many loads are not buffered either, so a net that drives all tiles of a wide macro array
(for example a shared write address) shows a delay that placement's repair would remove.
No figure in this section comes from a placed design. Placed and routed figures are given under
Layout below.

Results
-------

The unit netlists below were built by ``make -j4 synth``, which ran from scratch in 15
minutes on 8 cores. Each is timed against its own SDC with the split port budgets by ``make
synth-sta-<unit>``. Slack is the worst setup slack at the slow corner against 1,739 ps. Run
time and peak memory are those of the flow's Yosys step, with up to four runs side by side.

.. list-table:: Unit runs
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Slack into flip-flops
     - Slack into macro pins
     - Slack to outputs
     - Run time, peak memory
   * - ``kn_rx``
     - 42,799
     - 8,991
     - 25 fakeregfile_32x46
     - +126.7 ps
     - +496.4 ps
     - −241.5 ps
     - 46 s, 0.8 GB
   * - ``kn_pbuf``
     - 38,936
     - 6,469
     - 31 fakeram7_2048x39, 32 fakeregfile_128x64
     - +167.7 ps
     - +316.4 ps
     - −136.0 ps
     - 1 min 5 s, 0.3 GB
   * - ``kn_dsp``
     - 238,041
     - 47,165
     - 4 fakeram7_256x256, 7 fakeram_256x128, 9 fakeram_256x64, 30 fakeregfile_128x64,
       25 fakeregfile_64x64
     - +120.2 ps
     - −55.2 ps
     - −246.4 ps
     - 9 min 50 s, 0.7 GB
   * - ``kn_fsc`` (see Synthesis of kn_fsc)
     - 413,712
     - 40,463
     - 30 fakeram7_2048x39, 56 fakeram_512x8, 36 fakeregfile_128x64
     - −298.1 ps
     - −325.3 ps
     - −543.1 ps
     - 6 min 44 s, 0.9 GB
   * - ``kn_flk`` (see Synthesis of kn_flk)
     - 316,363
     - 35,060
     - 19 fakeram7_64x28, 20 fakeregfile_128x64, 26 fakeregfile_32x46
     - +80.3 ps
     - +66.6 ps
     - −327.2 ps
     - 7 min 4 s, 0.9 GB
   * - ``kn_fex``
     - 182,103
     - 36,621
     - none
     - +497.4 ps
     - -
     - +248.7 ps
     - 3 min 5 s, 0.6 GB
   * - ``kn_eng``
     - 86,624
     - 10,721
     - 2 fakeram7_2048x39
     - +239.9 ps
     - +176.4 ps
     - +220.9 ps
     - 2 min 9 s, 0.3 GB
   * - ``kn_cluster`` with its 16 engines
     - 1,440,713
     - 182,505
     - 32 fakeram7_2048x39
     - +239.9 ps
     - +176.4 ps
     - +462.1 ps
     - 52 s, 0.3 GB (glue only)
   * - ``kn_mtr``
     - 25,788
     - 4,720
     - 64 fakeram7_2048x39, 4 fakeram_64x20
     - +427.0 ps
     - +1,283.0 ps
     - −183.2 ps
     - 48 s, 0.2 GB
   * - ``kn_ord``
     - 11,080
     - 1,991
     - 6 fakeram7_256x256
     - +670.7 ps
     - +679.3 ps
     - +394.7 ps
     - 15 s, 0.2 GB
   * - ``kn_fmo``
     - 91,960
     - 18,652
     - none
     - +460.8 ps
     - -
     - −243.6 ps
     - 1 min 0 s, 0.4 GB
   * - ``kn_tx``
     - 47,873
     - 8,993
     - none
     - +513.3 ps
     - -
     - −254.1 ps
     - 27 s, 0.2 GB
   * - ``kn_csr``
     - 15,953
     - 2,914
     - none
     - +604.3 ps
     - -
     - −71.5 ps
     - 22 s, 0.2 GB
   * - ``kn_err``
     - 36,978
     - 6,906
     - none
     - +830.4 ps
     - -
     - +215.1 ps
     - 27 s, 0.2 GB
   * - ``kn_hif``
     - 24,713
     - 4,970
     - 10 fakeregfile_64x64
     - +300.6 ps
     - +372.6 ps
     - −69.5 ps
     - 8 s, 0.2 GB
   * - ``kn_age``
     - 26,399
     - 4,795
     - 7 fakeregfile_64x64
     - +430.4 ps
     - +1,146.8 ps
     - +348.6 ps
     - 36 s, 0.2 GB
   * - ``kn_top`` glue
     - 21
     - 2
     - none
     -
     -
     -
     - 6 s, 0.2 GB

Ten units miss the clock at their ports, and most of them only there. A path from an input port
to an output port of the same unit gets no share of the period under the split budgets, so it
fails by its own delay. These paths are the valid-to-ready and valid-to-data dependencies of
the interfaces between units. ``make synth-sta-<unit>`` prints the worst of them as its line
for input to output ports:

.. list-table:: Paths from an input to an output port
   :header-rows: 1

   * - Unit
     - Path
     - Slack
   * - ``kn_rx``
     - ``pbuf_rx_alloc_valid`` to ``rx_pbuf_wr_next``
     - −241.5 ps
   * - ``kn_pbuf``
     - ``tx_pbuf_rd_valid`` to ``age_pbuf_scrub_ready``
     - −136.0 ps
   * - ``kn_dsp``
     - ``cfg_quarantine`` to ``dsp_cl_valid``
     - −246.4 ps
   * - ``kn_fsc``
     - ``dsp_fsc_valid`` to ``dsp_fsc_ready``
     - −124.3 ps
   * - ``kn_flk``
     - ``fsc_flk_wr_kind`` to ``fsc_flk_wr_ready``
     - −78.6 ps
   * - ``kn_mtr``
     - ``csr_mtr_valid`` to ``cl_mtr_ready``
     - −183.2 ps
   * - ``kn_fmo``
     - ``ord_fmo_punt_reason`` to ``fmo_tx_rd_valid``
     - −243.6 ps
   * - ``kn_tx``
     - ``pbuf_tx_rd_valid`` to ``tx_pbuf_rd_cell``
     - −254.1 ps
   * - ``kn_csr``
     - ``s_axil_awvalid`` to ``s_axil_arready``
     - −71.5 ps
   * - ``kn_hif``
     - ``init_done`` to ``s_host_tready``
     - −69.5 ps

The worst output paths of ``kn_fsc`` and ``kn_flk`` start at flops (``dsp_fsc_ready`` from the
tag stage's hash register, ``fsc_flk_wr_ready`` from the decide stage's context register). ``kn_dsp`` fails into macro pins from the ``cl_dsp_failed`` port to the chip enable of
``u_fields``. In the whole-block timing every one of these paths between units passes,
because there it is timed from flop to flop through both units.

Whole block
~~~~~~~~~~~

The figures below come from ``make synth-sta`` over the unit netlists of Results and the glue
of ``kn_top``. The timing run took about 5 minutes. In the block the unit budgets do not
apply, so every path between two units is timed from flop to flop, and the ports of ``kn_top``
have 30% of the period each.

.. list-table:: Whole block (``make synth-sta``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 2,953,417
   * - Flip-flops
     - 411,217
   * - Macros
     - 473: 157 fakeram7_2048x39, 10 fakeram7_256x256, 19 fakeram7_64x28, 7 fakeram_256x128,
       9 fakeram_256x64, 56 fakeram_512x8, 4 fakeram_64x20, 118 fakeregfile_128x64,
       51 fakeregfile_32x46, 42 fakeregfile_64x64
   * - Worst slack into flip-flops
     - −298.1 ps, inside ``u_fsc`` (tag stage command register to the line state's poison bits)
   * - Worst slack into macro pins
     - −325.3 ps, inside ``u_fsc`` (tag stage hash register to a data bank's address)
   * - Worst slack to output ports
     - +416.6 ps (``u_flk`` claim flag to ``m_axi_rready``)
   * - Total negative slack
     - −1,377,751 ps

Inside the whole block each unit's flip-flops see their real neighbours instead of the port
budgets. The table gives the worst path into each unit instance's flip-flops and macro
pins. Where it starts in another unit, that unit is named.

.. list-table:: Unit instances in the whole block (``make synth-sta``)
   :header-rows: 1

   * - Instance
     - Slack into flip-flops
     - Slack into macro pins
   * - ``u_rx``
     - +300.6 ps (from the ``s_mac_tkeep`` port)
     - +496.4 ps
   * - ``u_pbuf``
     - +167.7 ps
     - +316.4 ps
   * - ``u_fex``
     - +497.4 ps
     -
   * - ``u_dsp``
     - +321.1 ps
     - +456.0 ps
   * - ``u_fsc``
     - −298.1 ps
     - −325.3 ps
   * - ``u_flk``
     - +80.3 ps
     - +66.6 ps
   * - ``u_cluster``
     - +396.4 ps
     - +621.6 ps
   * - ``u_mtr``
     - +430.2 ps
     - +1,283.0 ps
   * - ``u_ord``
     - +985.7 ps (from ``u_dsp``)
     - +991.4 ps (from ``u_dsp``)
   * - ``u_fmo``
     - +672.1 ps
     -
   * - ``u_tx``
     - +351.0 ps (from ``u_hif``)
     -
   * - ``u_csr``
     - +780.2 ps
     -
   * - ``u_err``
     - +1,069.7 ps
     -
   * - ``u_hif``
     - +668.6 ps (from ``u_rx``)
     - +782.4 ps (from ``u_tx``)
   * - ``u_age``
     - +351.3 ps (from ``u_ord``)
     - +1,146.8 ps

``kn_hif`` drives ``tx_hif_tready`` from a flop, which keeps the punt stream's path into
``u_tx`` short, and the cache's scrub buffer keeps its tag decode off the scrub counters of
``u_age``.

Gates of kn_dsp by module
-------------------------

``make synth-stat-dsp`` reads the dispatcher's files as the flow does, runs Yosys's generic
``synth`` without ABC and without flattening up to its ``check`` step, and prints the cells of
each module without those of its submodules (the full statistics are in ``build/stat_dsp``).
The counts are generic gates and flip-flops before technology mapping, so they show where the
logic sits, not the mapped cells. Give ``RTL_DIR`` to count another tree. The counts do not
include the lock table's result stage or the auto-insert decision from the protocol and flags,
because ``make synth-stat-dsp`` has not been run on the current RTL.

.. list-table:: Generic cells of kn_dsp by module (``make synth-stat-dsp``)
   :header-rows: 1

   * - Module
     - Contents
     - Cells
   * - ``kn_dsp_lock``
     - Lock table, a 256-entry CAM
     - 63,355
   * - ``kn_dsp_pool``
     - Context pool, per-context flags, free counts
     - 28,504
   * - ``kn_pick``, two instances
     - Lowest and highest free context
     - 757, 502
   * - ``kn_dsp``
     - Array and queue glue, lock stage glue, cache commands
     - 9,791
   * - ``kn_dsp_handoff``
     - Handoff to the head waiter, ready list
     - 5,801
   * - ``kn_dsp_entry``
     - Entry from the parser
     - 1,434
   * - ``kn_fex_hash``
     - Partner key hash
     - 6,746
   * - ``kn_dsp_partner``
     - Partner commands, with its row array glue (565)
     - 6,311
   * - ``kn_dsp_dispatch``
     - Thread assignment with its arbiter (1,464), bank load
     - 6,816
   * - ``kn_dsp_insert``
     - Insert decision slots
     - 5,122
   * - ``kn_dsp_retire``
     - Retire bus, reorder records
     - 3,525
   * - ``kn_dsp_age``
     - Age checks
     - 1,990
   * - ``kn_fifo``, six instances
     - Command queue (666 × 4) 4,700, partner hold queue (895 × 64) 4,652, retire queue
       (768 × 128) 4,039, handoff queue (1,090 × 2) 3,290, partner key queue (384 × 64)
       2,097, reissue queue (111 × 8) 1,730
     - 20,508
   * - RAM wrappers
     - 75 macro instances, one cell each, and 4 gates
     - 79
   * - Total
     -
     - 161,241

The lock table's hash compare and the pool's per-context flags hold more than half of the
gates. Each flag vector of the pool is written at up to six context indices in one cycle, so
every flag bit has a chain of multiplexers behind it. Arrays of 4,096 bits or fewer are
counted as flip-flops.

Gates of kn_fsc
---------------

``make synth-stat-fsc`` runs Yosys's generic synthesis without ABC on ``kn_fsc`` with its
hierarchy kept and prints the gates of each module (``stat`` before flattening, counted
locally, without the submodules). ``kn_fsc_state`` does not write its 4,096-bit valid, dirty,
pin and poison vectors through dynamic bit and part selects, because Yosys builds each such
select as a barrel shifter over the whole vector.

Each set of ``kn_fsc_state`` selects its next state among three rows: the execute stage's
row and the scrubbed row, each built once for the cycle with every other write that meets the
same set, and its own row with the deferred install and answer writes applied through shared
set and way decodes. Reads go through binary mux trees of 511 nodes. The execute stage takes
its set's state from a register, which is loaded from the tree one cycle ahead with the tag
stage's set, or kept on the execute stage's own set while its command stays, in both cases
with that cycle's writes to the set, so the tree is not on the execute stage's paths. The
line state stays in flops, as the architecture specifies, so ``kn_fsc_state`` is the largest
module.

.. list-table:: Generic gates of kn_fsc by module (``make synth-stat-fsc``)
   :header-rows: 1

   * - Module
     - Job
     - Gates
   * - ``kn_fsc_state``
     - Valid, dirty, pin and poison flops of 4,096 lines and pseudo-LRU flops of 512 sets
     - 175,632 (20,007 of them flip-flops)
   * - ``kn_fsc_fq``
     - Fetch queue of 8 lines
     - 19,050
   * - ``kn_fsc_exec``
     - Execute stage
     - 12,639
   * - ``kn_fsc_poison``
     - Poison writes and the queue of sets that wait for them
     - 1,154
   * - ``kn_fsc_victim``
     - Victim choice
     - 124
   * - ``kn_fsc_answer``
     - Answer stage and fills
     - 10,044
   * - ``kn_fsc_insbuf``
     - Insert decisions
     - 4,276
   * - ``kn_fsc_tag``
     - Issue and tag stages
     - 4,765
   * - ``kn_fsc_wr`` and its two ``kn_fifo``
     - Miss queue, eviction pipe and write queue
     - 1,146, 4,294 and 3,083
   * - ``kn_fsc_ecc``, ``kn_fsc_log``, ``kn_fsc_events`` and four ``kn_fsc_rewrite``
     - ECC counts, error log and rewrite queues
     - 9, 1,483, 196 and 1,729, 1,450, 289 and 202
   * - ``kn_fsc``
     - Tag row walk, array ports and scrub
     - 3,889
   * - ``kn_ram_1r1w`` and three ``kn_ram_sp``
     - RAM wrappers around the macros
     - 1,758 and 581, 315 and 112
   * - ``kn_secded_dec``, ``kn_secded_enc``, ``kn_fsc_line_dec``
     - One SECDED word, each instance
     - 346, 161 and 120
   * - Whole unit
     -
     - 264,792

The table does not show the ``kn_fsc_sets`` groups or the banked arrays of the current RTL,
because ``make synth-stat-fsc`` has not been run on it.

Gates of kn_flk by module
-------------------------

``make synth-stat-flk`` runs the generic Yosys synthesis without ABC and keeps the hierarchy,
so it shows where the cells of ``kn_flk`` are before any technology mapping. Its cells are
Yosys's own gates and flip-flops, not ASAP7 cells, and a RAM macro counts as one cell. Rows of
submodules that several instances share give the sum of the instances. The counts do not
include the registered held slots, the write buffer's own serve choice or the split context
rows described under Synthesis of kn_flk, because ``make synth-stat-flk`` has not been run on
the current RTL.

.. list-table:: Generic cells of kn_flk (``make synth-stat-flk``)
   :header-rows: 1

   * - Module
     - Cells
     - Flip-flops
   * - ``kn_flk_wbuf`` (own logic)
     - 63,386
     - 14,472
   * - ``kn_flk_mux``, 8 patch word and 8 flag byte trees
     - 36,288
     - 0
   * - ``kn_flk_match``, 7 entry compares and the read slot compare
     - 39,168
     - 0
   * - ``kn_flk_count`` and ``kn_pick`` of the write buffer
     - 1,786
     - 0
   * - ``kn_flk_wbuf`` issue and response queues
     - 2,018
     - 808
   * - ``kn_flk_return``
     - 28,961
     - 7,668
   * - ``kn_flk_flags``
     - 15,812
     - 1,080
   * - ``kn_flk_claims``
     - 7,297
     - 220
   * - ``kn_fex_hash`` (poison write key)
     - 6,746
     - 320
   * - ``kn_flk`` (own logic)
     - 6,481
     - 900
   * - ``kn_flk_slots`` with its ``kn_pick``
     - 5,545
     - 1,458
   * - Fill queue (``kn_fifo``, rows in a RAM)
     - 3,153
     - 1,852
   * - ``kn_flk_age`` with its answer queue
     - 2,342
     - 1,241
   * - Entry, bucket and insert queues
     - 1,019
     - 511
   * - Whole unit, with 50 macros
     - 220,054
     - 30,530

The write buffer has 142,647 cells with its submodules, 15,280 of them flip-flops. Each read
slot has no mask of the entries it holds, and the patch is a multiplexer tree of 63 nodes per
bit. The cells are mostly the flops of the entries' lines, slot words and the read slots' lines with their write decodes,
and the 34-bit compares of the entries with the seven addresses that search the buffer and of
the read slots with the staged push. ``kn_flk`` has no SECDED decoder.

Synthesis of kn_fsc
-------------------

Flat, ``kn_fsc`` reaches ABC as one netlist of about 265,000 gates, which neither the speed
nor the area script finishes in practical time, so the unit is synthesized with its hierarchy
kept. ``kn_fsc_state`` keeps the flops and next-state logic of its sets in
64 ``kn_fsc_sets`` modules of 8 sets each (``FS_GROUP_SETS``), fed by the shared set decodes and
the execute, scrub, deferred install and poison rows, and keeps the read trees itself.
``syn/fsc/config.mk`` sets ``SYNTH_HIERARCHICAL`` and keeps every module above 1,000 estimated
gates, so that ABC maps the 64 groups, ``kn_fsc_state`` and the larger submodules one at a
time.

ABC buffers a net only inside the module that it maps, so a net that leaves a module for many
loads elsewhere is driven by one small gate. Three rules follow for ``kn_fsc``:

* Every row that ``kn_fsc_state`` sends to all groups reaches each group as a copy of its own,
  gated with the group's select, so that each copy drives the 8 sets of one group. ABC then
  builds the buffer tree of the shared row inside ``kn_fsc_state``. One shared net would leave
  a single gate driving all 512 sets.
* Each cache array is split into banks of one macro row (``kn_fsc_ram`` and
  ``kn_fsc_tag_ram``), and every bank has its own enables, address and data, gated with the
  bank's select. The RAM wrappers share the write enable and the address of an array among
  all its tiles, and ABC sizes the gate that drives a macro pin for a single load, so one
  gate would otherwise drive the write enables of all 40 stamp macros.
* Every module of the cache registers the table-initialization pulse from ``kn_csr`` itself,
  so that the flop in ``kn_csr`` drives a few loads per module instead of every group of the
  line state and every data bank across the kept hierarchy.

The slang front end elaborates every instance as its own module (for example
``kn_fsc_sets$kn_fsc.u_state.g_group[0].u_sets``), so Yosys cannot map a repeated module once
and copy it. The flow's log shows 224 modules mapped by ABC, among them the 64 groups, the
SECDED decoders and the RAM wrappers. A module of one set would have meant 512 ABC runs,
which is why the sets are grouped.

The macros of ``kn_fsc`` are 30 fakeram7_2048x39 (data), 56 fakeram_512x8 (40 stamp and 16
class) and 36 fakeregfile_128x64 (tags).

A SECDED decode of a data line or of a scrub read's tag word takes much of the period, so the
following rules keep both decoders off the paths into the line state, the stamp array's write
enables, ``age_fsc_scrub_ready`` and ``dsp_fsc_ready``. None of them changes the rate or the
latency of a command.

* An uncorrectable data line sets the line's poison bit one cycle after the answer stage
  decodes it, ahead of that cycle's writes. The execute stage's row register shows the mark
  in the meantime.
* A command in the execute stage whose set has its tag row checked by a scrub read is held for
  that cycle, whatever the check finds, so the hold is decided from registers.
* Scrub reads wait in a buffer of one entry, and ``age_fsc_scrub_ready`` is low while the
  buffer holds a read. The ready therefore comes from flops, which the whole block needs
  because the same decode would otherwise reach the scrub counters of ``kn_age``.
* A rewrite queue drops a row one cycle after the pipeline writes it, from the registered
  write, and does not issue the row in that cycle, so the write does not reach the queue's
  data capture.
* The fetch queue gives the execute stage's entry through a one-hot select of the hit or the
  install's own entry, without encoding the hit first.

The worst path into flip-flops (1,998 ps) starts at the tag stage's command register and runs
through the execute stage's stall and the deferred install write's claim of the arrays
(``pend_go``), whose net selects the write data of all 576 data bits, into the poison bits of
the line state. The worst path into macro pins starts at the tag stage's hash register and
runs through the scrub and rewrite port claims to a data bank's address. Deciding that claim
from registered state is the next step.

Synthesis of kn_flk
-------------------

``kn_flk`` is synthesized with its hierarchy kept, as ``syn/flk/config.mk`` sets. The write
buffer, its eight patch word trees (``kn_flk_mux``), its address compares (``kn_flk_match``),
the return pipeline, the flag unit and the other submodules above 1,000 estimated gates are
mapped by ABC one at a time (see Configuration).

Several parts of the RTL are written for timing:

- ``cfg_bucket_base``, ``cfg_entry_base``, ``cfg_bucket_log2`` and ``cfg_auto_insert`` are
  registered, because software changes them only while the block is drained;
- the compare stage of the return pipeline forms the two possible high parts of the
  bucket's entry addresses, so the decide stage forms a claim's entry address with a
  three-bit add. The second high part adds the bucket to a registered base plus one;
- the aging answer RAM's write address has a register of its own beside the return stage's
  age entry, so the address pins of its 12 tiles do not load the index look-up that starts
  the bucket compare;
- the write channel's kind selects among readiness terms that are complete without it, in
  ``kn_flk_ready``, which carries the ``keep_hierarchy`` attribute. ABC times every input as
  arriving with the clock, so in the flat unit it would put the select in front of the decide
  stage's late push. The unit takes transfers with its own copy of the select, so the port
  gates drive only the ports;
- the searches of the write buffer are one-hot merges, and its picks and the pick of the
  lowest free read slot are trees (``kn_pick``);
- every entry of the write buffer counts the outstanding reads of its line in 8 bits, and each
  slot of a returning bucket reads the one entry that holds its newest word through a
  multiplexer tree;
- the free count of the write buffer and the entry of the next push are formed a cycle ahead,
  and every push waits one cycle in a stage register, so no push decision reaches the entry
  compares or the data RAM's address in the cycle it is formed;
- the write buffer makes the serve choice for its data RAM itself, and the RAM's write enable
  and the push's claim on the RAM port come from flops of their own;
- the held slots of the decide stage are registered a cycle ahead from the entries' state of
  the next cycle, and only the push staged in the decide cycle is added behind the register;
- the context rows are two one-read one-write RAMs of 320 and 265 bits (10 fakeregfile_128x64
  each), each with its own read select, because one gate driving the read address of all 20
  tiles is too slow from the ``m_axi_rid`` port. The two selects are written differently so
  that synthesis keeps two nets.

``make synth-flk`` gives the figures of the ``kn_flk`` row under Results, with a total
negative slack of −462.6 ps. The worst path into flip-flops runs from the return stage's patch
address through the write buffer's patch compare and word tree to the match flags, and the
worst path into macro pins from the write buffer's free flag to the chip enable of its data
RAM. The worst output path starts at the decide stage's context register and passes the
per-context flags of the return stage to the line readiness that ``kn_flk_ready`` selects for
``fsc_flk_wr_ready``. ``m_axi_rready`` misses by 105.1 ps from the claim flags. Both fail only
under the 40% output budget and pass in the whole block.

Synthesis of kn_pbuf
--------------------

The cell array port (enables, address, row and link) of ``kn_pbuf_cells`` and the write port of
the walk link array in ``kn_pbuf_free`` are registered, so these pins are driven from flops
with no logic between. A gate that drives the address of every tile of an array (16 walk link
tiles, 31 cell array tiles) leaves no time for the write arbitration in front of it. The arrays
work one cycle behind the arbitration. The read row is decoded straight from the array output instead
of from a register, so a read answers 3 cycles after it is accepted, and one read or write is
accepted per cycle. A walk link lands one cycle after its cell is written, which is before a
walk can read it, and a link scrub is accepted from one cycle after ``pbuf_init_done``. The
stale check of a corrected walk link compares the write of the read's cycle, and a registered
write landing in it, one cycle later against the registered read row. The walk selects its
read address without the link's error check, because the walk loop (link array, decode, next
read address) is the unit's longest path, and its worst path into flip-flops runs from the
link array's read data to the registered read row.

The stale check keeps a copy of the link write, which is taken only in read cycles. Yosys
would otherwise merge it with the cell array's write enable flop, which takes the same input,
and the merged flop would drive all 32 tiles as well as ``walk_fix_row``.

Synthesis of kn_dsp
-------------------

The context pool picks the lowest and the highest free context with two trees of 8 levels
(``kn_pick``) and registers the picks, so a free bit is cleared from a registered index. The
picks read the free bits alone, and nothing is taken from the pool in the cycle after a take,
so no mask is needed. The release check of a partner command is registered as well. A partner
command that is ready to enter claims the waiter view's port before the lock stage accepts it,
so only the array's write enable waits for the lock stage's ready.

``kn_dsp_lock`` keeps its ready off the late table logic, as the lock stage section of the
dispatcher guide describes:

- a third stage registers every result, so the unit's ready for a result depends only on
  that register and its own queues, and the lock stage's ready for a new operation only on
  that ready and the stage valid bits;
- the update stage does not wait for a free entry, because the admission count of arrivals
  already guarantees one (the lock proof checks this), which keeps the table's allocation
  check out of the handshake;
- the search's match is corrected for the update of the same cycle as it is registered, so
  the update stage starts from a register instead of decoding the last freed and allocated
  entries;
- the free pick is formed from registers both with and without the entry being allocated,
  by two trees of 8 levels, and the allocation only selects between them.

The result stage adds one cycle to every lock operation, at the same rate of one per cycle.
The load of the waiter view's address is left to placement's repair.

ABC maps the parent of a kept module without its contents and takes each input of the module
for one load of 3.9 fF. The line array's write enable drives nine ``we_in`` pins of
fakeram_256x64 (5 fF each) inside its kept RAM module, and the fields array's write enable
seven. When ABC shares such an enable's gate with other logic, the gate is sized for the light
load and becomes slow on every path through it. Each of the two enables therefore reads a
register of its own that holds the same value as the state it copies: ``hand_due`` beside the
handoff's direct decision (only the line write reads ``hand_direct``, and the ready list, the
line read grants and the end of the decision read ``hand_due``), and ``entry_write_a`` beside
``entry_need_a``. The dispatcher checker asserts that each pair is equal in every cycle. For
the same reason the pool marks a partner command's context in its 256 partner flags a cycle
after the command enters, from registers (``pair_mark``, ``pair_mark_ctx``), and not from the
hold queue's head. The flag is read only at the head of the ready list, which the context
reaches through the lock stage later, and the checker asserts that it is never read there
while its mark is pending.

The units and paths that fail on the current RTL are given under Results.

Layout
------

``make pnr`` lays out the units of the layout list one after the other in the stock OpenROAD
flow with the ASAP7 platform, from synthesis through the final report, and then prints one row
per unit. ``make pnr-<unit>`` lays out and reports one unit, and ``make pnr-report`` prints the
rows again from the reports already built. The layout list is ``PNR_UNITS`` in ``mk/pnr.mk``.
None of these targets runs in CI. Each unit runs in ``build/pnr_<unit>`` with two threads
(``PNR_CORES``), and the flow's output goes to ``flow.log`` there. A layout takes far longer and
more memory than the synthesis of the same unit, so you should run one at a time and keep other
builds small meanwhile.

Each ``syn/<unit>/layout.mk`` includes the unit's synthesis config and adds only what the layout
changes. The layout reads the unit's synthesis SDC. ``syn/flow.mk`` hooks two scripts into the
flow, and the configs of ``kn_rx`` and ``kn_mtr``, which do not include it, set the same two
hooks:

- ``syn/pnr_constraints.tcl`` runs at the end of the floorplan;
- ``syn/pnr_signoff.tcl`` runs after the final report.

The flow writes the constraints again after each stage, so a change to a layout config, an SDC
or the first script is seen only after you remove ``build/pnr_<unit>``.

Floorplan
~~~~~~~~~

The core is sized from the cell and macro area at 30% utilization, and placement aims at a
density of 0.5. Every macro keeps the platform's halo of 10 µm, because a fakeram has all its
pins on one edge under a blockage of M1 to M4, and they need room to leave it. The halo is not
counted in the utilization, so the layout config of a unit with macros lowers the utilization
until the macros with their halos take no more than about half of the core:

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Area with halos
     - Utilization
   * - ``kn_ord``
     - 6 fakeram7_256x256
     - 33,200 µm²
     - 20%
   * - ``kn_hif``
     - 10 fakeregfile_64x64
     - 13,600 µm²
     - 18%
   * - ``kn_age``
     - 7 fakeregfile_64x64
     - 9,500 µm²
     - 22%
   * - ``kn_mtr``
     - 64 fakeram7_2048x39, 4 fakeram_64x20
     - 485,000 µm²
     - 22%
   * - ``kn_pbuf``
     - 31 fakeram7_2048x39, 32 fakeregfile_128x64
     - 282,000 µm²
     - 22%
   * - ``kn_rx``
     - 25 fakeregfile_32x46
     - 23,900 µm²
     - 12%

Constraints after the floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synthesis constraints declare the asynchronous reset a false path, because the reset net
drives every flop unbuffered until placement repairs its fanout. ``syn/pnr_constraints.tcl``
removes that exception at the end of the floorplan, after the floorplan's own timing repair.
Placement then buffers the reset net like any other, and clock tree synthesis, routing and the
final report repair and check the recovery and removal of every flop with an asynchronous
reset. The constraints that the floorplan writes (``2_1_floorplan.sdc``) and all later ones
carry no exception.

The same script gives every input and output port its delays again, a maximum of 40% of the
period for inputs and 60% for outputs and a minimum of 0 as in the unit's SDC, but relative to
the clock at the clock pin of one flop of the unit (``-reference_pin``) instead of the ideal
clock edge. A unit's neighbours launch and capture through clock trees like its own, so their
data leaves at about the same insertion delay. Relative to the ideal edge, every input would
instead need a hold fix as long as the whole insertion delay, which at the clock pins of the
macros is several hundred picoseconds, and the hold repair after clock tree synthesis would
stop at the flow's buffer limit. Before clock tree synthesis the clock is ideal, so the delays
there are the same as in synthesis.

Sign-off figures
~~~~~~~~~~~~~~~~

``syn/pnr_signoff.tcl`` reads the routed design with the parasitics of the final report and
writes ``reports/asap7/kn_<unit>/base/6_kn_signoff.rpt``:

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``nets N unrouted U``
     - Signal nets with two or more pins, and those of them without any wire
   * - ``cells N``
     - Instances in the final design, fillers and tap cells included
   * - ``die W H utilization U``
     - Die width and height in µm, and the share of the core in % that cells and macros take
       without the fillers
   * - ``corner C setup S hold H``
     - Worst setup and hold slack in ps at corner ``WC`` or ``BC``, recovery and removal
       checks included
   * - ``reset C recovery S``, ``reset C removal S``
     - Worst maximum and minimum delay path from ``rst_n`` at each corner, or ``none`` if the
       reset is not timed

``syn/pnr_report.py`` reads that report, the router's log and DRC report
(``5_2_route.log``, ``5_route_drc.rpt``) and the run time and peak memory of every stage log,
and prints one row per unit. A unit passes when no net is unrouted, the router reports no
violation, the worst setup and hold slack at both corners is 0 or more, and a reset path is
timed at both corners. A missing stage log or report, a stage still marked as running, a line
of the sign-off report that the script does not recognize, a router count that disagrees with
the DRC report, or a missing corner fails the unit, and the script exits with an error after
the last row.

Layout list
~~~~~~~~~~~

A unit of at most 40,000 cells is laid out whole. A larger unit is laid out at reduced sizes,
through its top-level parameters, or as its submodules. Only ``kn_rx`` (``DESC_DEPTH``,
``DROP_DEPTH``), ``kn_fmo`` (``HDR_DEPTH``), ``kn_ord`` (``SEQ_W``), ``kn_err`` (``QUEUE_DEPTH``)
and ``kn_hif`` (``PUNT_BEATS``, ``INJECT_BEATS``) have size parameters at their top level. Every
other unit takes its sizes from the shared localparam include files, so it can only be split.
The cell counts are those of the unit runs under Results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout
     - Reason
   * - ``kn_ord``
     - Whole
     - Under 40,000 cells
   * - ``kn_csr``
     - Whole
     - Under 40,000 cells
   * - ``kn_hif``
     - Whole
     - Under 40,000 cells
   * - ``kn_mtr``
     - Whole
     - Under 40,000 cells
   * - ``kn_age``
     - Whole
     - Under 40,000 cells
   * - ``kn_err``
     - Whole
     - Under 40,000 cells
   * - ``kn_pbuf``
     - Whole
     - Under 40,000 cells
   * - ``kn_rx``
     - ``DESC_DEPTH`` and ``DROP_DEPTH`` of 4 instead of 8
     - Its only size parameters. The 512-bit datapath keeps its width, so the count at this
       size must be read from its layout
   * - ``kn_tx``
     - Not in the list
     - No size parameter. Proposed split: ``kn_tx_stream`` alone and the rest of ``kn_tx``
   * - ``kn_eng``
     - Not in the list
     - No size parameter. Proposed split: ``kn_eng_threads``, ``kn_eng_memory``,
       ``kn_eng_alu``, ``kn_eng_mul`` and ``kn_eng_decode``
   * - ``kn_cluster``
     - Not in the list
     - Sixteen instances of ``kn_eng`` and their arbiters, so it follows the engine's split
   * - ``kn_fmo``
     - Not in the list
     - ``HDR_DEPTH`` (4) sizes only its three header queues in flops. Proposed: a run at
       ``HDR_DEPTH`` of 1 to measure its count, and otherwise a split into ``kn_fmo_edit`` and
       the rest of ``kn_fmo``
   * - ``kn_fex``
     - Not in the list
     - No size parameter. Proposed split: ``kn_fex_loop``, ``kn_fex_post`` and the queues of
       ``kn_fex``
   * - ``kn_dsp``
     - Not in the list
     - No size parameter. Proposed split: ``kn_dsp_lock``, ``kn_dsp_pool``,
       ``kn_dsp_dispatch``, ``kn_dsp_retire``, ``kn_dsp_insert``, ``kn_dsp_partner`` and
       ``kn_dsp_age``
   * - ``kn_flk``
     - Not in the list
     - No size parameter. Proposed split: ``kn_flk_wbuf``, ``kn_flk_slots``,
       ``kn_flk_return``, ``kn_flk_claims``, ``kn_flk_flags``, ``kn_flk_age`` and the hash
   * - ``kn_fsc``
     - Not in the list
     - No size parameter. Proposed split: ``kn_fsc_tag``, ``kn_fsc_state``, ``kn_fsc_fq``,
       ``kn_fsc_wr``, ``kn_fsc_answer`` and the line coders

``kn_ord`` has ``SEQ_W`` (9), but at 11,080 cells it needs no reduction. The sizes of the
submodules in the proposed splits have not been measured, and no config or SDC exists for them.

Layout results
~~~~~~~~~~~~~~

No unit passes the flow, so ``make pnr`` has no passing row. ``kn_csr`` is the only unit that
has been routed. It was laid out with ``make pnr-csr PNR_CORES=3`` beside other builds.

.. list-table:: ``kn_csr`` (``make pnr-csr``)
   :header-rows: 1

   * - Stage
     - Result
   * - Floorplan
     - 91 µm square die, 35% utilization with tap cells
   * - Clock tree synthesis
     - 655 hold buffers
   * - Detailed routing
     - Every net routed (22,068) and no violation after five iterations (4,497, 318, 127, 14,
       0)
   * - Final report
     - Worst setup slack −154.7 ps at WC and −77.3 ps at BC, on three paths, worst hold slack
       +5.4 ps at WC and +0.6 ps at BC. The reset is timed at both corners (recovery +260.9 ps
       and +669.2 ps, removal +71.2 ps and +29.1 ps)

``make pnr-csr`` prints this row and fails the unit on its setup slack:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Die
     - Utilization
     - Nets
     - Unrouted
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Run time
     - Peak memory
   * - ``kn_csr``
     - 58,942
     - 91 × 91 µm
     - 35%
     - 22,068
     - 0
     - 0
     - −154.7 ps
     - +5.4 ps
     - −77.3 ps
     - +0.6 ps
     - 38 min
     - 7.3 GB

The cell count includes fillers and tap cells. The three failing paths run from ``rst_n`` to
the AXI4-Lite ready outputs (``s_axil_arready`` among them), which the unit holds low while its
logic is in reset. Such a path from an input to an output port has no share of the period
under the split budgets (see Configuration), so it fails by its own delay of 154.7 ps after
routing.

``kn_ord`` with a macro halo of 2 µm passes clock tree synthesis (worst setup +48.1 ps over
both corners) and fails in global routing with congestion near the die's left edge (total
overflow 595, ``make pnr-ord``, the better of two attempts). It has not been laid out with the
platform's halo of 10 µm that the settings keep. ``kn_err``, ``kn_hif``, ``kn_age``,
``kn_mtr``, ``kn_pbuf`` and ``kn_rx`` have not been laid out on the current design.

Netlist checks
--------------

``make gate`` runs three checks on the synthesized netlists, outside CI. Each netlist comes from
``make synth-netlist-<unit>`` in ``build/syn_<unit>``, which is run first when it is missing or
out of date.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make gate-xreset``
     - Starts the netlists of ``kn_ord``, ``kn_tx``, ``kn_csr``, ``kn_err``, ``kn_hif`` and
       ``kn_age`` from X in Icarus Verilog and fails if a control output is X during or after
       reset
   * - ``make gate-ord-smoke``
     - The back-end smoke test of ``make test-ord-smoke`` with the netlist of ``kn_ord`` in
       place of its RTL, in Verilator
   * - ``make gate-sys``
     - Cases of the system test on ``kn_top`` with the netlists of ``kn_ord``, ``kn_tx``,
       ``kn_csr``, ``kn_err``, ``kn_hif`` and ``kn_age`` in place of their RTL, in Verilator
   * - ``make gate``
     - All three

Reset from X
~~~~~~~~~~~~

``dv/gate/kn_gate_xreset.py`` reads the port list of the unit's netlist, writes a testbench into
``build/gate/xreset_<unit>``, compiles it with the netlist, the platform's standard-cell models
(``asap7sc7p5t_*_RVT_TT``) and the project's fakeram models, and runs it. Every flop starts at X,
because the platform's flop models have no initial value, and so does every fakeram row. The
testbench runs the clock at 1,739 ps, holds every other input at 0 and ``rst_n`` low for 8
cycles, releases the reset and runs 2,000 more cycles. At every falling clock edge from the
second reset cycle on it checks every control output, and the check fails on any X bit, on a
compile error or on a run that does not finish.

A control output is one whose name ends in ``valid``, ``ready``, ``irq``, ``idle``, ``busy``,
``done``, ``release``, ``_we``, ``_re``, ``_pop``, ``_clear``, ``_set``, ``_start``,
``_enable`` or ``quarantine``, or the counter event strobes ``cnt_event``. Data outputs are not
checked. The script prints the control outputs it found for each unit, and a unit without any
fails.

Netlist in a unit test
~~~~~~~~~~~~~~~~~~~~~~

``make gate-ord-smoke`` builds the back-end smoke testbench (``kn_rx``, ``kn_pbuf``, ``kn_fmo``
and ``kn_tx`` as RTL) with the synthesized ``kn_ord`` and runs it unchanged, with every check
against the edit model. The checker bound into ``kn_ord`` reads internal signals of the RTL, so
it is left out. The other bound checkers stay in.

Verilator evaluates the platform's table-based flop models in the same step as the logic they
drive, so a flop fed directly from another flop would take the new value instead of the old
one. Icarus Verilog runs the same netlists in step with the RTL. The Verilator build therefore takes the combinational cells from the
platform's models, the ``DFFHQN`` flops from the flow's own Verilator models (``dff.v`` of the
platform folder) and the two other flop types that synthesis uses, ``DFFASRHQNx1`` and
``DFFHQx4``, from ``dv/gate/cells``, which update with nonblocking assignments. A netlist with any
other sequential cell fails to build.

Netlists in the top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-sys`` builds the system testbench of ``make test-sys`` on ``kn_top`` with the
netlists of the units in ``GATE_SYS_UNITS`` in place of their RTL, and runs each case of
``GATE_SYS_CASES`` in its own process. The cases run unchanged, with every check of the system
test: each output against the reference model, the counters and the error log, the commit
trace against the ISS and the checkers bound into the units that stay RTL. The target fails if
any case fails.

Before the build, Yosys reads each netlist with the cell models described above, flattens it
into one module and writes it to ``build/gate/sys/kn_<unit>_flat.v``. The RAM macros stay as
instances of the project's fakeram models. Yosys cannot read the UDP tables and conditional
timing paths of the platform's models, which no combinational cell uses, so the build reads
copies of the models without them. The flattening is needed because Verilator's inlining time
grows much faster than the number of cell instances. Run by hand with ``--stats`` on the
netlists alone, its inlining takes 26 s for the 24,713 cells of ``kn_hif`` and 4.4 minutes for
the 47,873 cells of ``kn_tx``, and a build of ``kn_top`` with the six netlists as cell
instances does not leave that step in 20 minutes.

These parts of the system testbench stay as they are in ``make test-sys``, or are left out:

* ``kn_cluster``, ``kn_dsp``, ``kn_fsc`` and ``kn_flk`` stay RTL. The commit-trace probe is
  bound into ``kn_cluster``, and each of the other three has more cells than the six netlists
  together.
* The checkers bound into the replaced units read their internal signals, so they are left
  out.
* The occupancy probe reads internal signals of ``kn_rx``, ``kn_dsp``, ``kn_fsc``, ``kn_flk``
  and ``kn_ord``, so it is left out as well. It only feeds the reports of the target cases.
* The netlists have no parameters. ``kn_top`` passes ``kn_tx`` and ``kn_err`` their default
  values of ``PBUF_RD_LATENCY`` and ``SOURCES``, with which the units are synthesized, so
  ``dv/gate/kn_gate_sys.vlt`` waives these two overrides and no other.

The cases are those of the system test plan with the same names. Together they carry traffic
from the MAC receive stream to the MAC transmit stream under all three applications, punt and
inject frames through ``kn_hif``, log errors in ``kn_err``, age and scrub through ``kn_age``,
and load, initialize and read the block through the registers of ``kn_csr``.

.. list-table:: Cases of ``make gate-sys``
   :header-rows: 1

   * - Cases
     - Netlists they exercise most
   * - ``fwd_clean``, ``fwd_backpressure``, ``malformed``, ``srtcm_clean``, ``srtcm_aware``,
       ``fw_tcp``
     - ``kn_ord`` and ``kn_tx`` (reorder, frame output under MAC backpressure, punts)
   * - ``fw_lookup_error``, ``watchdog_fwd``
     - ``kn_err`` (DRAM errors and watchdog kills in the log, interrupt, quarantine)
   * - ``reset_mid_traffic``, ``host_reset_ports``
     - Every netlist, through a reset in mid-traffic and an access in the first cycle after it
   * - ``fw_inject``, ``host_punt_full``, ``host_backpressure_full_rate``,
       ``host_inject_interleaved``, ``host_inject_to_mac``, ``host_inject_malformed``
     - ``kn_hif`` (punt admission and drops, inject queue) and ``kn_tx``
   * - ``host_table_init``
     - ``kn_csr`` (table initialization through the registers)
   * - ``age_expire``, ``age_tcp_states``, ``age_race``, ``scrub_arrays``
     - ``kn_age`` (idle flows expired by TCP state, an expiry that meets traffic, and the
       rewrite of corrected ECC errors in the RAMs of the other units)

``GATE_SYS_FILES_<unit>`` also names the RTL files of ``kn_rx``, ``kn_pbuf``, ``kn_mtr``,
``kn_fmo`` and ``kn_fex``, so you can add these units on the command line, for example
``make gate-sys GATE_SYS_UNITS="ord tx csr err hif age mtr"``.

Results
~~~~~~~

The netlists are synthesized from the RTL by ``make gate``.

.. list-table::
   :header-rows: 1

   * - Check (make target)
     - Netlist
     - Result
   * - ``gate-xreset``
     - ``kn_ord``, 11,080 cells
     - Pass, 3 control outputs
   * - ``gate-xreset``
     - ``kn_tx``, 47,873 cells
     - Pass, 10 control outputs
   * - ``gate-xreset``
     - ``kn_csr``, 15,953 cells
     - Pass, 20 control outputs
   * - ``gate-xreset``
     - ``kn_err``, 36,978 cells
     - Pass, 3 control outputs
   * - ``gate-xreset``
     - ``kn_hif``, 24,713 cells
     - Pass, 6 control outputs
   * - ``gate-xreset``
     - ``kn_age``, 26,399 cells
     - Pass, 8 control outputs
   * - ``gate-ord-smoke``
     - ``kn_ord``, 11,080 cells
     - 53,505 checks passed, 0 failed, in 2.3 s of run time
   * - ``gate-sys``
     - ``kn_ord``, ``kn_tx``, ``kn_csr``, ``kn_err``, ``kn_hif`` and ``kn_age``, 162,996 cells
     - All 21 cases passed, 0 failed

The ``gate-sys`` row comes from two runs of the target on the same build, one with the 17
cases up to ``host_reset_ports`` (10 minutes 34 seconds) and one with the four aging and scrub
cases (7 minutes 50 seconds). The build took 70 minutes on the loaded machine, about 25 of them in Verilator and most of the rest in compiling its 105 MB of
C++. A build with ``kn_rx``, ``kn_pbuf`` and ``kn_mtr`` added to ``GATE_SYS_UNITS`` was killed
with signal 9 during Verilator's conversion, on the shared machine with about 10 GB of memory
free, and has not been repeated. No case has been run with ``kn_fmo`` or ``kn_fex`` as a
netlist.
