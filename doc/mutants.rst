Planted faults
==============

The tests are checked by planting deliberate bugs in the RTL and showing that a test fails. Each bug
is a one-line change to a logic line of a unit, and it is made in a copy of the tree under
``build/mutants/``, never in the product. The 55 faults of ``dv/mutants/mutants.tsv`` (28 on control
lines and 27 on data lines) each name the test that should catch it.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads every ``rtl/sgt_*.sv`` unit file except the packages, the behavioural
SRAM model and the pin-only top. A candidate line is a logic line on which one of the operators below
applies. Comments, declarations, module and instance port lists, loop and generate headers, reset
conditions (any line naming ``rst_ni``) and code under a preprocessor condition are not candidates. The
operators are tried in the order of the table, and the first one found is applied at its leftmost place
on the line.

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Found
     - Becomes
   * - ``==``
     - ``!=``
   * - ``!=``
     - ``==``
   * - ``<``
     - ``<=``
   * - ``<=`` (a comparison, not the assignment)
     - ``<``
   * - ``>``
     - ``>=``
   * - ``>=``
     - ``>``
   * - ``&&``
     - ``||``
   * - ``||``
     - ``&&``
   * - ``+ 1`` or ``+ 1'b1`` (an increment, not an index or a cast width)
     - ``- 1`` or ``- 1'b1``
   * - ``~`` or ``!``
     - removed
   * - ``1'b1``
     - ``1'b0``
   * - ``1'b0``
     - ``1'b1``

A line is control when it holds ``if`` or ``case``, a logical operator (``&&``, ``||``, ``!``), a flag
set or cleared to ``1'b0`` or ``1'b1``, or an identifier with one of these words between its
underscores: valid, ready, enable, state, ptr, pointer, count, full, empty, pop, push, commit, abort,
late, load, write, fail, fire, hold, grant, req, seq, level, head, tail, read. Every other line is data.
Fifteen lines of each class are drawn across all units with ``shuf``, whose random source is SHA-256 of
a fixed seed string in counter mode, so the draw does not depend on the host.

The draw is made once. ``draw.py`` refuses to overwrite an existing table, and later draws only add
rows. A row leaves the table only when its fault does not build or its line is gone. Rows m02, m22,
m27, m40, m54, m60 and m61 have left it, each when a rewrite of the RTL removed its line (m54 with
the emulators' compare after a special and m60 with the flush step of the condition counters).

A new unit adds its share with ``--add CLASS COUNT``, once per class. With ``--files`` followed by the
unit's file names (``sgt_throttle.sv``) the rows are drawn from those files only, so the share lands on
the new unit and not on lines elsewhere. The random source of such a draw is seeded with the number of
the first new row and the sorted file names, so the same call on the same table draws the same rows.
Lines whose old text is already in the table are not drawn again. The new rows name the bench and test
of their unit, or the top bench, and are then set by hand to the test that should catch them. We draw
about two control and two data rows per unit file of substance.

.. code-block:: sh

   python3 dv/mutants/draw.py --add control 2 --files sgt_throttle.sv
   python3 dv/mutants/draw.py --add data 2 --files sgt_throttle.sv

Table columns
-------------

.. list-table::
   :header-rows: 1
   :widths: 12 48

   * - Column
     - Meaning
   * - ``id``
     - Row name (``m01`` and on), also the copy's folder under ``build/mutants/``
   * - ``unit``
     - Unit that owns the file; a shared leaf counts with the unit that instantiates it
       (``sgt_crc32`` with ``sgt_link_rx``)
   * - ``file``, ``line``
     - Place of the fault
   * - ``class``
     - ``control`` or ``data``
   * - ``old``, ``new``
     - Whole line before and after the change, without its indentation
   * - ``bench``, ``test``
     - Test that should catch the fault, named as in ``dv/tests.list``; ``-`` while no test on that
       bench fits. ``test@seed`` runs the line with that seed instead of the first one, for a fault
       that shows only as an unknown value, which each seed fills differently
   * - ``status``
     - ``pending`` until a run with ``UPDATE=1`` writes its result there. ``make mutants`` and
       ``make check`` do not write it, so the column can lag behind their results

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.sh``. A row runs once its unit is listed in
``dv/mutants/ci_units.txt``, which names the units whose own tests pass. Row ids given as arguments run
regardless of that list. For each row the script copies ``rtl/``, ``dv/``, ``sw/``, ``syn/`` and the
``Makefile`` into ``build/mutants/<id>/``, finds the row's line, applies the
change, builds the row's bench there and runs the test with the seed of its first line in
``dv/tests.list``. The line is the row's line number when the old text is still there. Otherwise it
is the one line of the file whose text equals the old text, so a line moved by edits above it is still
found. Each named test is first run on the unchanged RTL, and a kill counts only when that
run passes.

The unchanged runs and the rows share one pool of ``JOBS`` processes (all cores by default). The pool
takes the unchanged builds first, then the rows, with the rows of the bench with the most rows first,
and last the unchanged runs of the named tests, each as a job of its own. When ``ccache`` is installed
the bench builds go through it with the cache in ``build/ccache``, so the C++ files that a fault leaves
unchanged are compiled once. ``make bench`` compiles each generated file alone for that, and a row of
the top bench then recompiles two of its 137 compiled files. In the pool a row waits for the unchanged
build of its bench before it builds, so that it finds those files in the cache. Every row of a bench
waits for that one build, so it runs with ``JOBS`` compile processes, while a row builds with one.
On a machine shared with other builds (load average about 7), the unchanged top bench took 322 s on
two cores (546 s of CPU time, about 70 s of it in Verilator), a row of the top bench (m10) took 85 s
on one core with the cache filled, and the twelve tests that the top bench's rows name took 228 s in
all, run two at a time.
``make check`` starts the planted faults at the lowest priority (``nice -n 19``) beside lint, elab, the
proofs and test, so that they take only the cores the test pool leaves idle, and prints their results
after the coverage report.

.. list-table::
   :header-rows: 1
   :widths: 12 48

   * - Result
     - Meaning
   * - ``KILLED``
     - The test failed: a non-zero exit, its own cycle watchdog or a missing PASS line
   * - ``SURVIVED``
     - The test passed with the fault in place
   * - ``WAIVED``
     - A survivor listed in ``dv/mutants/waivers.tsv``
   * - ``NOBUILD``
     - The copy did not build; not a kill, and the row leaves the table
   * - ``GONE``
     - The old text is neither on that line nor on exactly one other line of the file, and the row
       leaves the table
   * - ``TIMEOUT``
     - The wall-clock limit (``MUTANT_TIMEOUT``, 900 s) ran out; not a kill
   * - ``NOTEST``
     - The row names no test, or a test missing from ``dv/tests.list``
   * - ``BASEFAIL``
     - The test also fails on the unchanged RTL, so its failure proves nothing

The script ends with ``mutants: N passed, N failed``. Killed and waived rows pass and every other
result fails, so a row that cannot be judged keeps the run red until the table is settled. With
``UPDATE=1`` the script writes each result into the ``status`` column.

Survivors
---------

A survivor gets a new test that fails with the fault in place and passes without it, and the row's
``test`` column is changed to name it. When no stimulus can tell the two designs apart, the fault is
waived in ``dv/mutants/waivers.tsv``, one line each with the id and a written reason why no test can
see the fault. No equivalence proof is kept. At most two survivors may be waived, and the script fails
with more.
