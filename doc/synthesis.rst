Synthesis
=========

The block is synthesized with the OpenROAD flow scripts and the ASAP7 platform for one clock
of 575 MHz (1,739 ps). Synthesis reads the same file list as simulation (``rtl/kn_top.f``)
with ``KN_SYNTH_MACROS`` defined, so every array above 4,096 bits becomes tiles of the
platform's fakeram macros behind the RAM wrappers. The netlist is then timed at the slow
corner by ``syn/sta.tcl`` in OpenSTA. Neither step runs in CI.

Running synthesis
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Synthesis of the full-size ``kn_top``, then its timing with each unit reported apart
   * - ``make synth-<unit>``
     - The same for one unit alone: ``fex``, ``dsp``, ``fsc``, ``flk``, ``cluster``,
       ``pbuf``, ``ord``, ``fmo``, ``tx``, ``csr``, ``err``, ``hif`` and ``age`` (``rx``, ``eng`` and
       ``mtr`` have their own rules in their units' make files)
   * - ``make synth-sta``, ``make synth-sta-<unit>``
     - Timing of an existing netlist again, without synthesis

Each run writes to ``build/syn_top`` or ``build/syn_<unit>``, or below the ``BUILD_DIR`` you
give. The flow's own logs are in ``logs/asap7/<design>/base`` and the netlist is
``results/asap7/<design>/base/1_2_yosys.v``. The timing script prints the figures listed below
and writes the full worst paths to ``reports/asap7/<design>/base/timing.rpt``.

A unit run needs about 1 GB of memory and 5 to 60 minutes, depending on the unit and the load
of the machine. The full-size run keeps each unit a module (``SYNTH_HIERARCHICAL``), so that
each unit's paths can be reported by instance, and maps with the area script of ABC to shorten
technology mapping. Each engine instance is still mapped on its own. ``kn_cluster`` is also
synthesized hierarchically, because the flattened cluster was still in technology mapping
after more than half an hour. Start only one full-size run at a time, because it needs more
than 11 GB.

Configuration
-------------

Every design config in ``syn/<unit>/config.mk`` sets the design name and includes
``syn/flow.mk``, which holds the settings common to all of them:

- the slang front end and the file list of ``kn_top`` with the macro wrappers;
- every fakeram macro's LEF and Liberty file, the worst and best corners, and the macro halo;
- a flop-array limit of 10,496 bits instead of the flow's 4,096, for the lock table's hash
  column (256 × 41 bits), which the architecture keeps in flops so that it can be searched
  every cycle. The fill queue of ``kn_flk`` (8 × 610 bits) and its read slots' line addresses
  (128 × 34 bits) also pass only because of this limit.

Each ``syn/<unit>/constraint.sdc`` creates ``core_clock`` on ``clk`` at 1,739 ps, gives every
input and output port a maximum delay of 30% of the period and a minimum delay of 0, and
declares the asynchronous reset a false path.

Timing report
-------------

``syn/sta.tcl`` reads the slow-corner (SS) libraries of the standard cells and the macros and
prints:

- the number of cells, flip-flops and macros, and each macro type with its instances;
- the worst path into the data pins of the flip-flops, into the macro input pins and to the
  output ports;
- for ``make synth``, each unit's cells, flip-flops and macros and the worst paths into its own
  flip-flops and macro pins;
- the total negative slack.

The figures are taken before placement. Clocks are ideal, wires have no load, and the
asynchronous reset is not timed, because its tree is not buffered before placement. Nets
with many loads are not buffered either, so a net that drives all tiles of a wide macro array
(for example a shared write address) shows a delay that placement's repair would remove. A
path that fails only through such a net is listed with its fanout in the results below.

Results
-------

The table gives the figures of each unit run. Slack is the worst setup slack at the slow corner
against 1,739 ps, and the design state is the commit that the run read.

.. list-table::
   :header-rows: 1

   * - Unit (target)
     - Cells
     - Flip-flops
     - Macros
     - Slack into flip-flops
     - Slack into macro pins
     - Design state
   * - ``kn_pbuf`` (``make synth-pbuf``)
     - 38,299
     - 6,402
     - 31 fakeram7_2048x39, 32 fakeregfile_128x64
     - +12.3 ps
     - −417.4 ps (see below)
     - 0192290
   * - ``kn_dsp`` (``make synth-dsp``)
     - 189,341
     - 36,398
     - 4 fakeram7_256x256, 7 fakeram_256x128, 9 fakeram_256x64, 17 fakeregfile_64x64
     - +110.3 ps
     - +136.7 ps
     - 0192290

Both runs mapped with the speed script of ABC.

Failing paths
-------------

``kn_pbuf`` misses 575 MHz only at the macro pins. The worst path starts at the free list's
initialization flag, passes five gates and ends at a write-address pin of the
``u_free.u_link_ram`` tiles. The last two gates drive 40 and 16 loads, and they take 555 ps
and 1,222 ps of the 2,106 ps. The path will shrink once placement buffers these nets, so the
figure is not yet a reason to change the logic. If it still fails after placement, a register
copy of the write address and data for each group of tiles removes it, at the cost of one more
cycle between a write and a read of the same row.
