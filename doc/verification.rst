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
- Line and branch coverage has been measured over a part of the suite only, and formal proofs and layout
  have not been run.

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

CI runs every test in the simulator. The testbenches also run under Verilator 5.052, because the
simulator counts no line or branch coverage. ``make test SIM=verilator`` builds each test top once, with
timing, assertions and the bound checkers, the macro models and the C reference model through DPI-C, and
runs all selected tests of that top on the one binary, selected by their plusargs. The ``+one_instance``
lines of ``tb_top`` share a second build with ``INSTANCES`` set to 1, because every clocked process of the
idle second instance is evaluated in every cycle as well. The pass rule is the same.

Verilator translates a top with split output (``--output-split 20000 --output-split-cfuncs 2000``), and
the makefile it writes then compiles the model through a ``build.mk`` beside it, which sets the
optimization of each file. Model code is compiled at ``-O1`` and the code that runs once at start at
``-O0``. Testbench processes with timing controls become C++ coroutines, which no split can cut (the main
test process of ``tb_top`` is one function of about 170,000 lines, and that of the scratchpad bench one of
about 33 MB of C++), so every file that holds one is compiled at ``-O0`` and without the precompiled
header, whose flags are those of the other files. ``tb_top`` compiles with four jobs and the unit benches
with two (``VERILATOR_JOBS``). A ``+random_init`` line adds ``+verilator+rand+reset+2``, which draws every variable without an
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
- Verilator 5.052 keeps the first of two nonblocking writes to one variable in one time step when the
  process has waited on a clock edge in between (the IEEE 1800 rule keeps the last). A bench that drops a
  valid after each word and raises it again for the next one in the same time step therefore lost most
  words, which is why ``monitor_choice`` reached the watchdog under Verilator alone. The monitor bench now
  drops valid only in a cycle that carries no word. Other benches may hold the same pattern, where it
  thins the stimulus without failing a test.

``make coverage`` builds the tests with ``--coverage-line --coverage-user`` (no toggle coverage) in
``build/verilator/coverage/``, runs them, merges the data with ``verilator_coverage`` and prints line and
branch coverage per unit of ``rtl/``. A line point is one of Verilator's blocks or case items, and a branch
point is one arm of an ``if``. A point is hit when any instance hit it. The checkers (``rtl/sva``) and the
macro models are left out. The target fails when the lines or the branches left after the exclusions fall
below 90% (``COVERAGE_MINIMUM``), when a cover point is not hit, when an exclusion matches no point, when a
test fails that is not a known failure, and when any other test wrote no coverage data. ``T`` selects a
part of the suite as for ``make test``.

Without ``T`` the target runs ``COVERAGE_TESTS``, the 91 unit tests of ``dv/tests.list``, and CI runs it.
The top-level tests are left out of CI because of their cost under Verilator (see CI time below).
``make coverage-full`` runs the whole suite and is not part of CI.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.list`` with its reason. A line names a file or a
folder of ``rtl/`` and either a text, which excludes every point on a line that holds it, or a function,
which excludes its whole body. The list holds two kinds:

- Points on a line with ``return``. Verilator 5.052 counts no case arm or ``if`` arm that returns from a
  function. In a small test a function called 12 times counted its body 12 times and each of its three
  case arms 0 times.
- The functions of the RAM wrappers that pick the macro shape. They are constant functions and run only
  at elaboration.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in ``rtl/sva/jnp_cover_sva.sv``, bound into the
command processor, the monitor, the PE array, the speculation logic of the accumulator unit and the
scratchpad. They are compiled into ``tb_top`` and into the unit benches of those units, so the CI run of
``make coverage`` checks them. The checkers of the command processor and the register file hold four
more (``c_flush``, ``c_success``, ``c_doorbell`` and ``c_abort``).

.. list-table::
   :header-rows: 1

   * - Cover points
     - Hit when
   * - ``c_layer_conv``, ``c_layer_dwconv``, ``c_layer_matmul``, ``c_layer_eltwise``
     - a layer of that type starts
   * - ``c_skip_auto``, ``c_skip_act``, ``c_skip_wgt``, ``c_order_auto``, ``c_order_merged``,
       ``c_order_high_first``, ``c_pool_none``, ``c_pool_max``, ``c_pool_avg``, ``c_spec_on``
     - a layer starts with that SKIP_MODE, SLICE_ORDER or POOL_MODE, or with SPEC_EN set
   * - ``c_int4_x_int4`` to ``c_int16_x_int16`` (nine)
     - a layer starts with that pairing of activation and weight precision
   * - ``c_job_success``, ``c_err_desc_invalid``, ``c_err_axi_read``, ``c_err_axi_write``,
       ``c_err_spad_ded``, ``c_err_acc_ded``, ``c_err_residue``, ``c_err_watchdog``, ``c_err_aborted``
     - a job ends without an error or with that ERR_CODE.CODE
   * - ``c_err_later``
     - a failed job reports ERR_CODE.LATER above 0
   * - ``c_choice_mode_a``, ``c_choice_mode_w``, ``c_choice_high_first``, ``c_choice_switch``
     - the monitor's choice for a super-tile is taken in mode A, in mode W, in high-first order, and in
       a mode other than the one before it in the same layer
   * - ``c_decision_wait``, ``c_zero_beat``
     - the PE array waits for a speculation decision, and drains a dropped group as zeros
   * - ``c_group_dropped``, ``c_tile_dropped``, ``c_bias_wait``
     - a decision drops some groups of a tile, drops the whole tile, and a tile waits for its bias window
   * - ``c_sums_full``
     - three ended tiles owe their magnitude sum sets, so the next tile is held
   * - ``c_high_first_owed``
     - a high-first tile reaches the head of the accumulator unit while a tile that has ended still owes its
       magnitude sum set, waits, and is then taken unchanged
   * - ``c_spad_corrected``, ``c_spad_ded``, ``c_spad_scrub``
     - the scratchpad corrects a single-bit error, reports a double-bit error, and scrubs a word

