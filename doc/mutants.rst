Mutants
=======

Every row of the table below is a deliberate test bug. It changes one line of
the RTL, and it is only ever applied to a throw-away copy of the repository
under ``build/mutants/``. No mutant is reachable from the product through a
define, parameter or switch, and the RTL in ``rtl/`` never carries one. We
use the mutants to show that each unit's own tests notice a wrong line, not
only that they pass on the right one.

Drawing the rows
----------------

There are 30 mutants, drawn once from the lines of the eight units
(``rtl/cfg``, ``rtl/plan``, ``rtl/llrbuf``, ``rtl/sched``, ``rtl/gather``,
``rtl/rr``, ``rtl/scl`` and ``rtl/crc``). Shared code in ``rtl/common``, the
generated tables and the top level are not drawn from. The draw is made by
``dv/scripts/mutants.py``::

   python3 dv/scripts/mutants.py draw --count 30 --seed 7

A candidate line holds logic (an assignment, a condition or part of an
expression) and at least one operator of the list below applies to it.
Declarations, parameters, loop headers and simulation-only statements are
left out, and so is arithmetic between constants such as ``W-1``, because
changing it only resizes a vector. The target of an assignment is never
mutated, so ``x <= y`` stays a non-blocking assignment.

Each candidate is classed as control or data. Conditions of ``if`` and
``case`` are control, and an assignment is control when the name of the
signal it drives reads as a state, handshake, counter, pointer or enable
(``state_reg``, ``m_job_ready``, ``wr_ptr``, ``rd_en``). Everything else is
data. Half of the rows are control and half are data, and every unit with
candidates gets at least one row.

The two lists are shuffled by GNU ``shuf`` with ``--random-source`` fed from
a byte stream derived from the seed, so the same seed on the same RTL always
gives the same rows. The seed is kept in every row.

Operators
---------

The fault of a row is the first operator of this fixed list that applies to
the line. The search starts at position ((row number - 1) mod 17) and wraps
around, so the operators are spread over the table. Within the line the
leftmost place where the operator applies is changed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30

   * - Position
     - Old
     - New
   * - 0
     - ``a == b``
     - ``a != b``
   * - 1
     - ``a != b``
     - ``a == b``
   * - 2
     - ``a < b``
     - ``a <= b``
   * - 3
     - ``a <= b`` (comparison)
     - ``a < b``
   * - 4
     - ``a > b``
     - ``a >= b``
   * - 5
     - ``a >= b``
     - ``a > b``
   * - 6
     - ``a && b``
     - ``a || b``
   * - 7
     - ``a || b``
     - ``a && b``
   * - 8
     - ``a & b``
     - ``a | b``
   * - 9
     - ``a | b``
     - ``a & b``
   * - 10
     - ``a + b``
     - ``a - b``
   * - 11
     - ``a - b``
     - ``a + b``
   * - 12
     - ``~a``
     - ``a``
   * - 13
     - ``!a``
     - ``a``
   * - 14
     - ``1'b1``
     - ``1'b0``
   * - 15
     - ``1'b0``
     - ``1'b1``
   * - 16
     - ``c ? a : b``
     - ``c ? b : a``

Running the mutants
-------------------

``make mutants`` runs every row, and ``make mutants-ci`` runs the rows of the
units named in ``MUTANT_UNITS``. A unit's rows join the CI run in the same
change in which its own tests first pass, without waiting for the top level.

For each row the script copies the repository (tracked and untracked files,
without ``build/``) into ``build/mutants/<id>/``, checks that the old text is
still on the recorded line, replaces that line with the new text and runs the
row's test target in the copy. Each test target is first run on an unmutated
copy, and the rows of a target that fails there are reported as not run
rather than as killed. The outcomes are:

.. list-table::
   :header-rows: 1
   :widths: 15 60 15

   * - Outcome
     - Meaning
     - Counts as
   * - killed
     - The test failed with a ``FAIL`` line, a failed assertion or the
       testbench's own cycle watchdog.
     - passed
   * - survived
     - The test passed with the mutant in place.
     - failed
   * - no build
     - The mutated RTL or the testbench did not compile.
     - failed
   * - timeout
     - The wall-clock limit (30 minutes by default) was reached, by the
       script or by a test runner's own limit.
     - failed
   * - line gone
     - The recorded line no longer holds the old text.
     - failed
   * - unclassified
     - The test failed without any of the lines above.
     - failed
   * - not run
     - The test target fails on the unmutated copy.
     - failed

A build error or a wall-clock time-out is never a kill, because it shows
nothing about the tests. The run ends with a line such as ``29 passed, 1
failed`` and fails on any failed item. Logs are kept next to each copy as
``build/mutants/<id>.log``.

Survivors, waivers and table rules
----------------------------------

A survivor gets a new test that kills it, or it is proved equivalent to the
original RTL with ``eqy`` or ``mcy``. An equivalent row has the status
``equivalent: <proof>``, where the proof names the script and its result.
At most two rows may instead have the status ``waived: <reason>``. Such a
survivor is listed in the run but is not counted as failed, and the run fails
when more than two rows are waived or when a waiver or equivalence gives no
reason.

The table is committed before any mutant is run. A row leaves it only when
its mutant does not build or its line is gone, and a later draw (with a new
seed) only appends rows. ``run --record`` writes the outcomes into the status
column and leaves waived and equivalent rows alone.

Table
-----

Rows are appended by the draw. The status of a new row is ``not yet run``.
