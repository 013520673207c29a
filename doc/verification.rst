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

A test that drives only the first instance carries ``+one_instance`` in ``dv/tests.list`` and is built
with ``INSTANCES`` set to 1, which takes about a third of the CPU time. In such a build every access to the
second instance stops the test. The half-zero test compares its cycles with the MAC-bound minimum of the
dense layer (``PERF_MACS`` / 512) rather than with a dense run of its own, which is a stricter check.
``make test`` starts the longest tests first (``FIRST_TESTS`` in the Makefile).

The reference model (``dv/model``, C99 through DPI-C) keeps its own memory and scratchpad images and
computes each job from its descriptors: validation, transfers, the four layer types, every precision
pairing and every post-processing step, pooling included. ``dv/python/check_model.py`` compares its int32
accumulators with NumPy, and with onnxruntime's ConvInteger and MatMulInteger where the operands fit 8 bits.
It also compares the model's output words with a NumPy implementation of the post-processing, whose pooling
works on sliding-window views rather than loops. It runs first in ``make test`` (``make model-check``).

The model's validation accepts pooled layers as the design does (``JNP_POOLING_BUILT`` in ``jnp_model.c``
and ``POOLING_BUILT`` in ``tb_layer_pkg.sv`` are 1, like ``POOLING_BUILT`` in ``jnp_cmd_check.sv``).
``check_model.py`` also runs the validation cases with the refusal switched on at run time.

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
     - ``recoder``, ``feed``, ``feed_perf``, ``feed_sparse``, ``feed_drop``
     - recoding of every INT4 and INT8 value, sequencer and distribution network against direct
       convolution, monitor counts and estimates, magnitude sums held by a random ready, and the early
       end of high-first tiles decided as dropped at random times
   * - PE array, accumulators, post-processor
     - ``pe_*``, ``acc_*``, ``vpu``
     - every precision pairing, depthwise lanes, wrap-around and residue lanes, bypass and SRAM paths,
       residue and ECC errors, requantization corners, elementwise add
   * - pooling
     - ``top_pool_int4``, ``top_pool_int8``, ``top_pool_int16``, ``top_pool_types``, ``top_layer_pool``
     - max and average pooling, 2x2 and 3x3, stride 1 and 2, at each output precision on a 23x19 output of 37
       channels with padding, pooled depthwise and matrix multiply layers, average windows that tie, pooled
       layers in forced mode W and high-first order, and a pooled output read by the next layer of the job, on
       both instances
   * - random ring
     - ``top_random_ring_s1`` to ``_s3``
     - jobs of one to four random layers on both instances at once, with random memory latency, reordering
       and backpressure, each checked against the model
   * - errors and recovery
     - ``top_err_residue``, ``top_err_watchdog_acc``, ``top_err_later``
     - a residue mismatch from a product forced wrong for one cycle in PE 0, on one instance while the other
       runs, a watchdog expiry followed one cycle later by an accumulator double-bit error, and two scrubber
       findings in one job (ERR_CODE.LATER of 1). The accumulator error tests force the ready of the output
       beats low on every other cycle of a window, so tiles wait in the accumulator SRAM while its bits are
       flipped.
   * - skip mode, slice order, monitor
     - ``top_modes_*``
     - every layer type under SKIP_MODE A, W and auto in merged and high-first order, every precision pairing
       in each mode, INT16 extremes, streamed operands of zero slices only, a change of mode inside a layer,
       mode W on a weight-sparse layer and on a matrix multiply with K = 16 and N = 64, cycle counts of sparse
       INT4 and of high-first INT16 x INT8 layers, an abort and a double-bit error in a high-first tile, and
       the MONITOR registers against a model of the monitor
   * - speculation cases
     - ``top_spec_review``, ``top_spec_bias_wrap``, ``top_spec_pool_tie``, ``top_spec_cycles``,
       ``top_spec_errors``
     - the design-review case and its tie, a bias that wraps, max-pooling bounds that tie in mode W and the
       same data in mode A, the cycles saved by dropped groups, and an abort, a watchdog expiry and an
       accumulator double-bit error inside a speculative tile (see Speculation cases below)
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
     - ``make test T=top_perf_conv_half_zero``
   * - DMA read from a 300-cycle memory, at least 10 GB/s
     - 12.5 GB/s (top level), 12.3 GB/s (unit)
     - ``make test T=top_perf_dma_read``, ``make test T=dma_bandwidth``
   * - detection of an error to STATE FAILED, at most 2,000 cycles
     - 459 cycles at most (abort with reads outstanding)
     - ``make test T=top_err_abort`` and the other ``top_err_*`` tests

Random ring test
~~~~~~~~~~~~~~~~