Results
~~~~~~~

The last run was made piecewise on a machine loaded 35 to 45 processes deep, and no single
``make coverage`` command covered it. The unit tests ran with ``make test SIM=verilator COVERAGE=1
TEST_DIR=build/verilator/coverage/test VERILATOR_DIR=build/verilator/coverage`` on the coverage builds of
the target. The top-level tests ran one by one on a coverage build of ``tb_top`` with both instances, also
for the ``+one_instance`` lines, because the one-instance build could not be compiled in the time. The data
was merged with ``verilator_coverage --write`` and read by ``tools/coverage_summary.py`` with the target's
exclusions and minimum. Every unit test that ran under Verilator passed, and those that did not run are
listed in ``dv/xfail_verilator.list`` with the reason. Of the 41 top-level tests run, 36 passed, ``top_modes_wgt_sparse`` failed as in
``dv/xfail.list``, and four failed as listed in ``dv/xfail_verilator.list``. The other top-level tests were
not run, ``top_perf_*``, ``top_pool_int*``, ``top_random_ring_*`` and the random speculation tests among
them.

The merged data of the unit tests and the 41 top-level tests gave the figures below, after 85 points
were excluded. The unit tests alone gave 1,240 of 1,263 lines (98.2%) and 1,806 of 1,848 branches (97.7%).

======= ===================== =====================
Unit    Lines hit             Branches hit
======= ===================== =====================
acc     142 of 146 (97.3%)    246 of 250 (98.4%)
cmd     136 of 136 (100.0%)   147 of 150 (98.0%)
common  57 of 57 (100.0%)     76 of 76 (100.0%)
dist    116 of 117 (99.1%)    217 of 218 (99.5%)
dma     102 of 102 (100.0%)   174 of 174 (100.0%)
monitor 65 of 68 (95.6%)      94 of 94 (100.0%)
pe      118 of 118 (100.0%)   144 of 144 (100.0%)
recoder 23 of 23 (100.0%)     24 of 24 (100.0%)
regs    69 of 69 (100.0%)     58 of 58 (100.0%)
seq     107 of 118 (90.7%)    226 of 242 (93.4%)
spad    87 of 87 (100.0%)     74 of 74 (100.0%)
vpu     222 of 222 (100.0%)   343 of 344 (99.7%)
all     1244 of 1263 (98.5%)  1823 of 1848 (98.6%)
======= ===================== =====================

Verilator gives ``jnp_top`` no points, because it holds only instances and wiring. Of the 44 cover points
of that data 42 were hit. ``c_high_first_owed`` is listed in ``dv/coverage_exclusions.list`` as not hit,
since no test is known to reach that case, and ``c_sums_full`` was not hit by the tests run, so the target
reports it and fails. The compile of ``tb_acc_spec`` was stopped by the kernel for lack of memory, so the
``acc_spec_*`` tests, the likeliest to hit it, did not run. Without the top-level tests ``c_bias_wait``,
``c_group_dropped`` and ``c_tile_dropped`` were not hit either, for the same reason. The CI form of the
target has therefore not yet passed as a whole.

Build and run time
~~~~~~~~~~~~~~~~~~

We measured on a machine loaded 35 to 45 processes deep, so wall times are two to four times the CPU
times:

- The coverage build of ``tb_top`` with both instances is 376 MB of C++ in 662 files. Translation took
  6.6 minutes (340 s of CPU), and the compile 33.5 minutes with three jobs and 30 minutes of CPU. The
  largest file, the main test process, compiled in 2.5 minutes at ``-O0``.
- On that build the 36 top-level tests that passed ran 420,720 cycles in 2,244 s of CPU, 188 cycles per
  CPU second with the writing of the coverage data included.
- A profile of ``top_layer_post`` (a ``+one_instance`` test) on that build gave 68% of the CPU time to the
  PE model, 5% to the PE array, 17% to the rest of the design and the testbench, 2.5% to assertion
  sampling and less than 1% to the coroutines of the testbench. The idle second instance took 38% of the
  time against 36% for the one under test, which is why the ``+one_instance`` lines now have a build of
  their own. Its speed was not measured.
- On the post-processor bench (``make test SIM=verilator T=vpu``) ``-O0`` took 103 s of CPU to build and
  12.5 s to run, and ``-O1`` took 116 s and 6.0 s. ``-O1`` pays back its build time on any test of more
  than a few seconds, so it is the default. ``-O2`` was not tried.
- The feed and accumulator benches had a main test process of 230 MB and 250 MB of C++, because
  Verilator inlines every task call. With their large tasks marked ``no_inline_task`` they are 15 MB and
  16 MB in all, and the feed bench compiled in 106 s of CPU.
- The unit benches of ``COVERAGE_TESTS`` translate to about 585 MB of C++, 359 MB of it in the two PE
  benches, and their tests took 347 s of CPU for the 75 that had run.

CI time. Scaling the ``tb_top`` compile (about 5 s of CPU per MB of C++), ``make coverage`` should take
about 60 minutes of CPU, some 10 minutes on 8 cores and 30 to 35 minutes on 2. This is an estimate, since
the target has not been run whole on an idle machine. The top-level tests cannot join it: the suite's
top-level tests run about 4 million cycles, which at 188 cycles per CPU second is about 6 hours of CPU on
the two-instance build and about half that on the one-instance build, besides 30 minutes of CPU for each
build of ``tb_top``. We therefore propose to keep ``make coverage`` over the unit benches in CI and to run
``make coverage-full`` apart from CI, for example once a night.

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
