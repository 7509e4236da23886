Coverage
========

``make coverage`` measures how much of the RTL the tests of ``make test`` reach. It builds every
testbench model once more with Verilator's line and user counters (``--coverage-line
--coverage-user``), runs the whole ``make test`` set on those models, and merges the counts of
all runs. Unit tests and the system test count together, so a line that only the system test
reaches is covered. The target fails when the RTL as a whole or any unit is below 90% of its
lines or of its branches, when a file of ``rtl/kn_top.f`` has no coverage data, or when a cover
point that a test plan names is never hit. A shortfall listed as a known gap is reported without
failing the target.

How a run works
---------------

The models with counters are built in ``build/coverage``, a tree of their own, because make
cannot tell a model built with counters from one built without, and a plain model left in
``build`` would then be run without counts. Setting ``KN_COVERAGE=1`` on any make command adds
the counter options to every Verilator testbench build of that command. The counters also make
Verilator report ``UNOPTFLAT`` on logic that the plain build schedules as one, so warnings are
not fatal in a coverage build. The plain builds of ``make test`` and ``make lint`` judge them.

Every testbench calls ``kn_coverage_write`` (``dv/common/kn_coverage.h``) before it deletes its
model, because the counters live inside the model. The call writes one data file into the
folder named by ``KN_COVERAGE_DIR``, named after the program, the process and a count, since
the system test runs each case in a process of its own. A build without counters skips the call.

``dv/coverage/kn_coverage.py`` then merges the data files with ``verilator_coverage --write``,
annotates the HDL sources with ``verilator_coverage --annotate``, and reads the merged file into
the report. The testbench points are left out of the annotation, because each names its C++
source by the path that its compiler saw. It takes the list of RTL files from ``rtl/kn_top.f`` and the units from the folder and
module names, so a file that is added or split needs no change here.

.. list-table::
   :header-rows: 1

   * - Target or file
     - What it holds
   * - ``make coverage``
     - The tests with counters, then the report. A failing test fails the target after the
       report, because its counts are incomplete.
   * - ``make coverage-report``
     - The report again from the data of the last run, for example after an edit of the
       known gaps
   * - ``build/coverage/report.txt``
     - The unit table, the table of testbench points, the test plan rows and every cover point,
       as printed by the target
   * - ``build/coverage/uncovered.txt``
     - Every point that no test reaches, one per line, as ``file:line: kind comment``
   * - ``build/coverage/annotate/``
     - Each source with the count of every point (``verilator_coverage --annotate-points``)
   * - ``build/coverage/merged.dat``
     - The merged counts, readable with ``verilator_coverage``

Lines and branches
------------------

Both figures count Verilator's coverage points, not source lines, and the annotated sources
show which points each line carries.

.. list-table::
   :header-rows: 1

   * - Figure
     - Points counted
   * - Lines
     - Every point of Verilator's type ``line``. Each is a block of statements that runs as one:
       the body of an ``always`` block or of a function (comment ``block``), the body of each
       ``case`` item (``case``), and each arm of an ``if`` and ``else if`` chain other than its
       last ``if`` and ``else`` (``elsif``). A few ``if`` and ``else`` arms are of this type too.
   * - Branches
     - Every arm of a decision: the points of type ``branch`` (the ``if`` and ``else`` arms of
       each ``if``, and the two arms of each ``?:``), and the line points of type ``case``,
       ``elsif``, ``if`` and ``else``. An ``if`` without an ``else`` still has
       its ``else`` point, which counts the cycles in which the condition was false.

A point is covered when any instance of its module, under any parameter set, in any test,
reached it at least once. A continuous assignment carries no line point, and the conditional
operator of one carries its two branch points only where Verilator keeps it as a conditional,
so a file of nothing but continuous assignments can have no data. Such a file is listed in the
exclusions with that reason, and every other file of ``rtl/kn_top.f`` must have data. Note that
the many continuous assignments of the RTL are measured only through their conditional
operators, and a plain assignment is never seen by these figures.

The report has one row for each unit and a total. A unit is named by the module prefix of its
files (``kn_pbuf_cells.v`` belongs to ``pbuf``, ``kn_flk_wbuf.v`` to ``flk``). ``kn_top.v`` has
the row ``top``, the files under ``rtl/common`` the row ``common``, and functions in the shared
include files the row ``include``. Points in the bound checkers and testbench files are not RTL
and are not counted.

Exclusions and known gaps
-------------------------

