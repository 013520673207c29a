Jujube-NPU verification
=======================

Mutants
-------

We measure the unit tests by planting faults in the RTL and checking that the tests notice them.
A mutant is a one-line change to a unit RTL file, such as ``==`` turned into ``!=`` or a reset
value flipped. Mutants are deliberate test bugs. Each one is applied to a copy of the tree under
``build/mutants/<id>/``, and the design holds no switch that could enable one.

The set is 30 mutants drawn across the units (regs, cmd, dma, spad, seq, recoder, monitor,
dist, pe, acc, vpu). Half of them sit in control logic and half in data logic. Mutants do not wait
for the top level. A unit's rows join CI in the landing where its own tests first pass.

The table
~~~~~~~~~

``dv/mutants/mutants.tsv`` holds one row per mutant, with tab-separated columns. Its first line
says that the rows are deliberate test bugs.

========= ================================================================================
Column    Meaning
========= ================================================================================
id        ``m01``, ``m02`` and so on
class     ``control`` or ``data``
unit      the unit directory under ``rtl/``
file      the RTL file, relative to the repository root
line      the line number when the row was drawn
old       the line as it stands in the design, without its indentation
new       the line with the fault
test      the tests that should catch it, separated by commas
========= ================================================================================

The table is committed before any run. A row leaves it only if the mutant does not build or its
line is gone. Later draws only add rows.

Drawing the rows
~~~~~~~~~~~~~~~~

``dv/mutants/draw.sh`` builds the candidate lines of ``rtl/<unit>/*.sv`` and appends the drawn
rows to the table. It leaves out comments, declarations, module headers, parameter lists,
type definitions, loop headers, reset conditions, assertions and lines holding strings.

A line is control when it holds a condition (``if``, ``case``, a comparison or a logical
operator), assigns a constant bit, counts up or down, or drives a signal whose name marks state,
a handshake or a counter (``valid``, ``ready``, ``state``, ``count`` and the like). Every other
line is data.

The lines of each class are shuffled with ``shuf``, fed by a fixed stream (AES in counter mode
over zeros, keyed by ``MUTANT_SEED``). We take the first 15 of each class that are not in the
table yet. The fault of a line comes from the first operator of this ordered list that occurs in
it:

=========== ===========
Old         New
=========== ===========
``==``      ``!=``
``!=``      ``==``
``&&``      ``||``
``||``      ``&&``
``<``       ``<=``
``>``       ``>=``
``>=``      ``>``
``+``       ``-``
``-``       ``+``
``<<``      ``>>``
``>>``      ``<<``
``1'b0``    ``1'b1``
``1'b1``    ``1'b0``
``&``       ``|``
``|``       ``&``
``^``       ``|``
``!``       removed
``~``       removed
``if (``    ``if (!``
=========== ===========

Binary operators are matched only with a space on each side. This keeps the ``<=`` of an
assignment from being read as a comparison.

The tests of a row are those of the unit's testbench in ``dv/tests.list``. A unit without a
testbench of its own (seq, for example) gets the tests of the shared testbench that reads its
file list. The draw fails if a unit has no test at all.

Running
~~~~~~~

``make mutants`` runs ``dv/mutants/run.sh`` over the rows of the units in ``MUTANT_UNITS``, or
over every row when the variable is not set. CI passes the units whose own tests pass. The
script can also be given row ids (``dv/mutants/run.sh m03 m17``).

The script first runs every test named by the selected rows on an unmutated copy. If one of them
fails, the run stops, because its failures would otherwise count as kills. Then, for each row and
in parallel up to the number of cores:

- the tracked and untracked files of the tree (not the ignored ones) are copied to
  ``build/mutants/<id>/``,
- the old text is looked up at its line, or else as the only line of the file that holds it,
- the new text replaces it in the copy,
- the tests of the row run there one after the other through ``make test``, until one kills
  the mutant.

Each row gets one verdict:

============== ====================================================== ====================
Verdict        Meaning                                                Fails the run
============== ====================================================== ====================
killed         it built and ran, and a check, an assertion or the     no
               cycle watchdog failed
survived       every test passed                                      yes
waived         survived and is listed in ``waivers.tsv``              no
no build       compilation or elaboration failed                      yes, remove the row
line gone      the old text is no longer in the file                  yes, remove the row
no verdict     a wall-clock time-out, a missing log, or a failure     yes
               with no failed check in the log
============== ====================================================== ====================

A build failure is recognized by a compiler message that starts with a file and a line number
and says ``error:``. A failed check is an ``ERROR:`` or ``FATAL:`` message followed by its
simulation time, or a ``TEST FAILED`` line. A wall-clock time-out is never a kill, while the
expiry of the cycle watchdog is one.

The run ends with the lines ``mutants: K killed, S survived, W waived, N no build`` and
``mutants: G line gone, V no verdict, R rows``. The verdicts are also written to
``build/mutants/verdicts.tsv``, and each copy keeps its test logs under ``build/test/``.

Survivors
~~~~~~~~~

A survivor gets a new test that kills it, or it is proved equivalent to the original design with
eqy or mcy. At most two survivors may be waived. A waiver is a line of
``dv/mutants/waivers.tsv`` with the row id and the reason, separated by a tab. The run fails if
there are more than two waivers or one has no reason.

Settings
~~~~~~~~

================= ============================ ==========================================
Variable          Default                      Use
================= ============================ ==========================================
MUTANT_UNITS      every unit                   units to draw or run
MUTANT_TABLE      ``dv/mutants/mutants.tsv``   table to draw into or run
MUTANT_WAIVERS    ``dv/mutants/waivers.tsv``   waivers
MUTANT_DIR        ``build/mutants``            copies, logs and verdicts
MUTANT_JOBS       number of cores              rows run at once, never above the cores
MUTANT_SEED       ``jujube``                   key of the shuffle
CONTROL_COUNT     15                           control rows added by a draw
DATA_COUNT        15                           data rows added by a draw
TEST_TIMEOUT      900                          wall-clock limit of a test, in seconds
================= ============================ ==========================================