Each seed (101, 202 and 303) gives each instance a ring of 3 to 12 entries and runs jobs on both instances at
once until 100,000 cycles have passed. A job holds one to four layers, drawn from everything that validation
accepts:

- the four layer types, kernels of 1 to 7 on each axis, stride 1 or 2 and any padding below the kernel size,
- inputs of up to 24x24 pixels (or rows of up to 120 pixels) with 1 to 80 channels, in all 27 precision
  pairings,
- bias, ReLU and the table, with scaled, unit or random requantization entries, and pooling,
- SKIP_MODE and SLICE_ORDER 0 to 2, SPEC_EN and the three fence bits.

A layer reads fresh operands, the output region of the previous layer, or the previous layer's stored output
loaded back from memory behind FENCE_LOAD_AFTER_STORE. A layer is drawn again until its estimated compute is
below 24,000 cycles and its regions take less than 112 KiB. The regions of one job never overlap, so the
fences that the test sets only add order. The memory port of each instance draws its latency, readiness and
interleaving again for every job.

After each job every stored beat is compared with the model, and so is SKIP_ACT when every layer of the job
is a convolution or matrix multiply. A mismatch prints the first output word that differs, with its layer.

A seed simulates 104,000 to 117,000 cycles and runs 50 to 65 layers. Seed 101 took 176 s of wall time while
the machine was loaded about six times over its 8 cores (``make test T=top_random_ring_s1``). Its time on an
idle machine has not been measured.

Checks after a failed job
~~~~~~~~~~~~~~~~~~~~~~~~~

Every failed job of a top-level test goes through the same checks once its interrupt has risen:

- STATE reads FAILED, RING_HEAD is the job's tail and IRQ_STATUS.DONE is clear.
- ``irq`` equals ``|(IRQ_STATUS & IRQ_ENABLE)`` and ``fault`` equals ``|FAULT_STATUS``, before and after the
  testbench clears the job's interrupt.
- Every unit is idle at the interrupt and 256 cycles later. The specification has no idle flag per unit, so
  the testbench reads the idle outputs of the top's ``ctl_if`` (sequencer, monitor, distribution network,
  PE array, accumulators, post-processor) and ``dma_if`` instances.
- In those 256 cycles no AR or AW is issued, no burst is outstanding, and STATUS, ERR_CODE, ERR_ADDR,
  RING_HEAD, JOB_CYCLES, SKIP_ACT, SKIP_WGT, the TILES registers, GROUPS_DROPPED and the MONITOR registers
  keep their values.
- ERR_CODE.LATER is 0 after a job that failed on a descriptor, a watchdog expiry or an abort with no other
  error, and it is the value the test expects where it sets one.

Mode counters
~~~~~~~~~~~~~

Every finished job has its TILES, SKIP and MONITOR registers compared with the reference model, which
applies the monitor's choice rule of the specification to its own zero-slice counts for each super-tile.
The specification leaves the tile shape of a layer and the issue order of super-tiles to the design, so the
model tries every tile shape of each layer, four issue orders and the held patch on and off for each job,
and the registers must match one of these combinations exactly. On a mismatch the testbench prints the
nearest one. Depthwise layers must run in mode A and merged order, and an INT4 streamed operand in merged
order. The ``top_modes_*`` tests force each mode and order, run auto on layers whose sparsity changes
between super-tiles, and check the high-first cycle bound of the specification.

What is not checked yet:

- SKIP_ACT is modelled for convolution and matrix multiply only.
- The specification does not say whether elementwise add tiles count in the TILES registers, so an add
  layer may add the same count to TILES_MODE_A and TILES_MERGED.
- GROUPS_DROPPED is compared with the model's count for every job. Where the model drops a group,
  SKIP_ACT and SKIP_WGT are only checked to lie in the range the specification gives, because they depend
  on when the decision reaches the PEs.
- The random speculation tests (``top_spec_relu_a``, ``_w``, ``_auto`` and ``top_spec_pool_a``, ``_w``,
  ``_auto``) run 18 layers each, every precision pairing twice, conv and matrix multiply, each layer once
  with SPEC_EN 1 and once with SPEC_EN 0 on the same data. Both runs must match the model and each other,
  and at least four layers of each test must drop groups in the model. ``make model-check`` compares the
  model's drop counts with a second implementation of the rule in NumPy on 48 random layers.
- Line and branch coverage has been measured over a part of the suite only, and layout has not been run.

Speculation cases
~~~~~~~~~~~~~~~~~