``dv/coverage/exclusions.tsv`` removes points that no legal input can reach, or that exist only
for an assertion. Each line gives the file, a piece of text that marks the excluded line and the
reason. Every point on a marked line leaves the figures, and an exclusion that marks no point
fails the target, so the list cannot outlive its lines. Two texts have a meaning of their own:

.. list-table::
   :header-rows: 1

   * - Text
     - Meaning
   * - ``(whole file)``
     - Every point of the file leaves the figures, for example a file of constant functions
       that Verilator evaluates at elaboration, whose points can never count
   * - ``(no points)``
     - The file has no point because it holds only continuous assignments. The report fails
       if the file has points, or an ``always`` block, a function or a task.

Gaps that tests can close are never excluded.

``dv/coverage/known_gaps.tsv`` lists what is known to fall short, one line each with its kind,
its name, the measured figure and the reason:

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Meaning
   * - ``unit``
     - A unit row or ``total``
     - The row is below 90% of lines or branches
   * - ``point``
     - A cover point, as ``checker.label`` or ``testbench.case.event``
     - No test hits the point
   * - ``row``
     - A test plan row, as ``plan:case``, or ``plan:target:case`` when the title of the row's
       table names its test target (``be_testplan:test-mtr:color_modes``)
     - The row has no cover point

A listed gap that a run closes fails the target, as a listed case that passes fails its test,
so the list stays current.

Cover points
------------

Each case table of the test plans has a ``Cover point`` column, which names one or more cover
points of the row. A point is one of two kinds:

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Counted
   * - Bound checker point
     - The checker module and the label of a ``cover property`` under ``dv/sva``
       (``kn_rx_chk.c_alloc_refused``)
     - By Verilator with ``--coverage-user``, in every cycle in which the property holds, in any
       test
   * - Testbench point
     - The testbench, the case and the event (``kn_fs_bench.table_full.dispatch_table_full``)
     - By the C++ testbench, for every time it sees the event while that case runs

A bound checker point shows that the row's situation was reached somewhere in ``make test``. It
suits a situation that only the inside of a unit shows. A testbench point counts an event that
the testbench observes at the ports of the block under test, in its port models (the DRAM and
stream models of the system testbench) or in its reference model and scoreboard, for example a
dispatch with the status ``TABLE_FULL``, an error log entry read back from the block, a DRAM
read accepted while a write of the same line is open, or an output that the scoreboard matched
to a packet that the model punts with reason 3. It is counted only while the case of its name
runs, so it shows that the row's own case reached its situation. The case ``any`` counts the
event in every case of the testbench, for a row that checks what the whole run reached (the
``counters`` cases of the meter and back-end testbenches).

A testbench declares all its points, case by case, before its first case runs, with
``KN_COVER_DECLARE`` (``dv/common/kn_cover.h``), and counts an event with ``kn_cover``. An event
that no case declares is ignored. ``kn_coverage_write`` adds the declared points to the data file
of the model beside the model's own points, so a point that was never seen is written with a
count of zero and the report shows it as missed. A build without counters writes nothing, and
the counting then costs a map lookup per event.

The column reads ``none yet`` for a row without a point, and such a row must be listed as a
known gap of kind ``row`` with its reason. The report lists every row and every point with its
count, and the cover points that no row names. A named point that is never hit fails the
target unless it is listed as a known gap of kind ``point``.

Results
-------

The figures come from the coverage run of ``.ci/run`` on the current design (``make test
coverage``, one run of every test with counters, all 27 passing).

