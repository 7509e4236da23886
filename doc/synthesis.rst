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
   * - ``make synth-stat-fsc``
     - The generic gates of every ``kn_fsc`` submodule, from Yosys without ABC and before
       flattening, in ``build/stat_fsc``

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
  every cycle. The fill queue of ``kn_flk`` (8 × 610 bits) and its read slots' line addresses
  (128 × 34 bits) also pass only because of this limit.

The configs of ``kn_rx``, ``kn_eng`` and ``kn_mtr`` list their files and macros themselves.
``syn/cluster/config.mk`` makes ``kn_eng`` a black box and ``syn/top/config.mk`` every unit.

Each ``syn/<unit>/constraint.sdc`` creates ``core_clock`` on ``clk`` at 1,739 ps, gives every
input and output port a maximum delay of 30% of the period and a minimum delay of 0, and
declares the asynchronous reset a false path. The SDC of ``kn_top`` also excludes the
synchronized reset net (``rst_n_sync``), which is not buffered before placement either and
reaches every unit. In the whole-block timing these budgets apply
only to the ports of ``kn_top``, and a path between two units is timed from flop to flop.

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
``make pnr`` is not a target of the project, and no figure here comes from a placed design.

Results
-------

``make synth`` has not finished on this machine, because the run of ``kn_fsc`` did not finish
in the time available, and that of ``kn_flk`` only late (see below). The unit runs below were made with ``make synth-netlist-<unit>`` (the step of ``make synth``
that builds one netlist) and timed with ``make synth-sta-<unit>``, each against its own SDC, on
the design at commit 511affc, whose RTL differs from main's (commit f162428) only in
``kn_pbuf``. Slack is the worst setup slack at the slow corner against
1,739 ps. Run time and peak memory are those of the flow's Yosys step on the shared machine,
whose load average was between 8 and 35 during these runs.

.. list-table:: Unit runs
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Slack into flip-flops
     - Slack into macro pins
     - Run time, peak memory
   * - ``kn_rx``
     - 43,017
     - 8,988
     - 25 fakeregfile_32x46
     - +290.8 ps
     - +585.6 ps
     - 3 min 49 s, 0.8 GB
   * - ``kn_pbuf``
     - 38,936
     - 6,469
     - 31 fakeram7_2048x39, 32 fakeregfile_128x64
     - +167.7 ps
     - +316.4 ps
     - 3 min 31 s, 0.3 GB
   * - ``kn_dsp`` (area script)
     - 246,390
     - 43,764
     - 4 fakeram7_256x256, 7 fakeram_256x128, 9 fakeram_256x64, 18 fakeregfile_128x64,
       37 fakeregfile_64x64
     - −1,655.4 ps
     - −52.7 ps
     - 21 min 42 s, 2.7 GB
   * - ``kn_fex``
     - 179,159
     - 36,286
     - none
     - +555.6 ps
     -
     - 11 min 57 s, 0.6 GB
   * - ``kn_eng``
     - 86,220
     - 10,720
     - 2 fakeram7_2048x39
     - +288.6 ps
     - +522.5 ps
     - 15 min 7 s, 0.3 GB
   * - ``kn_cluster`` with its 16 engines
     - 1,433,988
     - 182,488
     - 32 fakeram7_2048x39
     - +288.6 ps
     - +348.6 ps
     - 1 min 55 s, 0.2 GB (glue only)
   * - ``kn_mtr``
     - 24,222
     - 4,443
     - 64 fakeram7_2048x39, 4 fakeram_64x20
     - +287.0 ps
     - +1,321.7 ps
     - 2 min 4 s, 0.2 GB
   * - ``kn_ord``
     - 11,080
     - 1,991
     - 6 fakeram7_256x256
     - +844.6 ps
     - +853.2 ps
     - 51 s, 0.2 GB
   * - ``kn_fmo``
     - 91,960
     - 18,652
     - none
     - +634.7 ps
     -
     - 9 min 14 s, 0.4 GB
   * - ``kn_tx``
     - 47,873
     - 8,993
     - none
     - +687.2 ps
     -
     - 1 min 27 s, 0.2 GB
   * - ``kn_csr``
     - 16,034
     - 2,913
     - none
     - +807.2 ps
     -
     - 1 min 30 s, 0.2 GB
   * - ``kn_err``
     - 36,978
     - 6,906
     - none
     - +1,004.3 ps
     -
     - 1 min 10 s, 0.2 GB
   * - ``kn_hif``
     - 22,116
     - 4,372
     - 10 fakeregfile_64x64
     - +540.9 ps
     - +619.1 ps
     - 42 s, 0.2 GB
   * - ``kn_age``
     - 26,399
     - 4,795
     - 7 fakeregfile_64x64
     - +604.3 ps
     - +1,146.8 ps
     - 1 min 46 s, 0.2 GB
   * - ``kn_top`` glue
     - 21
     - 2
     - none
     -
     -
     - 5 s, 0.2 GB

