Jujube-NPU verification
=======================

The design is checked by unit testbenches for the hardest units, by one top-level testbench that runs two
instances on one memory model, by a reference model, and by mutants planted in copies of the RTL. Every test
is a line of ``dv/tests.list`` and passes only when the simulator exits with 0 and its log ends with
``TEST PASSED <name>``. Expected values come from the reference model or from models written in the
testbenches from the specification, never from the design.

Top-level testbench
-------------------

``tb_top`` (``dv/tb``) places two ``jnp_top`` instances (INSTANCE_ID 1 and 2). Each has an AXI4-Lite host
with random backpressure and random AW and W order, and an AXI4 port model. The two port models share one
sparse byte memory. A port model applies random latency (or a fixed 300 cycles), reorders responses across
IDs and interleaves read data, backpressures every channel, and answers SLVERR or DECERR on chosen windows.
It also checks the protocol (4 KiB boundaries, burst lengths, beat size, ID range and reuse, W only after
AW, WLAST), that every burst completes exactly once, and that no AW and no W beat with a nonzero WSTRB
arrives after the instance's job was reported failed. A cycle watchdog ends every test.

The reference model (``dv/model``, C99 through DPI-C) keeps its own memory and scratchpad images and
computes each job from its descriptors: validation, transfers, the four layer types, every precision
pairing and every post-processing step. ``dv/python/check_model.py`` compares its int32 accumulators with
NumPy, and with onnxruntime's ConvInteger and MatMulInteger where the operands fit 8 bits. It runs first in
``make test``.

Tests and results
-----------------

``make test`` on 8 cores took about 290 s of wall time for 67 simulation tests, most of it in the top-level
tests.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - What they check
   * - common library
     - ``common_*``
     - SECDED codes (every single-bit error, many double-bit errors, poison), FIFOs, RAM wrappers
   * - registers, command processor
     - ``regs``, ``cmd``
     - every register, races, doorbell and abort rules, phases and fences, every validation sub-code,
       watchdog, head after success and failure
   * - DMA
     - ``dma_*``
     - random unaligned 4-D loads and stores with stalls, 40-byte rows, flush with reads and writes in
       flight, error responses, bandwidth
   * - scratchpad
     - ``spad_*``
     - initialization from random contents, arbitration and fairness, read-modify-write hazards, SECDED,
       scrubber and poison, reset in mid-traffic
   * - feed
     - ``recoder``, ``feed``, ``feed_perf``, ``feed_sparse``
     - recoding of every INT4 and INT8 value, sequencer and distribution network against direct
       convolution, monitor counts and estimates
   * - PE array, accumulators, post-processor
     - ``pe_*``, ``acc_*``, ``vpu``
     - every precision pairing, depthwise lanes, wrap-around and residue lanes, bypass and SRAM paths,
       residue and ECC errors, requantization corners, elementwise add
   * - top level
     - ``top_*``
     - registers after reset and in the first cycle after it, a run from a random initial state, jobs and
       rings, two instances at once, reset in mid-traffic, every layer type and precision pairing,
       post-processing, transfer patterns, every error code with its drain, head and recovery, the
       performance targets

.. list-table::
   :header-rows: 1

   * - Target (specification)
     - Measured
     - Test
   * - MAC utilization of the dense INT8 3x3 conv 56x56x64 to 64, at least 85%
     - 99.9% (226,073 cycles)
     - ``make test T=top_perf_conv``
   * - same layer with half the activation slices zero, at most 65% of the dense cycles
     - 53.7%
     - ``make test T=top_perf_conv``
   * - DMA read from a 300-cycle memory, at least 10 GB/s
     - 12.5 GB/s (top level), 12.3 GB/s (unit)
     - ``make test T=top_perf_dma_read``, ``make test T=dma_bandwidth``
   * - detection of an error to STATE FAILED, at most 2,000 cycles
     - 459 cycles at most (abort with reads outstanding)
     - ``make test T=top_err_abort`` and the other ``top_err_*`` tests

What is not checked yet:

- SKIP_ACT is modelled for convolution and matrix multiply only, and SKIP_WGT, ERR_CODE.LATER and the
  MONITOR registers are not checked at the top level.
- RESIDUE cannot be injected at the top level. It is checked in the accumulator and PE unit tests only.
- After a failed job the testbench checks only that nothing was written after the failure.
- The backdoor tasks do not work in Verilator builds, so the testbench compiles there but the error tests
  that flip RAM bits cannot run. Line and branch coverage, formal proofs, synthesis and layout have not been
  run.

Test plan for parts not built
-----------------------------

These cases wait for the features they test. Each becomes a top-level test, checked bit for bit against the
reference model, when its feature lands.

- Speculation with ReLU where a positive bias flips the decision: top-pass partial -4000, remaining bound
  3000, bias +2000. The group must not be dropped.
- Speculation whose bias wraps: INT8 1x1 layer, one input channel, activation 5, weight -20, multiplier 1,
  shift 0, bias -2,147,483,600, ReLU. The full sum plus bias wraps to a large positive value, so the low
  slice must not be dropped and the output is 127.
- Max pooling where the speculation bound of two outputs of one window ties.
- The same conv and matmul layers with SKIP_MODE forced to A, forced to W and auto, all bit-exact, and a
  weight-sparse layer whose forced mode W runs below the dense cycle count.
- INT4 x INT4 with half the activation slices zero below the dense cycle count, and INT16 x INT8 in
  high-first order within a stated margin of merged order.
- Cycle counts of a 1x1 conv with K = 64 at INT8 and of depthwise 3x3 against the budgets.
- A watchdog expiry followed by an accumulator double-bit error, setting FAULT_STATUS.ACC_DED.
- A residue mismatch injected at the top level (a forced PE fault), ending the job with RESIDUE.
- Pooling layers (max and average, 2x2 and 3x3, stride 1 and 2) once the pooling stage exists.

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
- the old text is looked up at its line, or else as the line holding it that is nearest to the recorded one,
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

Results
~~~~~~~

The 30 rows drawn on the current RTL gave 28 killed and 2 waived. The waived rows (m21 and m24) change the
sign of a term of the sequencer's tile address. They are equivalent by reasoning, because the term's only
use is the 15-bit word address and the change adds a multiple of 2^16 words, but no equivalence proof was
run.
