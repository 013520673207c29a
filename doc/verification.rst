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
below 24,000 cycles and its regions take less than 112 KiB. The estimate is the dense cycle count, doubled for
forced mode W (the fetch bound of a layer that does not hold its weights) and multiplied by the slice
positions of the streamed operand for forced high-first order. The regions of one job never overlap, so the
fences that the test sets only add order. The memory port of each instance draws its latency, readiness and
interleaving again for every job.

Two in five layers with SPEC_EN 1 also get ReLU and no table. Half the layers that allow speculation
(SPEC_EN 1, no table, ReLU or max pooling, conv or matrix multiply) get biases 4 to 16 times the spread of
their sums below zero, so that ReLU can drop whole groups.

After each job every stored beat is compared with the model, and so are the mode counters (see Mode
counters). A mismatch prints the first output word that differs, with its layer. At the end the test adds up
TILES_MODE_W, TILES_HIGH_FIRST and GROUPS_DROPPED of every finished job and counts the layers that force
mode W in merged order with weights that fit the weight buffer, and it fails when any of the four is 0.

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
The model counts the held patch and the held weights where the specification says they are used, so a
mode A super-tile in merged order counts the activation words of one array tile when its patch fits, and a
mode W super-tile in merged order the weight words of one array tile when ``64 * W * K <= 4096``. The
specification leaves only the tile shape of a layer and the issue order of super-tiles to the design, so
the model tries every tile shape of each layer and four issue orders for each job, and the registers must
match one of these combinations exactly. On a mismatch the testbench prints the nearest one. Depthwise
layers must run in mode A and merged order, and an INT4 streamed operand in merged order. An elementwise
add layer must add nothing to the TILES registers, SKIP_ACT, SKIP_WGT or GROUPS_DROPPED, which the model
checks on every job and ``check_mode_counts`` once more on the add layers of the ``top_modes_types_*``
tests. The ``top_modes_*`` tests force each mode and order, run auto on layers whose sparsity changes
between super-tiles, and check the high-first cycle bound of the specification.

What is not checked yet:

- SKIP_ACT is not modelled for depthwise layers, so it is not compared for a job that holds one.
- The MONITOR registers are compared only when the last layer of the job runs on the array, because the
  specification does not say what an elementwise add layer leaves in them.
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
case has one.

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
       -30,000,000, so 6 of the 8 tiles drop whole. A third layer has a 16x16x32 input, so a pass holds two
       blocks, and the biases of the second, so 10 of its 16 tiles drop whole. Each layer runs with SPEC_EN 1
       and 0.
     - the model's count, at least 256, 384 and 640
   * - ``top_spec_errors``
     - A 16x16x32 input, 3x3 kernel to 32 channels, with inputs of rows 0 to 4 small, so output rows 0 to 3
       drop and every tile of the upper blocks drops a part of its groups. After a clean run an abort lands
       half a tile after the first high-first tile is counted, a watchdog expiry three quarters of a tile
       after it, and accumulator bit flips start a quarter of a tile after it. A clean run follows each.
     - the model's count, at least 128
   * - ``top_spec_hold``
     - A 5x12x192 input of INT16 activations, 1x1 kernel of INT16 weights to 40 channels, INT16 outputs,
       ReLU, mode A, with the extremes -32768 and 32767 in pixel 0. Weights lie in [-40, 40]. Channels 8 to
       15 and 24 to 31 have bias -300,000,000, below ``-(P + R)`` with ``M + |b|`` under 2^31, so their
       tiles drop whole while the others stay, and the lower passes of 576 dense cycles a tile make
       predicted tiles wait, and waiting tiles alternate with tiles that do not wait. The layer runs with
       SPEC_EN 1 and 0.
     - the model's count, at least 120

``top_spec_cycles`` prints both JOB_CYCLES figures of each layer in a ``PERF`` line, beside the cycles that
the lower passes of its dropped tiles take on dense operands. The testbench works these out from the dense
count of the specification, 32 * B * K cycles a mode A tile, of which the lower passes take (N - 1) / N for
a streamed operand of N slice positions (1,152 cycles a tile of the 8x16x128 layers and 288 of the 16x16x32
layer). The test fails unless each layer is faster with SPEC_EN 1, and unless the second layer, which drops
two more tiles whole, saves more cycles than the first. The specification lets a tile whose groups all drop
end before its lower passes are complete, so the test asks for no figure beyond these.

Speculation is always built. The unit benches ``tb_acc`` and ``tb_pe_array`` run every test with it,
so the tests that only repeated a scenario on a bench with speculation built were folded into the tests of
the same scenario: ``acc_spec_built_hf``, ``_w``, ``_hf_w`` and ``_abort`` into ``acc_high_first``,
``acc_mixed_w``, ``acc_high_first_w`` and ``acc_abort_hf``, and ``pe_spec_high_first`` and
``pe_spec_pairings`` into ``pe_high_first`` and ``pe_pairings``.

``acc_owed_hf`` runs the high-first scenario of ``tb_acc`` with every magnitude sum set 400 cycles after
the one before, so merged tiles end before their sets arrive, and it fails unless a high-first beat is
held while sets are owed to ended tiles. The bench forwards no biases, so it checks the wait and the
outputs but not the bound that the tile reads.

``top_spec_hold`` took its shape from the 1x1 INT16 layer of ``top_spec_relu_a`` that hung while the
sequencer let a waiting tile go on an earlier tile's decision. With 24 input channels, as in that layer,
the test failed with wrong outputs on that form of the sequencer and passes on the fixed one. Tiles of 24
channels no longer wait (72 lower-pass cycles), so the test now has 192 channels, and there every earlier
tile is decided before the next one ends its top pass. It runs the wait, but it no longer reaches the case
that hung, and passes on the earlier form too. No test is known to reach that case now.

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