``kn_flk`` and ``kn_fsc`` have no netlist of this design yet, and ``kn_dsp`` none from the speed
script. Their flat runs with the speed script of ABC were still in technology mapping after
54 minutes of CPU time for ``kn_dsp`` (147,000 gates into ABC), more than 76 minutes for
``kn_flk`` (279,000 gates) and 13 minutes for ``kn_fsc``, whose Yosys steps before ABC alone
had taken 49 minutes on the loaded machine. The ``kn_dsp`` and ``kn_fsc`` runs were stopped to
free the machine for the other units. ``kn_fsc`` is the largest of the three, with about 483,000 gates into ABC in an
earlier run. A ``kn_dsp`` run with the area script of ABC (``make synth-netlist-dsp
ABC_AREA=1``) finished in 21 minutes and is timed in the table above and below. Its figures
overstate the delays that the speed script would give.
``kn_fsc`` has since been synthesized alone with its hierarchy kept, as described in
Synthesis of kn_fsc below, and is not yet part of the whole block's timing.

``make synth-sta`` on these netlists linked ``kn_top`` with every unit except ``kn_flk`` and
``kn_fsc`` and timed it against ``syn/top/constraint.sdc``, in about 8 minutes with about 9 GB of memory. The
timing of the whole block remains incomplete while two units have no netlist, and
``make synth-sta`` ends with an error until they do.

