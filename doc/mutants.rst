Mutants
=======

A mutant is a one-line fault planted in a copy of the RTL to show that a test catches it. The
faults are kept in ``dv/mutants/mutants.tsv``, one row each, with the old text of the line, the
new text and the test target that must fail. The RTL in ``rtl/`` is never changed.

Mutant table
------------

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - Row name, ``M`` and three digits
   * - ``unit``
     - Unit folder under ``rtl/``
   * - ``file``, ``line``
     - File relative to ``rtl/`` and the line drawn
   * - ``class``
     - ``control`` or ``datapath``
   * - ``old``, ``new``
     - Line text before and after the fault, without indentation
   * - ``target``
     - Make target that must catch the fault

Drawing rows
------------

You draw rows for a unit with ``draw_mutants.py``, giving the unit, the number of lines and the
test target. Lines are drawn with ``shuf`` from the committed ``random_source.txt``, so a draw
can be repeated. Comments, declarations and lines already in the table are never drawn. Each
line gets one fault from a fixed list of operators (for example ``==`` to ``!=``, a flipped
``1'b0``, an inverted ``if``), chosen by a generator seeded with the file name and line number.
A line is classed as control when it is a branch condition or assigns a signal named like
control state.

The table is committed before any run, and later draws only append rows. A row is removed by
hand, and only when its line is gone or the fault no longer builds.

When a module is split and a drawn line moves to another file or position, the row stays as
drawn and ``dv/mutants/moved.tsv`` gives its new file and line, with the reason. The runner
plants a listed row there. It otherwise finds the old text at the drawn line, or at the nearest
line holding the same text.

Running
-------

``make mutants`` runs every row whose unit is listed in ``enabled_units.txt``. Each test target
is also run once on the unmodified RTL, because a target that already fails would appear to
catch every fault, and every row of a target that fails there is reported ``BASELINE-FAIL``.
Each row is applied to its own copy of the whole tree under ``build/mutants/<id>/``, laid out
as the project is, and its target is built and run there with the default folders. Within one
run the builds share a compiler cache (ccache, when it is on the path), so a row recompiles
only the objects that its fault changes. Generated inputs that do not depend on the RTL (the
parser and editor test frames, the firmware and the engine case images) are copied into the
row's tree from the unmodified build, with their times kept, so make does not generate them
again. You can run single rows with ``--only M005 M007``.

The unmodified runs and the rows share one pool of jobs. The targets with the most rows start
first, except smoke tests, which go last. A waived row is expected to survive, so it runs its
whole target and is the longest row of the run. It starts as soon as its target is built, in
a place of its own beside the pool. Each row builds and runs in a session of its own, which
Linux schedules as one group beside the rest of the run.

A row's test stops at the first line that reports a failing case. If the unmodified run of the
same target prints such lines too (a listed known failure, for example), the row is run again
to the end and judged on the whole result.

When one make runs ``test`` and ``mutants`` together, as CI does, the runner builds no
unmodified model of its own. It takes each target's result from the ``<target>.status`` file
that the test run writes into ``build/tests``, and each row waits for the ``<target>.built``
file that the test run writes once the target is built. A target whose result does not arrive
within twice the time limit counts as failing there.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
     - Counts as
   * - ``KILLED``
     - The test failed by a check, an assertion or its watchdog
     - passed
   * - ``EQUIVALENT``
     - The test passed, and the row's equivalence proof passed in the same run
     - passed
   * - ``SURVIVED``
     - The test passed with the fault in place
     - passed only if waived
   * - ``NOT-KILLED-BUILD``
     - The mutated target did not build
     - failed
   * - ``TIMEOUT``
     - The build or the test ran past the time limit
     - failed
   * - ``LINE-GONE``
     - The old text is no longer in the file
     - failed
   * - ``BASELINE-FAIL``
     - The target fails without any fault
     - failed

The run ends with a line ``N passed, N failed`` and exits non-zero on any failure.

Equivalence proofs
------------------

A survivor must get a new test that kills it, or be proved equivalent to the original RTL.
``dv/mutants/prove_equivalent.py <id>`` applies the row's fault to a copy of the tree under
``build/equiv/<id>/``, at the file and line of ``dv/mutants/moved.tsv`` for a moved row, and
renames the mutated module. A generated miter drives the original and
the mutated module with the same inputs, assumes ``rst_n`` low in the first cycle and asserts
every output equal in every cycle. SymbiYosys proves the miter with ``abc pdr``. The script
exits with 0 for a proof, 1 for a counterexample and 2 when the proof is undecided, and it
prints the outputs that differ, cycle by cycle, when it finds a counterexample.

Note that the proof compares the module's own outputs at its default parameters. A mutant that
changes an output which the next unit ignores (a select read only together with its write
enable, for example) is not equivalent at this boundary and needs a test instead. Storage without
reset starts with independent values in the two copies, which keeps the proof sound but can make
it too hard for ``abc pdr`` within the time limit. Because every output is compared in every
cycle, a data output can also differ while its valid is low, and the proof then ends in a
counterexample that no consumer would see. M024 on ``kn_dsp_handoff`` ends that way:
``hand_b_data`` differs in cycle 0, with ``rst_n`` low and ``b_hand`` low in both copies.

A proved row is listed in ``dv/mutants/equivalent.tsv`` with the method, the proof command and a
one-line reason. ``make mutants`` re-runs that command for every listed row that survives its
test, and counts the row as ``EQUIVALENT`` only when the proof passes again. A failed or
undecided proof leaves the row ``SURVIVED``. eqy is not used, because it proves the logic
between registers matched by name, and a mutant that only changes a reset value breaks exactly
that match.

Waivers
-------

At most two survivors may be waived, each in ``dv/mutants/waivers.tsv`` with the reason it
cannot be caught or proved. A waived survivor counts as passed.