These tests give their operands element by element, so that the bounds of the specification come out as
round numbers. Each test works the bounds out with its own recoding and asserts them before the run. Every
layer runs in forced high-first order and is compared bit for bit with the model. GROUPS_DROPPED is compared
with the model's count (``jnp_spec_groups_dropped``), and the model's count with a count by hand where the
case has one. In a build without speculation (``SPEC_BUILT`` 0) GROUPS_DROPPED must read 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Groups dropped
   * - ``top_spec_review``
     - Mode A, two pixels of 16 INT8 channels to 17 channels, INT16 outputs, ReLU, multiplier 1. Pixel 0 has
       activations (-25, 7, 7) and channel 0 has weights of 125 on these channels and bias +2000. The top digit
       of -25 is -2, so S = 375, P = -4000 and R = 3000, and the output is 625. Channel 16 has the same
       weights with bias +1000 and drops at the tie P + b + R = 0. Pixel 1 has -41 in place of -25 (top
       digit -3), so channel 0 drops there.
     - 3
   * - ``top_spec_bias_wrap``
     - One input channel, activation 5, weight -20, bias -2,147,483,600, multiplier 1, shift 0, ReLU. M + |b|
       is above 2^31, so nothing drops and the output is 127. A second layer adds channel 16 with bias
       -2,147,480,000, which qualifies and drops.
     - 0, then 1
   * - ``top_spec_pool_tie``
     - A 9x9x16 input, 1x1 kernel to 2 channels, max pooling 2x2 at stride 2, bias +3 and -5. Channel 0 has
       weights (8, -8) and channel 1 (24, -8). In rows 0 and 1 every window holds two pixels of zeros and
       two of (-1, -1), whose P + R = 0 in mode W ties with P' - R' = 0 of the zeros. Rows 2 to 7 hold
       windows that drop only channel 1 or nothing, and row 8 and column 8 lie in no window. The same data
       runs in mode A, where only those 17 pixels may drop.
     - 15 in mode W, 17 in mode A
   * - ``top_spec_cycles``
     - An 8x16x128 input, 3x3 kernel to 64 channels, ReLU, mode A, every bias -R of its channel, so a pass
       holds eight input-channel blocks. Inputs of rows and columns 0 to 8 lie in [-8, 7], so their top digit
       is 0 and the four tiles of the left block drop whole. A second layer gives channels 32 to 63 a bias of
       -30,000,000, so 6 of the 8 tiles drop whole. Each layer runs with SPEC_EN 1 and 0.
     - the model's count, at least 256 and 384
   * - ``top_spec_errors``
     - A 16x16x32 input, 3x3 kernel to 32 channels, with inputs of rows 0 to 4 small, so output rows 0 to 3
       drop and every tile of the upper blocks drops a part of its groups. After a clean run an abort lands
       half a tile after the first high-first tile is counted, a watchdog expiry three quarters of a tile
       after it, and accumulator bit flips start a quarter of a tile after it. A clean run follows each.
     - the model's count, at least 128

``top_spec_cycles`` prints both JOB_CYCLES figures of each layer in a ``PERF`` line. With speculation built
it fails unless each layer is faster with SPEC_EN 1, and unless the second layer, which drops two more tiles
whole, saves more cycles than the first. The specification lets a tile whose groups all drop end before its
lower passes are complete, so the test asks for no figure beyond these. The cycle checks are skipped
without speculation built.

We ran the five tests with and without speculation built (``make test T="top_spec_review
top_spec_bias_wrap top_spec_pool_tie top_spec_cycles top_spec_errors"``, and once more with
``SIM_OPTS=-GSPEC_BUILT=0``), and all five pass both ways. With speculation built the first layer of
``top_spec_cycles`` takes 17,736 cycles with SPEC_EN 1 against 20,183 (12.1% fewer), and the second 16,512
against 20,179 (18.2% fewer). A 16x16x32 layer of the same kind, whose passes hold two blocks, saved no
cycles (10,425 against 10,427 with 10 of its 16 tiles dropped whole), because every decision came after
the sequencer had left the tile.

Simulators and coverage
-----------------------

CI runs every test in the simulator. The testbenches are also kept building under Verilator 5.052,
because the simulator counts no line or branch coverage. ``make test SIM=verilator`` builds each test top
once, with timing, assertions and the bound checkers, the macro models and the C reference model through
DPI-C, and runs all selected tests of that top on the one binary, selected by their plusargs. The pass rule is the
same. A ``+random_init`` line adds ``+verilator+rand+reset+2``, which draws every variable without an
initializer at random, the testbench's included, where the simulator draws only the state of ``jnp_top``.

A test that fails under Verilator alone is listed in ``dv/xfail_verilator.list`` with its reason. Verilator
runs read that list together with ``dv/xfail.list``, so a listed test that starts to pass fails the run
until its line is removed.

The Verilator build differs from the simulator's in a few points:

- Verilator stops at the first ``$error``, where the simulator counts them and fails at the end. The
  verdict is the same.
- Verilator inlines a task at each of its call sites. In Verilator builds the top-level testbench therefore
  serves its scratchpad and accumulator backdoor calls from one process per instance, a few delta cycles
  after the call and in the same time step. The simulator keeps the direct calls. The most used tasks of
  ``tb_lib.svh`` are also marked ``no_inline_task``, which cuts the main test process from about 229,000
  to 83,000 lines of C++. Those tasks read testbench state, which Verilator reports as IMPURE, so the
  warning is switched off for simulation builds.
- The RAM wrappers' backdoor (``rtl/common/jnp_ram_backdoor.svh``) runs in both. Its tile chain names every
  path from ``g_map`` down, because Verilator 5.052 crashes on a shorter path from a function in a
  generate block.

``make coverage`` builds the tests with ``--coverage-line --coverage-user`` (no toggle coverage), runs them,
merges the data with ``verilator_coverage`` and prints line and branch coverage per unit of ``rtl/``. A line
point is one of Verilator's blocks or case items, and a branch point is one arm of an ``if``. A point is hit
when any instance hit it. The checkers (``rtl/sva``) and the macro models are left out. A test that fails
is named in the test summary above the table. A known failure stops before it writes coverage data and is
named as such, and any other test without coverage data fails the target. ``T`` selects a part of the suite
as for ``make test``.

Under Verilator we have run a part of the suite so far. ``make test SIM=verilator T="common_secded
common_queue regs cmd recoder"`` passed ``common_secded``, ``common_queue`` and ``regs``, and ``cmd`` and
``recoder`` failed as listed in ``dv/xfail_verilator.list``. ``make coverage`` on the tests below (cmd and
recoder failed and wrote no data) printed:

====== ================= ==================
Unit   Lines hit         Branches hit
====== ================= ==================
common 36 of 60 (60.0%)  48 of 60 (80.0%)
dma    102 of 102 (100%) 173 of 174 (99.4%)
regs   70 of 70 (100%)   56 of 56 (100%)
====== ================= ==================

The command was ``make coverage T="common_secded common_queue regs cmd recoder dma_errors dma_flush
dma_random"``. The other units were not measured.

Since that run, the RAM wrapper benches and the recoder bench pass under Verilator, with
``make test SIM=verilator T="common_ram_sp common_ram_1r1w recoder"``. The RAM benches read their shape
table through a function and draw random words into a padded variable. The recoder bench drives on the
falling edge and takes handshakes on the rising edge. ``tb_feed`` and ``tb_jnp_cmd`` now pass the Verilator
front end, and their C++ had not compiled when these notes were written, so their lines in
``dv/xfail_verilator.list`` stay. The accumulator backdoor is now kept in Verilator builds as well,
and ``tb_acc`` translates, but its tests had not finished under Verilator when these notes were written, so
their lines stay.

The top-level testbench builds and runs under Verilator now. Its C++ is about 280 MB in 380 files, because
each of the 128 PEs of the two instances gets its own copy of the PE's code. With the testbench tasks kept
out of line, the largest function is the main test process of about 83,000 lines. We measured on a machine
loaded 50 to 70 processes deep:

- translation took 4.6 minutes, and the C++ compiled in 16 minutes with three jobs at ``-O0``, one file at
  a time;
- the coverage build of ``tb_top`` took 49 minutes, 15 of them in translation, because the coverage points
  make the C++ larger and Verilator grouped it into six files for its three jobs;
- one PE file compiles in 4.7 s at ``-O0`` and 6.6 s at ``-O1``, and the 229,000-line process of the
  previous build alone took 12 minutes at ``-O0``;
- the binary runs about 85 cycles a second, so a top-level test of 4,000 to 21,000 cycles takes 1 to
  4 minutes of CPU time.

On that binary ``top_regs_reset``, ``top_regs_first_cycle``, ``top_job_doorbell``, ``top_conv_int8``,
``top_err_abort``, ``top_err_load_slverr``, ``top_err_watchdog``, ``top_layer_add``, ``top_layer_matmul``,
``top_err_spad_ded``, ``top_err_residue``, ``top_reset_mid_traffic``, ``top_dual_instance`` and
``top_random_init`` passed.
The tests that flip accumulator bits (``top_err_acc_ded``, ``top_err_watchdog_acc``, ``top_ecc_correct`` and
``top_modes_high_first_errors``) have not been run since the accumulator backdoor was added to Verilator
builds. The other top-level tests have not been run under Verilator either, and all are listed in
``dv/xfail_verilator.list``.