Every unit is at or above 90% of its lines and branches, so no unit is listed as a known gap.
``kn_hif`` is at the limit with 90.0% of its lines (9 of 10). ``kn_top.v`` holds only
instances and continuous assignments, so it has no points.
The points that no test reaches are in ``build/coverage/uncovered.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Bound checker points hit
   * - ``age``
     - 100.0% (21 of 21)
     - 100.0% (54 of 54)
     - 7 of 7
   * - ``cluster``
     - 100.0% (23 of 23)
     - 100.0% (54 of 54)
     - 0 of 0
   * - ``common``
     - 100.0% (28 of 28)
     - 100.0% (62 of 62)
     - 0 of 0
   * - ``csr``
     - 99.2% (122 of 123)
     - 99.3% (266 of 268)
     - 0 of 0
   * - ``dsp``
     - 98.5% (131 of 133)
     - 97.8% (391 of 400)
     - 1 of 1
   * - ``eng``
     - 99.2% (130 of 131)
     - 98.5% (257 of 261)
     - 2 of 2
   * - ``err``
     - 100.0% (11 of 11)
     - 100.0% (17 of 17)
     - 1 of 1
   * - ``fex``
     - 97.0% (128 of 132)
     - 99.2% (257 of 259)
     - 2 of 2
   * - ``flk``
     - 100.0% (141 of 141)
     - 98.8% (318 of 322)
     - 7 of 7
   * - ``fmo``
     - 100.0% (53 of 53)
     - 100.0% (128 of 128)
     - 1 of 1
   * - ``fsc``
     - 100.0% (177 of 177)
     - 99.3% (452 of 455)
     - 2 of 2
   * - ``hif``
     - 90.0% (9 of 10)
     - 91.7% (22 of 24)
     - 0 of 0
   * - ``mtr``
     - 100.0% (77 of 77)
     - 100.0% (120 of 120)
     - 3 of 3
   * - ``ord``
     - 100.0% (3 of 3)
     - 100.0% (10 of 10)
     - 0 of 0
   * - ``pbuf``
     - 100.0% (48 of 48)
     - 99.5% (194 of 195)
     - 4 of 4
   * - ``rx``
     - 100.0% (28 of 28)
     - 98.4% (127 of 129)
     - 6 of 6
   * - ``top``
     - 100.0% (0 of 0)
     - 100.0% (0 of 0)
     - 0 of 0
   * - ``tx``
     - 100.0% (17 of 17)
     - 100.0% (70 of 70)
     - 2 of 2
   * - Total
     - 99.2% (1,147 of 1,156)
     - 99.0% (2,799 of 2,828)
     - 38 of 38

The testbench points are counted per testbench:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Testbench points hit
   * - ``kn_be_bench``
     - 19 of 19
   * - ``kn_fe_bench``
     - 64 of 64
   * - ``kn_fs_bench``
     - 189 of 190
   * - ``kn_mtr_bench``
     - 23 of 23
   * - ``kn_sys_bench``
     - 190 of 192
   * - Total
     - 485 of 488

Of the 265 rows of the test plans, 248 name a cover point. The other 17 are listed as known
gaps: 8 test the reference models alone (the model tests of ``test-models-be`` and
``nat_model``), 8 run outside ``make test`` (the target cases), and one, ``rec_scrub_fresh``,
needs a bound checker point, because its situation is inside the block. The bound checkers hold
38 points, and every one was hit. Of the 488 testbench points, 485 were hit. The three that were
missed are listed as known gaps, because the rows that name them claim a situation that their
cases never reach:

.. list-table::
   :header-rows: 1

   * - Case
     - Row claims
     - Seen
   * - ``test-fs`` ``random_many_flows``
     - 512 packets in flight
     - At most 266 sequence numbers in flight
   * - ``test-sys`` ``dram_refused_entry_lines_held``
     - A flow that reads ``POISONED`` after a refused write-back
     - Every refused write-back took over its insert line's claim and was written again, so
       every flow read ``HIT``. Under the interface specification's table of DRAM write errors
       this is the only outcome, because a refused insert line and a later write of that line
       queued before the insert's write succeeds never poison the flow.
   * - ``test-sys`` ``rec_evict_in_flight``
     - A packet of the flow about when its eviction's write is in flight
     - None of the flow's three packets entered while a write of its entry line was open at the
       DRAM port. A line that still waits in the write buffer is not visible at the ports.

These figures are high because most decisions of the RTL are continuous assignments, which the
figures see only through their conditional operators, and because the points are counted per
block and arm rather than per expression. They show that every ``always`` block and every arm
of its decisions ran, not that every term of the data path was exercised.

Cost
----

Alone, ``make coverage`` builds and runs every test once more. When one make call asks for both
(``make test coverage``, as CI does), the tests run only once, on the models with counters, and
``make test`` and ``make coverage`` both take their verdict from that run. The mutant rows of
such a call are then built with counters as well, so that they reuse the compiled objects of
the run from the compiler cache. The models with counters take longer to compile, mostly in the
construction code that registers every point, and run somewhat slower. The figures below were
taken on a machine shared with other builds (load average about 30 on 8 cores), so the wall
times are long and only the ratios are worth carrying over.

.. list-table::
   :header-rows: 1

   * - Step
     - Plain build
     - With counters
   * - ``test-mtr`` build, processor time
     - 32.3 s
     - 42.5 s
   * - ``test-mtr`` run, processor time
     - 2.1 s
     - 2.5 s
   * - ``test-sys`` case ``fwd_clean``, processor time
     - 9.8 s and 11.4 s
     - 13.6 s
   * - ``test-sys`` case ``fw_tcp``, processor time
     - 7.6 s and 9.8 s
     - 12.1 s twice