.. list-table:: Whole block without kn_flk and kn_fsc (``make synth-sta``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 2,218,160
   * - Flip-flops
     - 331,062
   * - Macros
     - 286: 127 fakeram7_2048x39, 10 fakeram7_256x256, 7 fakeram_256x128, 9 fakeram_256x64,
       4 fakeram_64x20, 50 fakeregfile_128x64, 25 fakeregfile_32x46, 54 fakeregfile_64x64
   * - Worst slack into flip-flops
     - −1,655.4 ps, inside ``u_dsp`` (context pool)
   * - Worst slack into macro pins
     - −52.7 ps, inside ``u_dsp`` (waiter view address)
   * - Worst slack to output ports
     - +650.2 ps (``s_axil_awvalid`` to ``s_axil_arready``)
   * - Total negative slack
     - −800,177.2 ps, all of it at endpoints in ``u_dsp``

The ``kn_flk`` run finished later, after 3 hours and 3 minutes with a peak of 5.1 GB, on the
RTL of commit f162428. It has 270,814 cells, 34,413 flip-flops and 50 macros. ``make
synth-sta`` with it (8.5 minutes, 10.3 GB) gives the whole block without ``kn_fsc``.

.. list-table:: Whole block without kn_fsc (``make synth-sta``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 2,488,973
   * - Flip-flops
     - 365,475
   * - Macros
     - 336
   * - Worst slack into flip-flops
     - −1,655.4 ps, inside ``u_dsp`` (context pool); −683.9 ps inside ``u_flk``
   * - Worst slack into macro pins
     - −976.9 ps, inside ``u_flk`` (write buffer RAM address)
   * - Worst slack to output ports
     - +105.8 ps (``u_flk`` write buffer to ``m_axi_rready``)
   * - Total negative slack
     - −7,866,455.5 ps

Both ``kn_flk`` paths start at the bucket index of a returning read and run through the
bucket address add and the compare with the write buffer's entries, about 40 gates. Alone,
with its configuration inputs constrained as ports, the unit shows −1,092.4 ps into
flip-flops and −1,385.5 ps into macro pins from ``cfg_bucket_base``. ``kn_tx`` has the
smallest positive slack in the block, +71.4 ps.

Inside the whole block each unit's flip-flops see their real neighbours instead of the 30%
port budgets. The table gives the worst path into each unit instance's flip-flops and macro
pins. Where it starts in another unit, that unit is named.

.. list-table:: Unit instances in the whole block (``make synth-sta``)
   :header-rows: 1

   * - Instance
     - Slack into flip-flops
     - Slack into macro pins
   * - ``u_rx``
     - +290.8 ps (from the ``s_mac_tkeep`` port)
     - +585.6 ps
   * - ``u_pbuf``
     - +167.7 ps
     - +316.4 ps
   * - ``u_fex``
     - +555.6 ps
     -
   * - ``u_dsp`` (area script)
     - −1,655.4 ps
     - −52.7 ps
   * - ``u_cluster``
     - +288.6 ps
     - +647.6 ps
   * - ``u_mtr``
     - +287.0 ps
     - +1,321.7 ps
   * - ``u_ord``
     - +985.7 ps (from ``u_dsp``)
     - +991.4 ps (from ``u_dsp``)
   * - ``u_fmo``
     - +672.1 ps
     -
   * - ``u_tx``
     - +175.2 ps (through ``u_hif`` and back)
     -
   * - ``u_csr``
     - +817.7 ps
     -
   * - ``u_err``
     - +1,069.7 ps
     -
   * - ``u_hif``
     - +750.1 ps (from ``u_tx``)
     - +828.3 ps (from ``u_tx``)
   * - ``u_age``
     - +351.3 ps (from ``u_ord``)
     - +1,146.8 ps

Gates of kn_fsc
---------------

``make synth-stat-fsc`` runs Yosys's generic synthesis without ABC on ``kn_fsc`` with its
hierarchy kept and prints the gates of each module (``stat`` before flattening, counted
locally, without the submodules). On the earlier design a run of the same steps was stopped
after 26 minutes before its fine step had finished. Its coarse step showed where the gates
went: ``kn_fsc_state`` wrote its 4,096-bit valid, dirty, pin and poison vectors through
dynamic bit and part selects, which Yosys builds as 22 shifters and 2 indexed reads of the
whole vector, each expanding to a barrel shifter over 4,096 bits.

Each set of ``kn_fsc_state`` now selects its next state among three rows: the execute stage's
row and the scrubbed row, each built once for the cycle with every other write that meets the
same set, and its own row with the deferred install and answer writes applied through shared
set and way decodes. Reads go through binary mux trees of 511 nodes. The execute stage takes
its set's state from a register, which is loaded from the tree one cycle ahead with the tag
stage's set, or kept on the execute stage's own set while its command stays, in both cases
with that cycle's writes to the set, so the tree is not on the execute stage's paths. The
line state stays in flops, as the architecture specifies, so ``kn_fsc_state`` is still the
largest module.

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

This table was measured on commit 53e88e7, before the flops and next-state logic of the sets
moved into ``kn_fsc_sets``, and ``make synth-stat-fsc`` has not been run again since.

Synthesis of kn_fsc
-------------------

Flat, ``kn_fsc`` went into ABC as one netlist of about 265,000 gates. The speed script had not
finished after 59 CPU minutes, nor the area script after 22, so the unit is now synthesized
with its hierarchy kept. ``kn_fsc_state`` keeps the flops and next-state logic of its sets in
64 ``kn_fsc_sets`` modules of 8 sets each (``FS_GROUP_SETS``), fed by the shared set decodes and
the execute and scrub rows, and keeps the read trees itself. ``syn/fsc/config.mk`` sets
``SYNTH_HIERARCHICAL`` and keeps every module above 1,000 estimated gates, so that ABC maps the
64 groups, ``kn_fsc_state`` and the larger submodules one at a time.

The slang front end elaborates every instance as its own module (for example
``kn_fsc_sets$kn_fsc.u_state.g_group[0].u_sets``), so Yosys cannot map a repeated module once
and copy it. The flow's log shows 224 modules mapped by ABC, among them the 64 groups, the
SECDED decoders and the RAM wrappers. A module of one set would have meant 512 ABC runs,
which is why the sets are grouped.

``make synth-fsc`` on commit a9ce8e1 finished in 20 minutes 18 seconds of wall time on the
shared machine (load average between 14 and 20). The flow's Yosys step took 18 minutes 36
seconds with a peak of 0.9 GB, and the make target as a whole peaked at 1.8 GB.

.. list-table:: kn_fsc alone (``make synth-fsc``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 411,232
   * - Flip-flops
     - 40,339
   * - Macros
     - 122: 30 fakeram7_2048x39, 56 fakeram_512x8, 36 fakeregfile_128x64
   * - Worst slack into flip-flops
     - −2,879.0 ps
   * - Worst slack into macro pins
     - −1,749.1 ps
   * - Worst slack to output ports
     - −793.2 ps
   * - Total negative slack
     - −47,656,552 ps

The worst path into flip-flops runs from the data array's read row register through a SECDED
decoder, whose result is ready after about 910 ps, the answer stage's poison decision and the answer set decode to the
poison bits of every set. Two nets on it are not buffered, because each leaves
``kn_fsc_state`` for all 64 groups and ABC does not buffer across a module boundary. A buffer
drives 515 loads in 876 ps and a NAND2 drives 512 loads in 1,696 ps. Placement's repair would
buffer both nets, but no figure here comes from a placed design, and about 1,100 ps of logic
remain ahead of the first of them.

The worst paths into macro pins and to output ports are logic. Both start at the tag array's
read row register and decode a tag word, which is ready after about 940 ps. The hold of
``kn_fsc_poison`` then stops the execute stage's command when a dirty way of its set was just
found with an uncorrectable tag word, and the stall goes on through the issue hold of
``kn_fsc_tag``. One path ends at the write enables of the stamp array, 2,129 ps after the clock
and before a gate that drives 40 loads in 1,309 ps, and the other at ``age_fsc_scrub_ready`` at
2,011 ps against 1,217 ps allowed. ``dsp_fsc_ready`` follows the same path and misses by
577.5 ps. Closing these paths needs the hold to be decided from registered state, which moves
the cycle in which a command is held, and this has not been attempted.

Failing paths
-------------

``kn_pbuf`` missed 575 MHz by 417.4 ps at its macro pins in ``make synth-pbuf`` on the design
of main (commit f162428). The worst path ran from the initialization flag through the write
arbitration of ``kn_pbuf_cells`` and the link write select of ``kn_pbuf_free`` to the write
address of the 16 walk link tiles, and its last two gates drove 40 and 16 loads (555 ps and
1,222 ps). 344 address pins of the three arrays failed, and a transmit read request from its
port also missed by 46.3 ps through the gate that drives the address of all 31 cell array
tiles.

The cell array port (enables, address, row and link) of ``kn_pbuf_cells`` and the write port
of the walk link array in ``kn_pbuf_free`` are now registered, so these pins are driven from
flops with no logic between. The arbitration is unchanged and the arrays work one cycle behind it. The read
row is decoded straight from the array output instead of from a register, so a read still
answers 3 cycles after it is accepted, and one read or write is still accepted per cycle. A
walk link lands one cycle after its cell is written, which is still before a walk can read
it, and a link scrub is accepted from one cycle after ``pbuf_init_done``. The stale check of
a corrected walk link compares the write of the read's cycle, and a registered write landing
in it, one cycle later against the registered read row, and the walk selects its read address
without the link's error check, because the walk loop (link array, decode, next read address)
is now the unit's longest path. ``make test-rx-smoke`` (16 passed) and ``make test-fe``
(28 passed) pass on the changed unit.

After the change the unit gives +167.7 ps into flip-flops, on the walk loop from the link
array's read data to the registered read row, and +316.4 ps into macro pins, alone and in the
whole block. One step before, Yosys had merged the copy of the link write that the stale check
keeps with the cell array's write enable flop, because both took the same input, so the copy
drove all 32 tiles and the path from it to ``walk_fix_row`` missed by 8.9 ps. The copy is now
taken only in read cycles, which keeps the two flops apart.

The figures of ``kn_dsp`` come from the area script, which gives deeper logic than the speed
script, so they overstate its delays. Its worst path (−1,655.4 ps, arrival 3,356.9 ps) starts at
``u_pool.ctx_free[255]`` and ends at ``u_pool.ctx_free[216]``. The lowest free context is found
by a loop over the 256 free bits, which maps to a chain of more than 100 AOI21 and OAI21 gates,
and the bit of the found context is cleared in the same cycle. Its worst macro path (−52.7 ps)
runs from the read pointer of the partner hold queue (``u_partner.u_hold_queue``) through the
read select of the waiter list to the address pins of ``u_waiter_view``, where a buffer drives
24 loads in 327 ps. Its total negative slack is −1,000,758.6 ps.

No unit other than ``kn_dsp``, ``kn_flk`` and ``kn_fsc`` has a failing path in its own run or
in the whole block, as far as the whole block could be timed. ``kn_fsc`` has been timed alone
(see Synthesis of kn_fsc) but not yet in the whole block.