``make coverage T="top_regs_reset top_regs_first_cycle top_job_doorbell top_conv_int8 top_err_abort
top_err_load_slverr top_err_watchdog top_layer_add top_layer_matmul top_err_spad_ded"`` ran ten tests, which
all passed, and printed the coverage below. The top-level tests reach every unit.

======= ==================== ====================
Unit    Lines hit            Branches hit
======= ==================== ====================
acc     65 of 79 (82.3%)     87 of 134 (64.9%)
cmd     115 of 139 (82.7%)   134 of 154 (87.0%)
common  42 of 91 (46.2%)     52 of 80 (65.0%)
dist    94 of 103 (91.3%)    158 of 180 (87.8%)
dma     101 of 102 (99.0%)   168 of 174 (96.6%)
monitor 59 of 64 (92.2%)     82 of 94 (87.2%)
pe      95 of 103 (92.2%)    119 of 132 (90.2%)
recoder 23 of 26 (88.5%)     26 of 26 (100%)
regs    69 of 69 (100%)      58 of 60 (96.7%)
seq     88 of 103 (85.4%)    173 of 218 (79.4%)
spad    52 of 87 (59.8%)     67 of 74 (90.5%)
vpu     198 of 209 (94.7%)   260 of 328 (79.3%)
all     1001 of 1175 (85.2%) 1384 of 1654 (83.7%)
======= ==================== ====================

These tests do not run mode W, high-first order, pooling or the accumulator error paths.

The scratchpad bench still has one process of about 300,000 lines, which had not compiled after 18 minutes.

Formal proofs
-------------

``make formal`` runs every task of the SymbiYosys jobs in ``formal/``, each under the job's own time limit
and a wall-clock limit of ``FORMAL_TIMEOUT`` (900 s) in the Makefile. Each job places one unit, or a part of
one, in a wrapper (``formal/*_formal.sv``) that drives its inputs freely, restricts them only by the rules
the neighbouring units keep, and states the properties as immediate or single-expression clocked
assertions, which is what the Yosys front end takes. Every proof starts in reset and allows a reset in any
later cycle. A property that picks one word, requester or buffer entry does so freely at the start, so the
proof holds for every choice.

A task passes only when SymbiYosys reports PASS. A failed, undecided or timed-out task, a crash or a missing
tool fails the target. A task listed in ``formal/xfail.list`` must end in a counterexample, and it then
counts as a known failure in the same way as a test in ``dv/xfail.list``.

.. list-table::
   :header-rows: 1

   * - Task
     - Design and size
     - Properties
     - Method
   * - ``jnp_fifo.depth1``, ``.depth3``, ``.depth4``
     - ``jnp_fifo``, 2-bit words, 1, 3 and 4 entries, with flush
     - a followed word leaves exactly when the words ahead of it have left, with its data, and is held
       until then; count within the depth; valid follows the count
     - abc pdr, unbounded
   * - ``jnp_skid.prove``
     - ``jnp_skid``, 2-bit words
     - as for the FIFO, and ready follows the count
     - abc pdr, unbounded
   * - ``jnp_pe_credit.prove``
     - one ``jnp_pe`` with speculation built, fed by the credit counter of the distribution network
     - credits never above ``QUEUE_DEPTH``; credits, waiting words and returns in flight add up to
       ``QUEUE_DEPTH``; no word arrives at a full queue; an idle PE owes no credit
     - abc pdr, unbounded
   * - ``jnp_spad_arb.scrub``
     - one ``jnp_spad_bank`` with its arbiter, eleven requesters
     - at most one grant, only to a requester; a scrub read waits at most 18 cycles
     - abc pdr, unbounded
   * - ``jnp_spad_arb.client``
     - as above
     - a client request waits at most 32 cycles (``MAX_WAIT`` of the bound checker)
     - smtbmc, k-induction at depth 36, unbounded
   * - ``jnp_dma.writes``
     - ``jnp_dma`` with two read and two write bursts in flight
     - no AW uses an ID still open; W beats follow AW order, with WLAST on beat AWLEN of each burst; an
       idle engine owes no W beat and waits for no B response
     - abc pdr, unbounded
   * - ``jnp_dma.reads``
     - as above
     - no AR uses an ID with beats owed; the reorder buffer never overwrites a full entry, reads or drops
       only full entries, and hands out a slot again only when it is empty; an idle engine is owed no R
       beat and its reorder buffer is empty
     - abc bmc3, depth 16
   * - ``jnp_dma.drain``
     - as above
     - AR, AW and W hold until accepted; RREADY stays high; from the cycle of the engine's own error
       report or of flush until flush falls, no AR or AW is issued and every new W beat has WSTRB zero
     - abc bmc3, depth 24
   * - ``jnp_dma.abort``
     - as above, bursts of one or two beats, no descriptor fetch, a memory that answers at once
     - after 12 cycles of flush the engine reports idle
     - abc bmc3, depth 24

The AXI memory of the DMA proof answers only IDs that it owes beats or a B response, returns up to the
burst length in beats per ID, and gives B only after the last W beat of its burst. Its responses may carry
SLVERR or DECERR at any beat, and AR, AW, W and the scratchpad may stall at will. Flush behaves as in the
command processor: once raised it stays high for at least three cycles and until the engine reports idle.
For the abort task the memory offers an owed R beat or B response in every cycle and takes every AR, AW
and W at once, and the stand-ins upstream of the read and write sides fall idle in the first cycle of a
drain (``QUIET_IN_DRAIN``).

We checked that the proofs can fail by running each job once on a copy of its RTL with a one-line fault,
and every one ended in a counterexample:

- ``jnp_fifo``: the read pointer not advanced on a pop at a count of 2;
- ``jnp_skid``: the output register loaded from the input instead of the skid register;
- ``jnp_pe``: a credit return dropped when two words wait;
- ``jnp_spad_arb``: an urgent scrub read not put ahead of the clients;
- ``jnp_dma_wr``: WSTRB not cleared in a drain (drain task), and an ID kept free when its AW is issued
  (writes task);
- ``jnp_dma_rd``: a beat read from the reorder buffer before it has landed (reads task);
- ``jnp_dma_wr``: the W beats of addressed bursts held back in a drain (abort task).

Each property is also checked in simulation by a bound checker in ``rtl/sva``, on every test:

- ``jnp_order_sva`` (``jnp_common_sva.sv``) follows one word at a time through every ``jnp_fifo`` and
  ``jnp_skid``, and ``jnp_fifo_sva`` checks the count;
- ``jnp_pe_credit_sva`` and ``a_credit_balance`` (``jnp_pe_sva.sv``) and the credit checks of
  ``jnp_dist_sva.sv``;
- ``a_one_grant``, ``a_grant_needs_req``, ``a_no_starve`` and ``a_scrub_bound`` of ``jnp_spad_sva``;
- ``jnp_dma_sva`` for IDs, W order, handshakes and the drain, ``jnp_dma_rob_sva`` for every reorder buffer
  entry and ``jnp_dma_idle_sva`` for idle (``jnp_dma_sva.sv``).

With the new checkers bound, these tests were run and passed: ``common_*``, every ``dma_*`` and ``spad_*``
test, ``pe_pairings``, ``pe_flush``, ``pe_drain_stall``, ``pe_depthwise``, ``pe_wrap``, ``pe_fault``,
``pe_rate``, ``pe_high_first``, ``pe_spec_drop``, ``pe_spec_flush``, ``acc_bypass``, ``acc_backpressure``,
``acc_mixed``, ``acc_ecc``, ``acc_high_first``, ``feed``, ``feed_sparse``, ``feed_mode_w``, ``feed_hold``,
``recoder``, ``regs``, ``cmd``, ``vpu``, ``top_err_abort``, ``top_conv_int8``, ``top_dual_instance``,
``top_reset_mid_traffic``, ``top_random_init``, ``top_err_load_slverr``, ``top_layer_add``,
``top_err_watchdog`` and ``top_modes_high_first_errors``. The rest of the suite was not run with them.

Stand-ins and sizes
~~~~~~~~~~~~~~~~~~~

Some modules are replaced in the proofs by stand-ins from ``formal/stubs``, whose outputs are free:

- the (137,128) SECDED decoder in the scratchpad bank, whose outputs never reach a grant;
- ``jnp_ram_1r1w`` in the DMA and the PE, whose read data is free, so the reorder buffer is checked by its
  addresses and the data path through it is not proven;
- the row walkers, burst splitters, load writer and store reader of the DMA, so the proofs hold for any
  bursts, beat releases and W data they could give, and say nothing about addresses, alignment or
  scratchpad traffic, which the ``dma_*`` tests check.

A stand-in takes its free values from undriven nets, which the proof flow drives with one free value a
cycle. A variable marked ``anyseq`` is read by the Yosys front end as unknown constants, one for each use,
which let a stand-in give different values of one output in the same cycle.

The bank proof rebuilds the aging counters of ``jnp_spad`` in its wrapper, because ``jnp_spad`` holds the
2,048-cycle initializer and sixteen banks, and it leaves addresses and write data at zero since they never
reach a grant. The DMA proof reads the package with ``DMA_RD_BURSTS`` and ``DMA_WR_BURSTS`` at 2, which the
Makefile writes to ``build/formal/small``. Slot numbers, the reorder buffer layout and burst lengths of up to
16 beats stay as built. The PE proof uses the sizes of the package, with the ring and queue words free.

What is not proven:

- The bound of 2,000 cycles from a detected error to STATE FAILED (Errors and recovery in the
  specification) is not proven. The abort task shows only that the DMA drains within 12 cycles of flush,
  at two bursts each way of at most two beats, with a memory that answers at once and units upstream that
  empty at once, for a flush raised within the first 12 cycles. The bound is measured in simulation (459
  cycles at most, ``top_err_abort``).
- The reads and drain tasks are bounded, at 16 and 24 cycles from reset. Within 16 cycles a burst of up to
  8 beats can be issued, answered and drained. An unbounded run (abc pdr) of the read-side properties
  reached its limit of 600 s, and runs of the drain properties were stopped after 5 minutes, both on the
  loaded machine of the run below.
- The DMA at its full 24 and 16 bursts, and the scratchpad with all sixteen banks, are not proven.

Scratchpad wait bound
~~~~~~~~~~~~~~~~~~~~~

The client task proves the specification's bound of 32 cycles by k-induction at depth 36. The wrapper
asserts a few invariants beside the bound so that the induction closes: both rotation pointers of the
arbiter are contiguous masks, every client age stays at or below 8, and the age of the watched requester
follows its wait count. Each is proven by the same run. They exist for the proof only and have no
counterpart in the bound checkers of ``rtl/sva``. The proof lets the scrubber issue a read in any cycle,
which covers every scrub interval.

The proof depends on the arbitration rule given in the Scratchpad section of the architecture notes.
Aging clients for 15 cycles, as the scrubber does, cannot meet 32 cycles in any order of the aged
requests. If nine client read-modify-writes and a scrub read all turn urgent in the same cycle, the RAM
takes three of them in every six cycles, so the last is granted 18 cycles later, at a wait of 33 cycles.
The round robin that skipped an urgent read while the write-back slot was taken failed the task with
exactly that wait, and a bound of 48 cycles failed as well. An unbounded abc pdr run of the client task,
without the invariants, reached its limit of 600 s without a result, so the task uses k-induction.

The bound checker's ``a_no_starve`` (32 cycles) has never fired in simulation. ``make test
T=spad_traffic`` measures 21 cycles at most with all ten ports on one bank.

Run time
~~~~~~~~

We ran ``make formal`` on 8 cores while other jobs kept the load average of the machine between 60 and 75.
It took 203 s of wall time and 149 s of CPU time, of which the DMA drain task took about half. On 2 cores
(``taskset -c 0,1 make formal NPROC=2``) it took 230 s of wall time and 171 s of CPU time with the load
average near 60, and an earlier run without the abort task took 654 s with the load average between 72
and 86. The time on an idle machine has not been measured. The wall time of each task in the 8-core run and the CPU
time SymbiYosys reported for it:

======================== ========== ========= ========
Task                     Result     Wall (s)  CPU (s)
======================== ========== ========= ========
``jnp_dma.writes``       PASS       95        9
``jnp_dma.reads``        PASS       142       27
``jnp_dma.drain``        PASS       199       69
``jnp_dma.abort``        PASS       78        7
``jnp_fifo.depth1``      PASS       13        0
``jnp_fifo.depth3``      PASS       19        0
``jnp_fifo.depth4``      PASS       22        1
``jnp_pe_credit.prove``  PASS       83        7
``jnp_skid.prove``       PASS       10        0
``jnp_spad_arb.scrub``   PASS       28        2
``jnp_spad_arb.client``  PASS       75        77
======================== ========== ========= ========

The client row comes from a later run of ``make formal NPROC=3``, made after the arbiter change with the
load average between 16 and 50. That run passed all eleven tasks in 210 s of wall time.

Each job has a time limit of 120 to 900 s in its ``.sby`` file.

Test plan for parts not built
-----------------------------

These cases wait for the features they test. Each becomes a top-level test, checked bit for bit against the
reference model, when its feature lands.

- Cycle counts of a 1x1 conv with K = 64 at INT8 and of depthwise 3x3 against the budgets.
- Mode W, high-first order and the monitor's choice are covered by the ``top_modes_*`` tests. The outputs
  already match, and the tests that check the tile counters, SKIP_WGT or the cycle counts of these modes are
  known failures until the modes are built (``dv/xfail.list``).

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
  the mutant,
- a survivor with a line in ``proofs.tsv`` is checked against the unmutated copy with eqy.

Each row gets one verdict:

============== ====================================================== ====================
Verdict        Meaning                                                Fails the run
============== ====================================================== ====================
killed         it built and ran, and a check, an assertion or the     no
               cycle watchdog failed
survived       every test passed, and no eqy proof passed             yes
proved         survived, and its eqy proof passed in the same run     no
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

The run ends with the lines ``mutants: K killed, P proved, S survived, W waived, N no build`` and
``mutants: G line gone, V no verdict, R rows``. The verdicts are also written to
``build/mutants/verdicts.tsv``, and each copy keeps its test logs under ``build/test/``.

Survivors
~~~~~~~~~

A survivor gets a new test that kills it, or it is proved equivalent to the original design with
eqy or mcy. At most two survivors may be waived. A waiver is a line of
``dv/mutants/waivers.tsv`` with the row id and the reason, separated by a tab. The run fails if
there are more than two waivers or one has no reason.

A proof is a line of ``dv/mutants/proofs.tsv`` with the row id and an eqy job under
``dv/mutants/eqy/``, separated by a tab. The job reads the smallest module that holds the line,
with the packages it imports, through ``read_slang``. Its ``@GOLD@`` and ``@GATE@`` stand for the
unmutated copy and the row's copy, and the script fills them in. A job that does not read the
row's file through ``@GATE@`` is refused, because it would pass without seeing the fault. eqy runs in
``build/mutants/<id>/build/eqy/``. A row becomes ``proved`` only when eqy exits 0 with a PASS
status within ``MUTANT_PROOF_TIMEOUT``. A failed, undecided or timed-out proof leaves the row a
survivor, so the run fails. A row cannot be both waived and proved, and the run fails at once if
eqy is not on the path while a selected row has a proof.

Two jobs cover the current proofs:

- ``jnp_seq_act.eqy`` proves m21 and m24. Only the low 15 bits of the tile address chain reach
  ``item_addr``, so the chain registers are split into bits and bits 15 to 23 are left unmatched.
- ``jnp_acc_intake.eqy`` proves m35. ``t1_column_mask`` differs in its top bits and is left
  unmatched. The tile queue (``jnp_fifo``) is read as a black box on both sides to keep the
  partition count near 140.

Every job uses the ``sat`` strategy with a depth of 2. We checked each job against a fault that
does reach the outputs, and eqy failed it as it should.

Settings
~~~~~~~~

====================== ============================ ==========================================
Variable               Default                      Use
====================== ============================ ==========================================
MUTANT_UNITS           every unit                   units to draw or run
MUTANT_TABLE           ``dv/mutants/mutants.tsv``   table to draw into or run
MUTANT_WAIVERS         ``dv/mutants/waivers.tsv``   waivers
MUTANT_PROOFS          ``dv/mutants/proofs.tsv``    equivalence proofs
MUTANT_PROOF_TIMEOUT   600                          wall-clock limit of a proof, in seconds
MUTANT_PROOF_JOBS      2                            partitions eqy checks at once
EQY                    ``eqy``                      equivalence checker, set in ``tools/tools.mk``
MUTANT_DIR             ``build/mutants``            copies, logs and verdicts
MUTANT_JOBS            number of cores              rows run at once, never above the cores
MUTANT_SEED            ``jujube``                   key of the shuffle
CONTROL_COUNT          15                           control rows added by a draw
DATA_COUNT             15                           data rows added by a draw
TEST_TIMEOUT           900                          wall-clock limit of a test, in seconds
====================== ============================ ==========================================

Results
~~~~~~~

The 30 rows of the first draw gave 28 killed and 2 survivors (m21 and m24). A later draw added
m31 to m46. Rows m04 and m33 were removed because rewrites of ``jnp_vpu_write.sv`` and ``jnp_monitor.sv``
took their lines away.

We ran ``dv/mutants/run.sh m21 m24 m35 m45 m46``, the rows that survive their tests:

===== ======== ========================================================================
Row   Verdict  Reason
===== ======== ========================================================================
m21   proved   eqy, ``jnp_seq_act.eqy``
m24   proved   eqy, ``jnp_seq_act.eqy``
m35   proved   eqy, ``jnp_acc_intake.eqy``
m45   waived   the word count is cut to 26 bits, and no super-tile of a valid layer reaches 2^26
m46   waived   as m45, for the numerator
===== ======== ========================================================================

A proof took 47 to 67 seconds in the last run and up to 222 seconds in an earlier one, while other
jobs kept the load average of the 8 cores between 44 and 106. Its time on an idle machine has not
been measured. The other rows were not run again after the proofs were added.

m45 and m46 differ from the design only for a word count of 2^26 or more, which eqy cannot rule
out because the count is computed inside ``jnp_monitor``. We ran eqy once on m45, with
``jnp_monitor`` placed in a scratch wrapper with flat ports, and it reported the ``denominator``
partition as unknown. That wrapper is not kept, and m46 was not run through eqy. Both rows stay
waived by reasoning. No assertion checks the 2^26 bound.
