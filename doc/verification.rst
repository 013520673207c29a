Jujube-NPU verification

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
It also checks the protocol (4 KiB boundaries, burst lengths, beat size, ID range and reuse, no W before
its AWVALID, WLAST), that every burst completes exactly once, and that no AW and no W beat with a nonzero WSTRB
arrives after the instance's job was reported failed. A cycle watchdog ends every test.

A test can also give a port orders that AXI4 allows a subordinate and the random mode never takes. The
port can raise AWREADY only after it has taken the first W beat of the burst, or all of its W beats. It can
return read beats at most one every N cycles, start the youngest ready read burst first, add a fixed delay
to every B response, give B responses a latency of their own, delay the read bursts that start in a window
of addresses, and make written bytes reach memory only when their B response is taken, so that a
load issued before that reads the old bytes. It counts the W beats taken ahead of their AW and the loads
that overlap a write whose B response is still open. Every order is off unless a test sets it, and the
random streams of the other tests are unchanged.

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

The model validates descriptors by the rules of the specification, pooled layers included, and
``check_model.py`` runs every validation case against it.

Tests and results
-----------------

The run time of ``make test`` and what it was cut to are given under Run time below.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - What they check
   * - common library
     - ``common_*``
     - SECDED codes (every single-bit error, many double-bit errors, poison), FIFOs, RAM wrappers
   * - registers, command processor
     - ``regs``, ``cmd``, ``cmd_pool_area``, ``cmd_after_last``
     - every register, races, doorbell and abort rules, phases and fences, every validation sub-code,
       watchdog, head after success and failure, a pooling buffer product that passes 2^18, and ERR_ADDR of
       an abort and a watchdog expiry after the LAST layer of one- and two-layer jobs has finished, with the
       ring wrapping after LAST
   * - DMA
     - ``dma_*``
     - random unaligned 4-D loads and stores with stalls, 40-byte rows, flush with reads and writes in
       flight, error responses, bandwidth
   * - scratchpad
     - ``spad_*``
     - initialization from random contents, arbitration and fairness, read-modify-write hazards, SECDED,
       scrubber and poison, reset in mid-traffic
   * - feed
     - ``recoder``, ``feed``, ``feed_perf``, ``feed_sparse``, ``feed_mode_w``, ``feed_high_first``,
       ``feed_mode_w_perf``, ``feed_high_first_perf``, ``feed_drop``, ``feed_drop_wait``,
       ``feed_grant_stall``
     - recoding of every INT4 and INT8 value, sequencer and distribution network against direct
       convolution, monitor counts and estimates, magnitude sums held by a random ready, held weights
       replayed for the tiles of a super-tile and for the passes of a high-first tile, the automatic mode
       choice on a layer that holds its weights and on one that does not, the early end of high-first
       tiles decided as dropped at random times, depthwise patches split over both ports with every
       super-tile's counts of each operand, and fetch grants held back for long runs with flushes on a
       waiting read
   * - PE array, accumulators, post-processor
     - ``pe_*``, ``acc_*``, ``vpu``
     - every precision pairing, depthwise lanes, wrap-around and residue lanes, bypass and SRAM paths,
       residue and ECC errors, requantization corners, elementwise add. ``acc_random_sram`` fills the
       accumulator SRAM with random words and runs mode W tiles of 39 channels and partial mode A groups
       with no error report and no correction, and ``acc_sparse_hf`` runs high-first tiles with 4 of 64 PEs
       inside the output and starts the next layer when the layer's end leaves before the last beat of its
       tile, which must still pass. ``acc_rate_hf`` requires a mode A high-first tile of 128 beats to take
       its top round in 128 cycles and its lower round in 132, and ``pe_high_first_copy_wait`` ends top
       passes while the other bank still waits to drain. For a dropped group the PE bench requires the
       top-pass partial plus the terms of one prefix of the group's lower-pass slices
   * - pooling
     - ``top_pool_int4``, ``top_pool_int8``, ``top_pool_int16``, ``top_pool_types``, ``top_layer_pool``,
       ``top_pool_narrow``
     - max and average pooling, 2x2 and 3x3, stride 1 and 2, at each output precision on a 23x19 output of 37
       channels with padding, pooled depthwise and matrix multiply layers, average windows that tie, pooled
       layers in forced mode W and high-first order, and a pooled output read by the next layer of the job, on
       both instances. A 16x4 output with zero inputs in its last four rows checks that a narrow pooled layer
       keeps blocks of 8 rows
   * - random ring
     - ``top_random_ring_s1`` to ``_s3``
     - jobs of one to four random layers on both instances at once, with random memory latency, reordering
       and backpressure, each checked against the model
   * - errors and recovery
     - ``top_err_residue``, ``top_err_watchdog_acc``, ``top_err_later``, ``top_err_addr_after_last``
     - a residue mismatch from a product forced wrong for one cycle in PE 0, on one instance while the other
       runs, a watchdog expiry followed one cycle later by an accumulator double-bit error, and two scrubber
       findings in one job (ERR_CODE.LATER of 1). An abort and a watchdog expiry of limit 700 after the LAST
       layer has finished, while the job waits for the fetches of the two entries after it, which the memory
       answers 1,500 cycles late, must name the entry after the LAST one in ERR_ADDR. The accumulator error
       tests force the ready of the output beats low on every other cycle of a window, so tiles wait in the
       accumulator SRAM while its bits are flipped.
   * - AXI orders
     - ``top_axi_aw_after_w``, ``top_axi_slow_responses``, ``top_axi_drain_youngest_first``
     - jobs behind a memory that raises AWREADY only after the first or the last W beat of a burst, a store
       SLVERR whose drain sends the W beats of addresses still held, a load SLVERR and a clean job behind read
       beats every fourth cycle, two layers ordered by FENCE_LOAD_AFTER_STORE behind B responses 1,500 cycles
       late whose bytes reach memory only with the B response, an abort with 24 reads open behind read
       beats every fourth cycle returned youngest first, and an abort of a 4,096-byte load behind a read
       latency of 2,500 cycles (``top_axi_long_latency_abort``), which must end within ``L + 786`` cycles
       with no assertion
   * - register races
     - ``top_csr_end_race``, ``top_csr_busy_writes``, ``top_csr_count_race``
     - A doorbell, an abort and a clear of IRQ_STATUS.DONE are landed on chosen cycles around the end of a
       job, each judged against the last cycle in which STATE reads BUSY, which the edge of ``irq`` gives to
       the cycle. JOB_CYCLES is checked to the cycle. RING_BASE, RING_SIZE, RING_HEAD and RING_TAIL are
       written under a running job of seven layers that wraps the ring, and the next doorbell must take the
       written base and size. WATCHDOG is turned off, raised, and lowered below and ahead of the cycles
       already run. SPAD_CE_COUNT is cleared while it counts, each clear paired with a read in the cycle it
       takes effect, and the reads must add up to the count of a run without clears. An abort written
       three, two and one cycles before the last BUSY cycle must end the job ABORTED, and one written in
       that cycle must leave it DONE.
   * - PE array flow
     - ``top_array_ring_fill``, ``top_array_drain_stall``, ``top_abort_drain``, ``top_array_layer_chain``
     - full rings with PEs that run ahead of the others, a drain held back by the output beats of the
       accumulator unit in both skip modes and in high-first order with speculation, an abort while the
       held beats back up the drain, and jobs of five layers that each read the output of the layer before
       (see PE array flow below)
   * - skip mode, slice order, monitor
     - ``top_modes_*``
     - every layer type under SKIP_MODE A, W and auto in merged and high-first order, every precision pairing
       in each mode, INT16 extremes, streamed operands of zero slices only, a change of mode inside a layer,
       mode W on a weight-sparse layer and on a matrix multiply with K = 16 and N = 64, cycle counts of sparse
       INT4 and of high-first INT16 x INT8 layers (in mode W also with speculation), an INT4 x INT4 layer of
       three input-channel blocks whose patch is not held, an abort and a double-bit error in a high-first tile, and
       the MONITOR registers against a model of the monitor. ``top_modes_w_partial_group`` runs mode W layers
       whose OUT_C is not a multiple of 8 (12, 39, 50 and 63, and a matrix multiply to 2 channels) from a
       random start state, and each must end DONE with FAULT_STATUS and ACC_CE_COUNT 0.
       The high-first checks count ``V`` of the specification's bound from the word lists, take ``A`` as the
       output words and one scrub read every 256 cycles, which leaves out the post-processor's parameter
       reads, count every high-first tile of a layer with SPEC_EN 1 as waiting, and take ``S`` as 0.
       ``top_modes_high_first_bound`` holds high-first order to the specification's bound on INT16 x INT8 1x1
       layers of 64 pixels on resident data (matrix multiply and convolution, K 16, 64 and 256, both skip
       modes), ``top_modes_high_first_port`` on a matrix multiply of the same kind in mode A with K 2,048,
       which the word port bounds and whose activations are zero with probability 4/5, and
       ``top_modes_high_first_drain`` on drain-bound layers of 32x32 and 48x48 pixels
       over 2 and 8 input channels, after a job of the layer itself that loads its operands, and the
       double-bit error of ``top_modes_high_first_errors`` hits a mode W high-first layer, whose tiles pass
       through the accumulator SRAM
   * - speculation cases
     - ``top_spec_review``, ``top_spec_bias_wrap``, ``top_spec_pool_tie``, ``top_spec_cycles``,
       ``top_spec_cycles_two_blocks``, ``top_spec_cycles_two_blocks_random``, ``top_spec_errors``
     - the design-review case and its tie, a bias that wraps, max-pooling bounds that tie in mode W and the
       same data in mode A, the cycles saved by dropped groups, and an abort, a watchdog expiry and an
       accumulator double-bit error inside a speculative tile (see Speculation cases below)
   * - top level
     - ``top_*``
     - registers after reset and in the first cycle after it, a run from a random initial state, jobs and
       rings, two instances at once, reset in mid-traffic, every layer type and precision pairing,
       post-processing, transfer patterns, every error code with its drain, head and recovery, the
       performance targets
   * - ports alone
     - ``top_ports_conv``, ``top_ports_recovery``, ``top_ports_recovery_store``
     - a 3x3 INT8 convolution job driven at the ports of one ``jnp_top`` with no reference into the
       hierarchy, every stored byte and job register against the model, every control output known from
       the first reset edge. In the two recovery tests a job that fails on a read or write SLVERR while a
       layer computes comes before it, and the convolution then runs without a reset. The same bench runs
       on the netlist in ``make gates``

.. list-table::
   :header-rows: 1

   * - Target (specification)
     - Measured
     - Test
   * - MAC utilization of the dense INT8 3x3 conv 56x56x64 to 64, at least 85%
     - 99.9% (226,094 cycles)
     - ``make test T=top_perf_conv``
   * - same layer with half the activation slices zero, at most 65% of the dense cycles
     - 55.8%
     - ``make test T=top_perf_conv_half_zero``
   * - DMA read from a 300-cycle memory, at least 10 GB/s
     - 12.5 GB/s (top level), 12.3 GB/s (unit)
     - ``make test T=top_perf_dma_read``, ``make test T=dma_bandwidth``
   * - detection of an error to STATE FAILED, at most 2,000 cycles
     - 439 cycles at most with read beats one a cycle (abort with reads outstanding); 1,538 cycles with a
       read beat every fourth cycle; 1,808 cycles with a read beat every fourth cycle and the youngest burst
       first; 2,607 cycles behind a read latency of 2,500 cycles, within ``L + 786``
     - ``make test T=top_err_abort`` and the other ``top_err_*`` tests, ``make test
       T=top_axi_slow_responses``, ``make test T=top_axi_drain_youngest_first``, ``make test
       T=top_axi_long_latency_abort``

``top_perf_vpu_add`` measures the INT8 add as the 3,072 activation words that a 32x32x64 add has beyond an
8x32x64 add, over the difference of their JOB_CYCLES. Both run on the same resident operands behind a memory
of latency 20, for six data sets, and the test fails a rate below 0.9995, the lowest that rounds to the
1.000 of the target. The differences are 3,071 to 3,075 cycles (0.999 to 1.000 beats a cycle), and one data
set misses. Without the scrubber every data set gave exactly 3,072 cycles before the post-processor steered
its writes off the banks of its coming reads.

Random ring test
~~~~~~~~~~~~~~~~

Each seed (101, 202 and 303) gives each instance a ring of 3 to 12 entries and runs jobs on both instances at
once until 40,000 cycles have passed. A job holds one to four layers, drawn from everything that validation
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

Two in five layers with SPEC_EN 1 also get ReLU, bias and no table, and SLICE_ORDER 2 where merged order was
drawn. Three in five layers that allow speculation (SPEC_EN 1, no table, ReLU or max pooling, conv or matrix
multiply) and add a bias get biases 4 to 16 times the spread of their sums below zero, so that ReLU can drop
whole groups.

After each job every stored beat is compared with the model, and so are the mode counters (see Mode
counters). A mismatch prints the first output word that differs, with its layer. At the end the test adds up
TILES_MODE_W, TILES_HIGH_FIRST and GROUPS_DROPPED of every finished job and counts the layers that force
mode W and run in merged order (SLICE_ORDER 1, SLICE_ORDER 0 with SPEC_EN 0, or INT4 weights) with weights
that fit the weight buffer, and it fails when any of the four is 0.

With the earlier budget of 100,000 cycles a seed simulated 104,000 to 117,000 cycles and ran 50 to 65
layers. With 40,000 a seed runs past the budget by up to the length of the jobs in flight. Seed 202
simulated 68,263 cycles and ran 17 layers, and its first job on instance 2 alone took 53,294 cycles. Seeds
101 and 303 had not finished when these notes were written.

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
     - One input channel, activation 5, weight -20, bias -2,147,483,600, multiplier 1, shift 0, ReLU. ``M + |b|``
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

``top_spec_cycles_two_blocks`` runs the third layer of the table above on its own: a 16x16x32 input, so a
pass holds two blocks, with the biases of the second layer, so 10 of its 16 tiles drop whole. A dropped
tile can leave out only one block of its lower pass (144 dense cycles, just above the 128 at which the
sequencer holds a tile predicted to drop), so it shows what the wait saves on short tiles. Three more data
sets of the same layer drop another 10 tiles. Their input rows 0 to 8 are zero, channels 0 to 31 have the
bias -2^29, channels 32 to 47 the bias -R, which ties in the upper output block, and channels 48 to 63 the
bias +1, so GROUPS_DROPPED is 640 by hand and in the model. Every data set is checked like the others.

``top_spec_cycles_two_blocks_random`` runs five more data sets of this kind, drawn from the seeds 3901 to
3905 with the multiplier 1 and the shift 0 on every channel. The generator is seeded again before each data
set. Each data set must drop exactly 640 groups, match the reference model and take fewer cycles with
SPEC_EN 1 than with SPEC_EN 0.

With ``make test T="top_spec_cycles top_spec_cycles_two_blocks"`` the first layer of ``top_spec_cycles``
takes 16,465 cycles with SPEC_EN 1 against 19,845 (17.0% fewer, 4,608 lower-pass cycles in its 4 dropped
tiles), and the second 14,327 against 19,855 (27.8% fewer, 6,912 lower-pass cycles in 6 tiles). The layer of
``top_spec_cycles_two_blocks`` takes 9,971 against 10,101, although the lower passes of its 10 dropped tiles
take 2,880 cycles on dense operands, because a wait costs about 107 cycles against the 153 that a dropped
tile saves and two waits of each data set are wrong. Its three data sets with zero upper rows take 9,973
against 10,110, 9,970 against 10,106 and 9,967 against 10,096 cycles.

Speculation is always built. The unit benches ``tb_acc`` and ``tb_pe_array`` run every test with it,
so the tests that only repeated a scenario on a bench with speculation built were folded into the tests of
the same scenario: ``acc_spec_built_hf``, ``_w``, ``_hf_w`` and ``_abort`` into ``acc_high_first``,
``acc_mixed_w``, ``acc_high_first_w`` and ``acc_abort_hf``, and ``pe_spec_high_first`` and
``pe_spec_pairings`` into ``pe_high_first`` and ``pe_pairings``.

``acc_owed_hf`` runs the high-first scenario of ``tb_acc`` with every magnitude sum set 400 cycles after
the one before, so merged tiles end before their sets arrive, and it fails unless a high-first beat is
held while sets are owed to ended tiles. The bench forwards no biases, so it checks the wait and the
outputs but not the bound that the tile reads. ``acc_sums_full`` spaces the sets 1,500 cycles apart, so
that three ended tiles owe their sets at once, the most the accumulator unit can owe, and fails unless it
sees such a cycle (it saw 24).

``top_spec_hold`` took its shape from the 1x1 INT16 layer of ``top_spec_relu_a`` that hung while the
sequencer let a waiting tile go on an earlier tile's decision. With 24 input channels, as in that layer,
the test failed with wrong outputs on that form of the sequencer and passes on the fixed one. Tiles of 24
channels no longer wait (72 lower-pass cycles), so the test now has 192 channels, and there every earlier
tile is decided before the next one ends its top pass. It runs the wait, but it no longer reaches the case
that hung, and passes on the earlier form too. No test is known to reach that case now.

Review and corner cases
~~~~~~~~~~~~~~~~~~~~~~~

The ``top_review_*`` tests (``dv/tests/test_review_cases.svh``) run on one instance and are compared bit for
bit with the model, mode counters included.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_review_high_first_w``
     - The design-review case of automatic high-first order in mode W, on a 16x16x32 input, 3x3 kernel to 32
       channels, INT8, ReLU, bias, SPEC_EN 1, dense activations and half the weight slices zero. The layer
       holds its weights (``64 * W * K = 1,152``), as the review's 64 to 64 layer does (2,304), so the same
       branch of ``F_W`` applies. With both fields automatic, super-tile 0 must run mode A in merged order and
       the other three mode W in merged order (2 mode A and 12 mode W tiles, none high-first, no group
       dropped). Forced mode W must give no high-first tile, and forced mode A must give high-first order to
       the 6 tiles after super-tile 0, which shows that only the mode W exclusion keeps the automatic run
       merged.
   * - ``top_review_depthwise_stride2``
     - Depthwise 3x3, stride 2, on a 48x48x64 INT8 input padded by one row at the top and one column at the
       right, to a 24x24 output. It checks values only and prints the MAC rate in a ``PERF`` line.
   * - ``top_review_scrub_busy_bank``
     - A 16x16x64 to 64 3x3 layer computes from the scratchpad with SCRUB_INTERVAL 1. Once its first tile
       has started, every 64th word of the bank of its first activation word is given a double-bit error,
       outside the layer's regions. The job must fail with SPAD_DED at one of these words. The words are
       then written back and a clean job follows.
   * - ``top_review_reset_first_access``
     - A reset of 10 cycles while at least three reads are outstanding from a 300-cycle memory, with a
       WATCHDOG write and an ID read presented in the first cycle after it. Both must be accepted at once,
       WATCHDOG must hold the written value, every other register its reset value, and a clean job must
       follow.

The corner cases of the requirements are made by these tests:

.. list-table::
   :header-rows: 1

   * - Corner case
     - Test
   * - INT16 -32768 and 32767
     - ``top_modes_precision_a``, ``_w`` and ``_auto`` (INT16 extremes layer), ``top_spec_hold``
   * - a tile whose chosen operand is entirely zero slices
     - ``top_modes_zero``
   * - an abort with reads outstanding on several IDs
     - ``top_err_abort`` (at least four reads, and the port model fails a reused ID)
   * - a double-bit error found by the scrubber in a bank the array is reading
     - ``top_review_scrub_busy_bank``. ``top_err_scrub_ded`` finds one while a job waits for its loads.
   * - depthwise convolution with stride 2 and odd padding
     - ``top_layer_depthwise`` (9x7 input, padding 1 on every side), ``top_review_depthwise_stride2``
       (padding on one side of each axis)
   * - a pooling window where the speculation bound ties
     - ``top_spec_pool_tie``
   * - each reset alone in mid-traffic
     - ``top_reset_mid_traffic`` (instance 1 reset with reads outstanding while instance 2 runs a job),
       ``top_review_reset_first_access``, ``spad_reset``
   * - an access in the first cycle after each reset ends
     - ``top_regs_first_cycle`` (after the first reset), ``top_review_reset_first_access`` (after a reset in
       mid-traffic)

With ``make test T=top_review_depthwise_stride2`` the stride 2 layer took 6,507 cycles, 9.96% of 512 MACs a
cycle (36 tiles, about 181 cycles a tile), below the 12% that the fetch of a 17x17 patch on two ports gives.
With ``make test T=top_review_high_first_w`` the review layer took 7,802 cycles with both fields automatic,
8,801 in forced mode W and 5,285 in forced mode A with automatic order. The automatic choice is the one the
specification gives, but it is 48% slower than mode A. A mode W tile has 64 channel slots whatever OUT_C
is, so a mode W super-tile of this layer costs about 2,200 cycles where ``c`` is 1,152 and ``F_W`` 576. A
run outside ``make test`` with ``+review_channels=64`` (the review's own layer) passed with 17,965 cycles
automatic, 17,713 in mode W and 20,476 in mode A. There mode W took about 4,430 cycles a super-tile against
the 2,304 of ``F_W``, within 4% of the dense mode A count ``c`` of 4,608, so half-zero weight slices gain
little in mode W on this layer.

PE array flow
~~~~~~~~~~~~~

These tests (``dv/tests/test_array_flow.svh``) exercise the flow control, the drain and the idle flag of the
PE array from the top level. They run on one instance, and every job is compared with the model, mode counters
included.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_array_ring_fill``
     - Four layers of 8x8 outputs behind a memory of one-cycle latency, each with an INT16 streamed operand.
       A mode A 3x3 conv of 32 to 16 channels has input rows that are dense, half-zero or zero, a mode W 3x3
       conv of 8 to 64 channels has INT16 weight channels that are dense, zero or half-zero, a high-first 3x3
       conv of 16 to 32 channels has dense and small rows, and a matrix multiply with K 128, INT16
       activations and INT4 weights has dense and small rows in turn. A dense INT16 ring row takes four
       products while the network sends two rows a cycle, so the rings fill, and the PEs of sparse rows run
       ahead of the others. The test prints the cycles of the first and the last layer beside their dense
       cycles.
   * - ``top_array_drain_stall``
     - A 1x1 conv of 8x8x16 to 64 channels, bound by the drain, behind a memory of latency 4 whose B
       responses come 500 cycles late. It runs in mode A and mode W merged, and in both modes in high-first
       order with SPEC_EN 1, ReLU and biases far below the sums of channels 16 to 31 and 48 to 63. The output
       beats are held as described below. Each run fails unless a beat waited in at least 200 of the held
       cycles, and each speculative run fails unless GROUPS_DROPPED is above 0.
   * - ``top_abort_drain``
     - The layer of ``top_array_drain_stall`` in mode A and mode W merged, and in mode A high-first with INT16
       activations and SPEC_EN 1. Once a tile is counted, the output beats are held until one waits and for
       200 cycles more, and ABORT is written. The hold ends 2 cycles after the write (40 in mode W). The job
       must end ABORTED and pass the checks after a failed job. The next job loads fresh weights and scaled
       requantization entries into the same regions and must end DONE with every stored byte exact.
   * - ``top_array_layer_chain``
     - Two jobs of five layers behind a memory of one-cycle latency, each layer reading the output of the
       one before: a 3x3 conv of 16 to 32 channels, a 1x1 conv to 24 channels, a high-first matrix multiply
       to 32 channels with INT16 outputs, ReLU, bias and SPEC_EN 1, a depthwise 3x3 layer that loads the
       stored output of the third layer as INT16 activations behind FENCE_LOAD_AFTER_STORE, and a 3x3 conv to
       16 channels with automatic mode and order. The first job has 8x8 outputs, one block of pixels, so the
       first tile of a layer reads the words of the last tile of the layer before. The second job has 6x7
       outputs, whose block holds PEs outside the output, and swaps the skip modes of its first three
       layers.

No port of the block can hold back the drain, because the outputs go to the scratchpad and the AXI port
reaches only the transfers. The drain and abort tests therefore force the ready of the accumulator unit's
output beats (``out_if.ready`` of instance 1) low inside the design. In ``top_array_drain_stall`` it is held
for 50 to 300 cycles and then left free for 30 to 150, and one stretch in three, held or free, lasts one to
four cycles, so the drain also stops and restarts within a few beats. The pattern comes from the random
stream of the testbench process and does not change with ``+SEED``. A stretch is released only where the
test forced it, so the holds of the error tests are left alone.

Run time
--------

``make test`` runs one simulation a core on one simulator thread and starts the longest tests first
(``FIRST_TESTS`` in the Makefile). Most of its CPU time goes to the top-level tests. The tests that measure a
target of the specification or a figure of the README's results table keep their sizes, and the longest of
them set the tail of a run on 8 cores: ``top_perf_conv_mode_w``, ``top_perf_conv``, ``top_perf_feed`` and
``top_perf_conv_half_zero``, each above 225,000 cycles.

We found the time in these places:

- Every top-level test builds ``tb_top`` again, because the simulator keeps no build of a design that
  imports a DPI-C function, whether the C code comes as sources or as a loaded library (we checked this on
  a one-line import). A run that stops after 2,000 cycles took 7 s of CPU time with one instance of
  ``jnp_top`` and 12 s with two.
- The reference model is compiled once into ``build/model/libjnp_model.so``, which the simulator loads in
  every test whose file list names the model sources at its own level (``dv/tb/tb.f``). Before, the
  simulator compiled the sources again in each test. ``top_regs_first_cycle`` took 15.9 s of CPU time with
  the library and 17.9 s with the sources, so the 76 tests of ``tb_top`` save about 150 s.
  Verilator still compiles the sources from the list, and ``top_ports_conv`` (``dv/gate``) still gives
  them to the simulator.
- The unit benches are built once for each set of sources and options and shared by their tests, through
  the simulator's build cache in ``build/``. A build took 0.1 to 2.6 s (``tb_feed`` the longest).
- The bound checkers take about a quarter of the simulator's time. They stay on.
- On a machine loaded far beyond its cores the simulator often dropped a run after an internal fault and
  started it again from the first cycle, so the CPU time spent until then was lost. The simulator's
  repeatable mode avoided it, but it took about twice the CPU time of the default mode on ``vpu``, so the
  default mode stays. ``make test`` needs a machine that is not loaded beyond its cores.

Tests that measure no target were made smaller. No test was removed for its run time, because we found
none whose checks another test makes in full.

- ``top_pool_int4``, ``_int8``, ``_int16`` and ``top_pool_types`` have 9 input channels instead of 20 in
  their pooled convolutions (the first two layers of ``top_pool_int8`` went from 22,902 and 53,155 cycles
  to 13,364 and 41,298).
- The INT16 extremes layer of ``top_modes_precision_a``, ``_w`` and ``_auto`` has 16 input channels instead
  of 64 (``top_modes_precision_w`` went from 260,646 to 147,580 cycles).
- ``top_random_init`` runs one instance of ``jnp_top`` instead of two.

The random ring tests keep their budget of 100,000 cycles, because at 40,000 cycles seeds 101 and 202 ran
no dropped group or no layer with held weights, which the test requires of every seed. At 70,000 cycles
(``make test T=top_random_ring_s1`` and so on) the same two seeds failed that check again (88,951 and 81,893 cycles, 207 s and 208 s of CPU time), while
seed 303 passed in 76,347 cycles and 143 s.

We measured these runs of ``make test`` on 8 cores:

.. list-table::
   :header-rows: 1

   * - Run
     - Tests
     - Wall time
     - Simulator CPU time
   * - before the cuts, two runs of ``.ci/run`` on a clean clone
     - 165
     - 769 s and 1,017 s
     - 5,721 s and 6,484 s
   * - after the cuts, ring budget 40,000 cycles, 7 jobs on an otherwise idle machine
     - 155
     - 384 s
     - 2,759 s
   * - after the cuts, ring budget 100,000 cycles, ``.ci/run`` on a clean clone while a synthesis of the
       whole block ran beside it on 4 threads
     - 156
     - 631 s
     - 4,078 s
   * - the same, ``.ci/run`` on a clean clone alone on the machine
     - 156
     - 520 s
     - 3,909 s

A ``.ci/run`` on a clean clone with an empty HOME, alone on the 8-core machine, passed in 1,586 s on the
design before the changes of this release: ``make test`` 520 s, ``make formal`` 71 s, ``make coverage``
705 s, and lint, elaboration, the installs and the mutant table 290 s. The same content took 84.8 minutes
under ``taskset -c 0,1`` while the other six cores ran builds, simulations and layouts of other work:
``make test`` 2,210 s, ``make coverage`` 2,031 s and ``make formal`` 134 s. Most of the coverage time went to
three unit benches whose inlined tasks gave Verilator C++ files of 340,000 to 485,000 lines. They no longer
inline their tasks, and their largest file is now under 18,000 lines (the accumulator bench built in about
2.5 minutes instead of a quarter of an hour). A later 2-core run of this release's tests, before the fix of
the withdrawn fetch request, took 2,354 s for ``make test`` and stopped on that test, so ``.ci/run`` has not
been measured whole on 2 cores since.

We measured ``.ci/run`` on clean clones with an empty HOME in these runs. The 2-core runs used
``taskset -c 0,1`` while the other six cores ran builds, simulations, syntheses and layouts of other work,
and the 6-core runs used ``taskset -c 2-7`` beside a 2-core run and a synthesis of the whole block.

.. list-table::
   :header-rows: 1

   * - Content and cores
     - ``make test`` wall time
     - Simulator CPU time
     - ``make formal``
     - ``make coverage``
     - Whole run
   * - last release, 8 cores alone on the machine
     - 616 s
     - 4,544 s (158 tests)
     - 211 s
     - 503 s
     - 1,551 s, passed
   * - last release, 2 cores
     - 2,700 s
     - 4,756 s (158 tests)
     - 294 s
     - 1,581 s
     - 5,497 s (91.6 minutes), passed
   * - previous content before its last fixes, 2 cores
     - 2,626 s
     - 4,955 s (162 tests)
     - 197 s
     - 1,472 s, stopped by the feed bench's double free
     - 4,316 s up to the coverage failure, no mutants
   * - previous content, 6 cores
     - 911 s
     - 4,942 s (162 tests)
     - 65 s
     - 553 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,878 s, passed (mutants 69 rows, 66 killed, 3 proved)
   * - shipped content, 2 cores, with the lint pass over the testbenches
     - 1,760 s
     - 2,668 s (171 tests)
     - 113 s
     - 775 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 3,163 s (52.7 minutes), passed (mutants 69 rows, 66 killed, 3 proved)
   * - shipped content, 8 cores, beside four layouts at low priority
     - 542 s
     - 2,403 s (171 tests)
     - 287 s
     - 398 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,681 s (28.0 minutes), passed (mutants 69 rows, 66 killed, 3 proved)
   * - release content, 2 cores, beside layouts at low priority for most of ``make test``
     - 1,172 s
     - 1,717 s (179 tests)
     - 74 s
     - 543 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,933 s (32.2 minutes), passed (mutants 69 rows, 66 killed, 3 proved)
   * - release content, 8 cores alone on the machine
     - 277 s
     - 1,707 s (179 tests)
     - 38 s
     - 225 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 654 s (10.9 minutes), passed (mutants 69 rows, 66 killed, 3 proved)
   * - content before the top-pass copy, 2 cores alone on the machine
     - 1,139 s
     - 1,679 s (190 tests)
     - 133 s
     - 505 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,915 s (31.9 minutes), passed (mutants 70 rows, 67 killed, 3 proved)
   * - content before the top-pass copy, 8 cores alone on the machine
     - 262 s
     - 1,647 s (190 tests)
     - 312 s, of which ``jnp_cmd.bound`` 312 s
     - 195 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 886 s (14.8 minutes), passed (mutants 70 rows, 67 killed, 3 proved)
   * - content before the port-bound test, 2 cores, beside layouts on the other cores for most of the run
     - 1,859 s
     - 2,551 s (194 tests)
     - 347 s, of which ``jnp_cmd.bound`` 301 s
     - 680 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 3,063 s (51.0 minutes), passed (mutants 68 rows, 65 killed, 3 proved)
   * - content before the port-bound test, 6 cores, beside the end of the 2-core run
     - 504 s
     - 2,323 s (194 tests)
     - 89 s, of which ``jnp_cmd.bound`` 89 s
     - 298 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,176 s (19.6 minutes), passed (mutants 68 rows, 65 killed, 3 proved)
   * - content before the fetch slot change, 6 cores, beside a 2-core run
     - 457 s
     - 2,088 s (195 tests)
     - 357 s, of which ``jnp_cmd.bound`` 356 s
     - 316 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,387 s (23.1 minutes), passed (mutants 68 rows, 65 killed, 3 proved)
   * - that content with the old limit of ``jnp_cmd.bound``, 2 cores, beside the 6-core run for its first
       23 minutes
     - 1,625 s
     - 2,154 s (195 tests)
     - 655 s, stopped by ``jnp_cmd.bound`` at its limit of 600 s
     - not run
     - 2,289 s up to the formal failure
   * - that content, 2 cores alone on the machine
     - 1,409 s
     - 1,874 s (195 tests)
     - 313 s, of which ``jnp_cmd.bound`` 283 s
     - 645 s (99.2% of lines and of branches, 51 of 51 cover points)
     - 2,528 s (42.1 minutes), passed (mutants 68 rows, 65 killed, 3 proved)
   * - current content, 6 cores, beside a 2-core run
     - 721 s
     - 3,351 s (196 tests)
     - 333 s, of which ``jnp_cmd.bound`` 333 s
     - 425 s for the tests (99.2% of lines and of branches, 51 of 51 cover points)
     - 1,680 s (28.0 minutes), passed (mutants 68 rows, 65 killed, 3 proved)
   * - current content, 2 cores, beside the 6-core run for its first 28 minutes
     - 2,292 s
     - 3,436 s (196 tests)
     - 396 s, of which ``jnp_cmd.bound`` 340 s
     - 1,000 s for the tests (99.2% of lines and of branches, 51 of 51 cover points)
     - 3,921 s (65.4 minutes), passed (mutants 68 rows, 65 killed, 3 proved)

In the earlier 2-core runs nearly all of the time beyond ``make test``, ``make formal`` and ``make coverage``
went to the mutant table, about 14 minutes, and it now takes about 8, because it judges its baseline from
the logs of ``make test``. The 2-core run of the shipped content was made on the RTL before the second
round of timing fixes and the 8-core run on the shipped RTL, and the content between them differs in RTL
timing paths, mutant rows and documents only. Both passed. The 2-core run took 52.7 minutes where the
last release took 91.6, although the lint pass over the testbenches was added. The simulator CPU of
``make test`` fell from about 4,900 s to 2,400 to 2,700 s with no test shortened, and we have not found
why. The earlier runs were made on more heavily loaded machines, so part of the difference is likely
the load, and the 2-core figure is not certain to hold on a busier machine. The test command took 542 s
on 8 cores, under the 10 minutes we aim at.

The release content was measured on a machine with far less other work, and its 2-core run took 32.2
minutes with eight more top-level tests, while ``make test`` used 1,707 to 1,717 s of simulator CPU. A
clone grows to about 3 GB during the run, most of it the coverage builds. One run on a disk with less
room than that failed in the coverage builds of the command processor, PE array and accumulator benches.
A planted fault that broke a checker in every PE and every cycle once wrote a 7.5 GB log before the cycle
watchdog ended its run, so every simulation now ends at its 50th error.

Two changes cut CPU time since the last release. The reference model is compiled once into a library (about
150 s of simulator CPU). Verilator's runtime library is compiled once and copied into every coverage build
whose generated makefile has the same features and defines, instead of 25 s of CPU a bench (about 350 s
of the coverage run). Three more were tried and dropped:

- The simulator's batch mode builds a bench once for all its runs only when the bench has no foreign code.
  With the model as a library it needs ``--calls-out`` and then builds ``tb_top`` again for every run, so
  two tests took 30.1 s of CPU in a batch against 30.4 s under ``make test``. The unit benches already
  share their builds through the cache and gained nothing either.
- A ring budget of 70,000 cycles failed the ring test's own check on seeds 101 and 202.
- A plan stand-in for the sequencer's drain proof saved nothing.

``make lint`` now also reads every testbench under Verilator, as the Tools notes describe under Targets.
The 19 benches took 522 to 725 s of CPU in three runs, more where the machine was busier.
``make lint-benches`` took 695 s of wall time under ``taskset -c 6,7`` and 599 s under
``taskset -c 0-7``, both beside other work that kept the load average near 20, and the whole
``make lint`` took 639 s on one core (``taskset -c 5``) with the load average near 10. On a machine of its own the 8-core time would be about
that of the two-instance ``tb_top`` alone (173 to 282 s of CPU), and on two free cores the pass adds
about 260 to 360 s to ``.ci/run``.

Four changes take time out elsewhere. We measured each on the part it changes under ``taskset -c 6,7``,
with the other six cores running other work (load average 9 to 22), so the wall times carry that load
and the CPU times are the firmer figures.

.. list-table::
   :header-rows: 1

   * - Change
     - Measured with
     - Before
     - After
   * - make asks SymbiYosys for the formal tasks only in ``make formal``
     - ``make -n FORCE``, three starts each
     - 2.1 to 3.8 s (1.2 to 1.5 s of CPU) a start
     - 0.06 to 0.09 s a start
   * - unit tests no longer wait for the reference model library
     - the library's compile
     - 7.7 s (2.9 s of CPU) in every mutant copy
     - none
   * - both of the above, in the mutant table
     - ``make mutants`` with the units of ``.ci/run``
     - 653 s, 1,201 s of CPU (1,236 s in a busier run)
     - 434 s, 823 s of CPU
   * - the mutant table judges its baseline from the logs of ``make test``
     - ``make mutants`` with the units of ``.ci/run``
     - 434 s, 823 s of CPU
     - 416 s, 614 s of CPU
   * - ``make formal`` starts its longest tasks first
     - ``make formal``
     - 116 s, 195 s of CPU
     - 108 s, 176 s of CPU

Every mutant run gave 66 killed and 3 proved, and both formal runs passed all 20 tasks. The mutant table
started make twice for every test it ran (120 runs over the 69 rows, after 67 baseline tests) and compiled
the model library in each of its 70 copies, which cost it 378 s of CPU. Its baseline took 209 s of CPU.
In CI the baseline tests have just passed in ``make test`` on the same clone, so ``.ci/run`` sets
``MUTANT_BASELINE=build/test``. A test is judged from that log only if it passed by the same rule and the
log is newer than every file of the tree, and any other test of the selection runs again as before. A
copy of the tree in which one file had been touched after the test run ran its baseline test again.

Together the changes take about 590 s of CPU out of ``.ci/run``, against the 522 to 725 s that the lint
pass adds, and the formal proofs gain a few seconds of wall time. The formal tasks ran in the order of
their jobs, which left the scratchpad arbitration proof (with the command processor's bound, the longest)
to start last. The gain of 8 s is within the spread of two runs.

Under ``make -j3 lint test elab`` the four lint parts took the three job slots before the tests, and with
19 bench jobs the tests would have waited behind the bench lint. The lint parts now run in a sub-make with
one job a core, as the tests do, so the tests and the elaboration start at once beside them. This changes
only the order, so it was not measured apart.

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
header, whose flags are those of the other files. ``tb_top`` compiles with three jobs and the unit benches
with two (``VERILATOR_JOBS``). A ``+random_init`` line adds ``+verilator+rand+reset+2``, which draws every variable without an
initializer at random, the testbench's included, where the simulator draws only the state of ``jnp_top``.

The PE multipliers take their ring rows straight from the macros, so in the simulator the multiply stage
computes on unknown rows in cycles without a read. Those results are never added, and ``a_addend_known``
of ``jnp_pe_mac_sva`` checks that every addend and residue term is known whenever an add is valid. A
copy of the MAC with one lane's term forced unknown failed ``pe_rate`` and ``pe_pairings`` on it. Verilator
has no unknown values, so the check is void there.

A test that fails under Verilator alone is listed in ``dv/xfail_verilator.list`` with its reason. Verilator
runs read that list together with ``dv/xfail.list``. A listed test that passes is an unexpected pass
(XPASS), and it fails the run, with its name and listed reason in the summary, until its line is removed or
the test fails again for that reason. We keep this rule for a known failure of the simulator that passes
under Verilator only because the two simulators draw other random operands (``top_modes_int4_sparse``).
A pass on other operands does not remove the weakness that the line records, and a rule that took either
verdict would let a fixed test pass unnoticed. A known failure that timed out, crashed or left no log or
exit code fails as well, because it reached no verdict of its own.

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
- A string argument given as a conditional expression to a timed task in a fork branch was freed twice by
  the C++ coroutine of a Verilator build, and ``top_err_watchdog_acc`` ended with a double free (exit code
  134). The test now sets the string before the fork.
- Verilator reads a comment that begins with its own name as a pragma, and stops on one it does not know
  (BADVLTPRAGMA). A comment of that form in the watchdog test stopped every build of ``tb_top`` and was
  found only by a build. ``make lint`` now reads every testbench under Verilator with the options of its
  builds, so such a line fails lint.
- The tasks of the accumulator, PE array and scratchpad benches are marked ``no_inline_task`` as well.
  Inlined, each bench gave Verilator one C++ file of 340,000 to 485,000 lines, which took up to 8 GB and a
  quarter of an hour to compile. The largest file of each is now under 18,000 lines.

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
   * - ``c_decision_wait``, ``c_copy_wait``
     - the PE array waits for a speculation decision, and a PE ends its top pass while its other bank
       still waits to drain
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

``make coverage`` (the CI form, every unit test) ran whole on a machine that ran the mutant table beside it,
in 14.5 minutes of wall time on 8 cores. Every unit test passed under Verilator, and the target passed: after
89 points were excluded by 11 exclusions, 1,293 of 1,304 lines (99.2%) and 1,880 of 1,894 branches (99.3%)
were hit, and 50 of 51 cover points. That run was made before ``acc_sums_full`` was added, which spaces the
magnitude sum sets 1,500 cycles apart so that three ended tiles owe their sets at once and hits
``c_sums_full``. A coverage run pieced together from two parts of the unit tests then gave 99.2% of lines,
99.2% of branches and 51 of 51 cover points. ``c_high_first_owed`` is hit by ``acc_owed_hf``.

Unit    Lines hit             Branches hit
acc     144 of 147 (98.0%)    247 of 252 (98.0%)
cmd     136 of 136 (100.0%)   147 of 150 (98.0%)
common  57 of 57 (100.0%)     76 of 76 (100.0%)
dist    119 of 120 (99.2%)    233 of 234 (99.6%)
dma     102 of 102 (100.0%)   174 of 174 (100.0%)
monitor 78 of 82 (95.1%)      104 of 106 (98.1%)
pe      118 of 118 (100.0%)   144 of 144 (100.0%)
recoder 23 of 23 (100.0%)     24 of 24 (100.0%)
regs    69 of 69 (100.0%)     58 of 58 (100.0%)
seq     117 of 120 (97.5%)    240 of 242 (99.2%)
spad    87 of 87 (100.0%)     80 of 80 (100.0%)
vpu     243 of 243 (100.0%)   353 of 354 (99.7%)
all     1293 of 1304 (99.2%)  1880 of 1894 (99.3%)

Verilator gives ``jnp_top`` no points, because it holds only instances and wiring. The 36 top-level tests
that had not run under Verilator were run on the one-instance coverage build (``make test SIM=verilator
COVERAGE=1``), on the design before the changes of this release. The 31 one-instance tests pass,
``top_err_watchdog_acc`` after the testbench change above, in 4,657 s of CPU (110 to 570 cycles per CPU
second). ``top_modes_int4_sparse`` passed there and fails in the simulator, because the random operands
differ. The coverage data of the 31 tests, merged with that of the unit tests, hits no further line or
branch: 1,294 of 1,305 lines (99.2%), 1,880 of 1,894 branches (99.3%) and 50 of 51 cover points. ``make
coverage-full`` has not run whole.

The five two-instance tests ran on the two-instance build without coverage (the build of ``make test
SIM=verilator``, measured below), three at a time on the loaded machine:

Test                Cycles   CPU (s) Wall (s)     Result
top_dual_instance   5,391    21      88           pass
top_pool_types      57,344   225     498          pass
top_random_ring_s1  118,662  465     1,817        fails the feature check (known failure)
top_random_ring_s2  110,283  431     1,690        pass
top_random_ring_s3  103,266  405     1,575        pass

The passing ring tests ran about 255 cycles per CPU second. ``top_random_ring_s1`` draws other layers
under Verilator than in the simulator, because the two give other ``$urandom`` values for one seed. With
``+SEED=101`` only 7 of its 51 layers allow a speculation drop and none drops a group, so the closing
check that the seed ran every feature fails at cycle 118,662, after all 25 jobs matched the model. It is
listed in ``dv/xfail_verilator.list``. The coverage of these five tests has not been measured.

The feed bench used to run in two builds, with the held patch and the weight buffer left out (``feed_*``)
and built (``feed_hold_*``). Only the second is shipped, so the ``feed_*`` tests now run it, and the six
``feed_hold_*`` tests, which ran the same cases on it, were removed. The bench's scratchpad model is ready
only while a port requests, as the bank arbiters are. Before that change it was ready at random, and a
reused mode W tile of the second channel range, which waited for a ready without a request, hung only at
the top level (``top_modes_types_w``, ``top_modes_switch``).

The model also requires a read that a fetch port offered and was not granted to be offered again in
the next cycle with the same address, in a flush as well. ``feed_grant_stall`` stops each port's grant
for runs of up to 40 cycles in which the port requests, between bursts of a grant in every cycle, so
reads wait longer than the 32 cycles the bank arbiters allow. Its layers have many zero words between
fetched ones (padding, pixels outside the output, channels past OUT_C, split INT4 groups), in mode A and
in mode W. It then flushes in a cycle after a read was seen waiting on the row port, on the word port and
on both, holds those grants back for 1 to 40 more cycles, requires that no read is offered or in flight
once the units report idle, and runs a clean layer after each flush.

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
- The build of ``tb_top`` with both instances and without coverage, as ``make test SIM=verilator`` makes it
  for the five two-instance tests, is 378 MB of C++ in 625 files. Translation took 6.3 minutes (325 s of
  CPU, 2.9 GB), and the compile 42 minutes with three jobs (1,676 s of user CPU, at most 1.5 GB for one
  job), on a machine loaded 30 to 43 processes deep, where each job got about a quarter of a core. With
  three free cores the compile should take about 10 minutes, by its CPU time.
- The PE instances are 276 MB of that C++ (155 MB of model code and 121 MB of start-up code) and took
  1,103 s, two thirds of the compile CPU. Verilator writes the code of each of the 128 instances apart,
  because each one reads its ports straight from the signals of the PE array, so no two functions are the
  same and none is shared. The second instance therefore doubles most of the build. The main test process,
  a coroutine of 162,460 lines in a file of 14.5 MB, compiled in 48 s of CPU and 1.45 GB at ``-O0``, and
  the seven coroutine files together in 106 s, so no inlined testbench task is the cause.
- Each file also loads the precompiled header (150 MB), which took 0.75 s of CPU for an empty file, some
  190 s of the 777 s of the 258 PE model files. Fewer and larger files (a larger ``--output-split`` for
  ``tb_top``) would save part of that. We have not tried it.
- On the post-processor bench (``make test SIM=verilator T=vpu``) ``-O0`` took 103 s of CPU to build and
  12.5 s to run, and ``-O1`` took 116 s and 6.0 s. ``-O1`` pays back its build time on any test of more
  than a few seconds, so it is the default. ``-O2`` was not tried.
- The feed and accumulator benches had a main test process of 230 MB and 250 MB of C++, because
  Verilator inlines every task call. With their large tasks marked ``no_inline_task`` they are 15 MB and
  16 MB in all, and the feed bench compiled in 106 s of CPU.
- The unit benches of ``COVERAGE_TESTS`` translate to about 585 MB of C++, 359 MB of it in the two PE
  benches, and their tests took 347 s of CPU for the 75 that had run.

Coverage build. We measured the settings of the unit bench builds bench by bench, in CPU seconds (user
and system) with one compile job, on a machine loaded 25 to 40 processes deep. Two runs of one
test on one build differed by about 10%.

Build of ``tb_feed``           Translation   Compile       Tests
current (``-O1``, split 20000) 9.4 s         180 s         154 s
``-O0`` everywhere             9.4 s         135 s         7 times as long
``-O0``, no precompiled header 9.4 s         254 s         not run
``--output-split 100000``      8.9 s         159 s         3 times as long

- ``-O0`` saved a quarter of the compile, but the ``feed`` test took 33.6 s of CPU against 4.6 s at
  ``-O1``, so the model stays at ``-O1``.
- Without the precompiled header every file parses the runtime headers again, and the compile took
  nearly twice as long.
- The runtime library (``verilated.cpp`` and four more files) took 25 s of CPU to compile at ``-O1`` in each
  build, and each of the two precompiled headers 6.5 s. The runtime is now compiled once in
  a ``runtime`` folder beside the builds and copied into every build with the same features and flags.
  That is a large share of the small benches, but only 4% of ``tb_pe_array``, which translated in 78.5 s
  and compiled in 623 s at the current settings (238 files).
- A larger ``--output-split`` cuts the files of ``tb_feed`` from 68 to 51 and of ``tb_pe_array`` from 238 to
  71, but the ``feed`` test then took 13.9 s of CPU against 4.6 s. The two coroutines of ``tb_feed`` shared
  one file of 3.2 MB with model code, and every file with a coroutine is compiled at ``-O0``. Compiled at
  ``-O1`` with the precompiled header, that file took 26.9 s instead of 12.8 s and ``feed`` ran in 3.9 s,
  so the larger split with its coroutine files at ``-O1`` would save only 4% of the compile. On
  ``tb_pe_array`` the larger split compiled in 559 s instead of 623 s (with three jobs), and ``pe_wrap``
  took 1.8 s of CPU on both builds with the same coverage data. Its other tests were not run on it, so
  the split stays at 20000.
- On the three benches of ``common_secded``, ``common_ram_sp`` and ``common_queue`` (``make test
  SIM=verilator COVERAGE=1`` with their names in ``T``) the shared runtime cut the CPU time from 124 s to
  82.5 s, and their coverage data was the same byte for byte. The coverage data of ``feed`` was also the
  same on the build with the larger split.
- Fewer or more compile jobs were not compared, nor was ``make coverage`` run whole with the shared
  runtime. By the figures above it saves about 350 s of CPU over the 15 unit benches. A clean run of
  ``make coverage`` on two cores took 1,581 s of wall time, so that is at least 11% of its CPU time, short
  of the quarter we aimed at.

CI time. Scaling the ``tb_top`` compile (about 5 s of CPU per MB of C++), ``make coverage`` should take
about 60 minutes of CPU, some 10 minutes on 8 cores and 30 to 35 minutes on 2. Its last run took 705 s on 8
cores in ``.ci/run``. The top-level tests cannot join it: the suite's
top-level tests run about 4 million cycles, which at 188 cycles per CPU second is about 6 hours of CPU on
the two-instance build and about half that on the one-instance build, besides 30 minutes of CPU for each
build of ``tb_top``. We therefore propose to keep ``make coverage`` over the unit benches in CI and to run
``make coverage-full`` apart from CI, for example once a night.

Formal proofs
-------------

``make formal`` runs every task of the SymbiYosys jobs in ``formal/``, 21 tasks in all, each under the job's
own time limit and a wall-clock limit of ``FORMAL_TIMEOUT`` (2,100 s) in the Makefile. Each job places one unit,
or a part of one, in a wrapper (``formal/*_formal.sv``) that drives its inputs freely, restricts them only by
the rules the neighbouring units keep, and states the properties as immediate or single-expression clocked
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
   * - ``jnp_fifo.depth1``, ``.depth3``, ``.depth4``, ``.depth5``
     - ``jnp_fifo``, 2-bit words, 1, 3, 4 and 5 entries, with flush
     - a followed word leaves exactly when the words ahead of it have left, with its data, and is held
       until then; count within the depth; valid follows the count
     - abc pdr, unbounded
   * - ``jnp_skid.prove``
     - ``jnp_skid``, 2-bit words
     - as for the FIFO, and ready follows the count
     - abc pdr, unbounded
   * - ``jnp_pe_credit.prove``
     - one ``jnp_pe`` with speculation built, fed by the credit counter of the distribution network and by
       a ring sender that sends up to two rows only while a flop of ``ring_room`` is high; rows and queue
       words pass one stage register; the sender sees reset and flush a cycle before the PE's own clear,
       and both last two cycles or more; a take only while the PE requests
     - credits never above ``QUEUE_DEPTH``; credits, the word in the stage, waiting words and returns in
       flight add up to ``QUEUE_DEPTH``; no word arrives at a full queue; an idle PE owes no credit but for
       a word in the stage; the ring count and the rows written in the cycle stay within
       ``RING_DEPTH - 2`` (``a_ring_room``); an idle PE requests no drain; a drain request and its last,
       upper and top flags stay until the PE is taken; the PE is idle from the third cycle of a flush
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
   * - ``jnp_cmd.sequence``
     - ``jnp_cmd`` and ``jnp_regs`` with a free AXI4-Lite host, a free stand-in for validation, and free
       error reports, transfers and unit idle flags
     - a report of an error or an abort raises flush in the next cycle; the job fails in the cycle after
       every unit is idle with flush held for three cycles, and never otherwise; flush only within a job;
       a job starts only while the command processor is idle; after a report STATE ends as FAILED
     - abc pdr, unbounded
   * - ``jnp_cmd.bound``
     - as above, with each unit idle after its drain limit (below), the DMA's counted from a free input
       that says its port is quiet
     - the job fails at most 41 cycles after the first report, and STATE leaves BUSY at most 43 cycles
       after the first report or a write to ABORT, both counted from the last flush cycle with the port
       busy; flush ends within the largest unit limit or within the DMA's limit of a quiet port
     - abc pdr, unbounded
   * - ``jnp_drain.seq``
     - ``jnp_seq`` with stand-ins for the plan and the three walkers, a scratchpad that takes a waiting
       request within 32 cycles and answers each read 5 cycles later
     - no word offered to the recoders from the second cycle of a flush; idle from cycle 39 of a flush
     - abc pdr, unbounded
   * - ``jnp_drain.act``, ``.wgt``, ``.upper``
     - ``jnp_seq_act``, ``jnp_seq_wgt`` and ``jnp_seq_wgt`` with ``UPPER`` set, every input free
     - idle, with no item offered, in every cycle that follows a cycle of flush or reset
     - abc pdr, unbounded
   * - ``jnp_drain.recoder``
     - ``jnp_recoder``, no word offered after the first flush cycle and every slice word taken in a flush
     - no slice word offered from cycle 7 of a flush
     - abc pdr, unbounded
   * - ``jnp_drain.dist``
     - ``jnp_dist`` with stand-ins for the plan, the row walker and the patch, no slice word offered from
       cycle 7 of a flush
     - idle from cycle 16 of a flush
     - abc pdr, unbounded
   * - ``jnp_drain.monitor``
     - ``jnp_monitor``, no layer start in a flush
     - idle from cycle 2 of a flush
     - abc pdr, unbounded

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
- ``jnp_dma_wr``: the W beats of addressed bursts held back in a drain (abort task);
- ``jnp_cmd``: a flush hold of two cycles instead of three (sequence task), an abort ignored while the job
  runs (sequence task), and a drain that never ends (bound task);
- ``jnp_regs``: a write to ABORT never passed on (bound task);
- ``jnp_seq_fetch``: the output queue not cleared by a flush (seq task);
- ``jnp_seq``: the upper tile queue not cleared by a flush (seq task);
- ``jnp_seq_wgt``: the state of the upper walker kept across a flush (upper task);
- ``jnp_seq_act``: the walker state kept across a flush (act task);
- ``jnp_recoder``: a seventh pipeline stage (recoder task);
- ``jnp_dist``: 9 quiet cycles instead of 8 (dist task);
- ``jnp_monitor``: the estimator state not cleared by a flush (monitor task);
- ``jnp_pe``: the queue head not cleared by a flush (PE credit task).

Each property is also checked in simulation by a bound checker in ``rtl/sva``, on every test:

- ``jnp_order_sva`` (``jnp_common_sva.sv``) follows one word at a time through every ``jnp_fifo`` and
  ``jnp_skid``, and ``jnp_fifo_sva`` checks the count;
- ``jnp_pe_credit_sva`` and ``a_credit_balance`` (``jnp_pe_sva.sv``) and the credit checks of
  ``jnp_dist_sva.sv``;
- ``a_ring_no_overflow`` of ``jnp_pe_sva``, which bounds the ring at ``RING_DEPTH`` rather than
  ``RING_DEPTH - 2``, and ``a_idle_no_request``, ``a_request_held`` and ``a_request_flags_held`` of
  ``jnp_pe_array_sva`` for the drain requests of all 64 PEs;
- ``a_one_grant``, ``a_grant_needs_req``, ``a_no_starve`` and ``a_scrub_bound`` of ``jnp_spad_sva``;
- ``jnp_dma_sva`` for IDs, W order, handshakes and the drain, ``jnp_dma_rob_sva`` for every reorder buffer
  entry and ``jnp_dma_idle_sva`` for idle (``jnp_dma_sva.sv``);
- ``a_flush_after_report``, ``a_fail_after_idle`` and ``a_start_idle`` of ``jnp_cmd_sva``, and
  ``jnp_drain_sva`` (``jnp_drain_sva.sv``, bound to ``jnp_top``) for the drain limit of every unit, STATE
  after a failed job and the length of a flush.

With the new checkers bound, these tests were run and passed: ``common_*``, every ``dma_*`` and ``spad_*``
test, ``pe_pairings``, ``pe_flush``, ``pe_drain_stall``, ``pe_depthwise``, ``pe_wrap``, ``pe_fault``,
``pe_rate``, ``pe_high_first``, ``pe_spec_drop``, ``pe_spec_flush``, ``acc_bypass``, ``acc_backpressure``,
``acc_mixed``, ``acc_ecc``, ``acc_high_first``, ``feed``, ``feed_sparse``, ``feed_mode_w``, ``feed_hold``,
``recoder``, ``regs``, ``cmd``, ``vpu``, ``top_err_abort``, ``top_conv_int8``, ``top_dual_instance``,
``top_reset_mid_traffic``, ``top_random_init``, ``top_err_load_slverr``, ``top_layer_add``,
``top_err_watchdog`` and ``top_modes_high_first_errors``. The rest of the suite was not run with them.

The checker of the PE array (``jnp_pe_array_sva`` in ``jnp_pe_sva.sv``) holds the rules that its input
stage, drain pick and idle flag depend on:

- ``a_rows_need_ring_ok``: rows are sent only while ``ring_ok`` is high;
- ``a_lane_column``: a valid queue lane ``l`` carries only words of PEs ``p`` with ``p mod 8 = l``, because
  each lane reaches only the PEs of its column;
- ``a_out_room``: a beat that leaves the column stage never meets a full output queue;
- ``a_idle_empty``: ``pe_idle`` is high only while every PE is idle and the input stage, the grant, both
  select stages, the output queue and the request flops are empty;
- ``a_idle_no_request``: an idle PE never requests a drain, so the idle flag can leave the pick out;
- ``a_request_held`` and ``a_request_flags_held``: a PE lowers its drain request and changes its last,
  upper and top flags only in a cycle in which it is taken, so the registered copies that the pick reads
  stay valid;
- ``a_take_matches_pick``: the PE taken requests a drain and shows the last and upper flags of the pick;
- the drain handshake, round, group, upper-half, tile-end and decision checks (``a_drain_held`` to
  ``a_lower_after_decision``), the last of which holds every beat after a top round until its decision.

The post-processor bench (``vpu``) flushes conv, elementwise and pooled layers at several points and runs a
clean layer after each flush. It counts the cycles in which a flush meets a request still waiting for its
ready, and the requests first offered in the first cycle of a flush, which were registered in the cycle
before it. A read accepted there must have its response dropped. The test fails unless some flush meets a
waiting read and a waiting write, and unless some flush meets a read and a write first offered in its first
cycle. With the bench's seed 6 reads and 4 writes are first offered there, and the layers after each flush
check that no dropped response reaches them. From the second flush cycle until idle the checker of the
post-processor allows only requests that were offered and not accepted in the cycle before.

Stand-ins and sizes
~~~~~~~~~~~~~~~~~~~

Some modules are replaced in the proofs by stand-ins from ``formal/stubs``, whose outputs are free:

- the (137,128) SECDED decoder in the scratchpad bank, whose outputs never reach a grant;
- ``jnp_ram_1r1w`` in the DMA and the PE, whose read data is free, so the reorder buffer is checked by its
  addresses and the data path through it is not proven;
- the row walkers, burst splitters, load writer and store reader of the DMA, so the proofs hold for any
  bursts, beat releases and W data they could give, and say nothing about addresses, alignment or
  scratchpad traffic, which the ``dma_*`` tests check;
- descriptor validation in the command processor proofs, which may then pass or fail a descriptor at
  any time;
- the plan, the row walker and the patch of the distribution network in its drain proof;
- the plan and the three walkers of the sequencer in its drain proof. The walker stand-ins keep a single
  rule, which the walkers' own tasks prove (Sequencer drain below).

A stand-in takes its free values from undriven nets, which the proof flow drives with one free value a
cycle. A variable marked ``anyseq`` is read by the Yosys front end as unknown constants, one for each use,
which let a stand-in give different values of one output in the same cycle. An interface signal that
nothing drives is read the same way, so the command processor and drain proofs drive every interface
signal that an assumption or a memory model reads from an input of the wrapper.

The bank proof rebuilds the aging counters of ``jnp_spad`` in its wrapper, because ``jnp_spad`` holds the
2,048-cycle initializer and sixteen banks, and it leaves addresses and write data at zero since they never
reach a grant. The DMA proof reads the package with ``DMA_RD_BURSTS`` and ``DMA_WR_BURSTS`` at 2, which the
Makefile writes to ``build/formal/small``. Slot numbers, the reorder buffer layout and burst lengths of up to
16 beats stay as built. The PE proof uses the sizes of the package, with the ring and queue words free.

What is not proven:

- The bound from a detected error to STATE FAILED is proven only in parts (Error to failure bound below).
  The drain limits of the accumulators and the post-processor, and the DMA's drain behind a slow memory,
  are derived from the RTL and checked in simulation only.
- The reads and drain tasks are bounded, at 16 and 24 cycles from reset. Within 16 cycles a burst of up to
  8 beats can be issued, answered and drained. An unbounded run (abc pdr) of the read-side properties
  reached its limit of 600 s, and runs of the drain properties were stopped after 5 minutes, both on a
  loaded machine.
- The DMA at its full 24 and 16 bursts, and the scratchpad with all sixteen banks, are not proven.

Sequencer drain
~~~~~~~~~~~~~~~

The sequencer's limit is proven in two steps, as an assume-guarantee pair. The walkers (``jnp_seq_act`` and
the two instances of ``jnp_seq_wgt``) hold most of the sequencer's flops, nearly all of them address
arithmetic, but a flush sends each of them to its idle state in one cycle. The act, wgt and upper tasks
prove for every input that a walker is idle and offers no item in each cycle that follows a cycle of flush
or reset. The seq task replaces the walkers by stand-ins whose outputs are free but for that rule, which
they assume. Because the rule holds whatever the walker is given, the real walkers produce only
behaviours that the stand-ins also produce, so the limit of the seq task holds for the sequencer as built.
Its tile queues (the upper one among them), the path select, the item queues and both fetch units stay
real in the proof. The upper walker has a task of its own because ``UPPER`` changes its lanes and its
skip rule. The plan is a stand-in as well, and its free outputs cover every plan the unit can compute.

The limit stays at 39 cycles with the second weight walker, since the walkers and queues are empty from
the second cycle of a flush and only the fetch units then hold a read. Copies of the wrapper with a limit of
38 passed and with 37 failed, so the drain takes at most 38 cycles under the scratchpad assumptions, and 39
stays as the figure that the error bound is built from, one cycle of margin. The seq model has 772 flops, against 2,035 with the real walkers and plan.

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

Error to failure bound
~~~~~~~~~~~~~~~~~~~~~~

The bound of Errors and recovery in the specification is put together from the command processor's
sequence and a drain limit for each unit. A limit is the number of flush cycles after which the unit
reports idle until flush falls, counting the cycle flush rises as 0. The flag sits in ``ctl_if`` or
``dma_if`` and is read by ``jnp_cmd``.

============================= ======= ======================================================================
Unit                          Limit   Source
============================= ======= ======================================================================
sequencer                     39      ``jnp_drain.seq`` and the walker tasks: a read on offer when flush
                                      rises stays until it is taken, within the client wait of 32 cycles
                                      (assumed), and is answered 5 cycles later
recoders                      6       ``jnp_drain.recoder``, last slice word offered in cycle 6
distribution network          16      ``jnp_drain.dist``: the last slice word in cycle 6, then 8 quiet
                                      cycles (``FLUSH_QUIET``) and the flag register
monitor                       2       ``jnp_drain.monitor``
PE array                      3       ``jnp_pe_credit.prove`` for one PE, which clears a cycle after the
                                      array and is idle from cycle 2, and the RTL, in which flush clears the
                                      input stage, the request flops, the grant, both select stages and the
                                      output queue, and ``pe_idle`` is a flop
accumulators                  3       the RTL: flush clears every stage but the last of the SRAM read, so a
                                      word decoded in the first flush cycle is reported 2 cycles later
post-processor                34      the RTL: a scratchpad request on offer when flush rises stays until
                                      taken, at most 32 cycles after it was issued (the bank wait of the
                                      specification), and the flag follows 2 cycles later
DMA, memory answering at once 12      ``jnp_dma.abort``, depth 24, two bursts each way of one or two beats
DMA, any memory               Q + 396 the RTL: after the last response (Q cycles into the flush) the
                                      reorder buffer drops up to 384 beats, one a cycle in issue order,
                                      and 12 cycles are added as in the abort task
============================= ======= ======================================================================

``jnp_cmd.sequence`` proves that a report raises flush in the next cycle and that the job fails in the cycle
after the first cycle with flush held three cycles and every unit idle. A report is an error of a unit, a
failed validation, a descriptor read error, a watchdog expiry or an abort from the register file, which passes
a write to ABORT on one cycle later. ``jnp_cmd.bound`` assumes the limits of the table, with 12 for the DMA
counted from a free input that says the DMA's port is quiet, and proves that the job fails at most 41 cycles
after the first report of the job and that STATE leaves BUSY at most 43 cycles after the first report or ABORT
write, both counted again from every flush cycle with the port busy, because until then the drain waits on the
memory. That input's link to the real AXI port is not proved. Both are unbounded proofs by abc pdr and hold
for every ring, descriptor outcome and register access. STATE is set one cycle after the command processor
ends the job. An error reaches the command processor 3 cycles after an AXI error response arrives, 2 cycles
after a residue failure found together with a double-bit error, and 1 cycle after a double-bit error or an
ABORT write. So STATE reads FAILED at most ``U + 6`` cycles after the detection, where U is the largest limit,
or 3 if that is smaller.

With a memory that answers at once, at the sizes of the abort task, U is 39 (the sequencer) and the
bound is 45 cycles. With a memory latency L, we take Q as at most ``L + 384`` cycles, because up to 24 read
bursts of 16 beats are open and RREADY stays high in a drain (drain task), and the up to 256 W beats of 16
open write bursts leave one a cycle before their B responses come back. This gives ``U = L + 780`` and a bound of ``L + 786``
cycles, 1,086 at the specification's 300 cycles, within its 2,000. This part of the bound is reasoning on
the RTL and the memory, not a proof.

``jnp_drain_sva`` states each limit as an assertion on the top level, the DMA's as 396 cycles after the
port has had no burst open or offered, and asserts that every flush ends within the largest limit of the
other units or within 396 cycles of the port going quiet. The memory's share of a drain (at most
``L + 384`` cycles by the reasoning above) is not checked, because the design does not bound the memory's
latency, and ``top_axi_long_latency_abort`` drains behind a read latency of 2,500 cycles without an
assertion. ``make test`` with the checker bound ran every
``top_err_*`` test, ``cmd``, ``top_modes_high_first_errors``, ``top_spec_errors``,
``top_reset_mid_traffic`` and ``top_regs_reset`` (22 tests), and none of the assertions fired. ``cmd`` also
passed under Verilator. With the distribution network's limit set to 15 in a copy of the checker,
``top_err_spad_ded`` failed on ``a_dist_drain`` as it should. A version of the
checker that printed each drain, run on eleven of the ``top_err_*`` tests, saw at most 7 cycles for the
sequencer, 16 for the distribution network, 2 for the post-processor, 1 for the accumulators, 0 for the
monitor, and 85 cycles for the DMA after its port went quiet (``top_err_later``). The PE array's idle flag
rises at the latest four cycles into a flush, its limit in the checker, because the PEs clear a cycle after
the array and the flag is registered twice behind them.

The bound holds only for a memory that returns the beats of a read burst one a cycle. Behind a 300-cycle
memory that returns a read beat every fourth cycle, ``top_axi_slow_responses`` fails a load on its first
beat with 24 bursts open, and STATE reads FAILED 1,538 cycles later, because the beats arrive in issue
order and are dropped as they come. ``top_axi_drain_youngest_first`` aborts with 24 bursts open and returns
the youngest ready burst first, so the oldest arrives last. The reorder buffer first dropped its beats
one a cycle in issue order once the oldest burst was in, so FAILED came 358 cycles after the last R beat,
2,139 cycles after the ABORT write, which missed the specification's 2,000. A landed burst is now dropped
whole in one cycle, and the test reaches FAILED after 1,809 cycles.

The drain limits of the accumulators and the post-processor are not proven. Tasks for them were tried
and stopped while SymbiYosys was still building the netlist of the proof, after about 1 minute for the
accumulators and 5 minutes for the post-processor. The flag's cone holds nearly all of each unit (7,925 of
the 7,960 cells of the post-processor, its 423 multipliers among them), so stand-ins would not help as
they do for the distribution network, whose flag looks only at its inputs while it flushes. The reorder
buffer term of the DMA is a worst case, met only when the memory returns the oldest open burst last.

Run time
~~~~~~~~

We ran ``taskset -c 2-7 make formal NPROC=3`` with all 20 tasks while other jobs kept the load average of
the machine near 28. It took 232 s of wall time. The wall time of each task and the CPU time SymbiYosys
reported for it:

Task                     Result     Wall (s)  CPU (s)
``jnp_cmd.sequence``     PASS       18        5
``jnp_cmd.bound``        PASS       75        22
``jnp_dma.writes``       PASS       32        9
``jnp_dma.reads``        PASS       44        13
``jnp_dma.drain``        PASS       129       38
``jnp_dma.abort``        PASS       22        7
``jnp_drain.seq``        PASS       80        26
``jnp_drain.act``        PASS       7         1
``jnp_drain.wgt``        PASS       6         1
``jnp_drain.upper``      PASS       5         1
``jnp_drain.recoder``    PASS       5         1
``jnp_drain.dist``       PASS       3         0
``jnp_drain.monitor``    PASS       13        4
``jnp_fifo.depth1``      PASS       3         0
``jnp_fifo.depth3``      PASS       3         0
``jnp_fifo.depth4``      PASS       4         1
``jnp_pe_credit.prove``  PASS       25        7
``jnp_skid.prove``       PASS       3         0
``jnp_spad_arb.scrub``   PASS       11        2
``jnp_spad_arb.client``  PASS       71        86

Earlier runs of the 11 tasks took 203 s of wall time and 149 s of CPU time on 8 cores with the load average
between 60 and 75, and 230 s and 171 s on 2 cores (``taskset -c 0,1 make formal NPROC=2``) with the load
average near 60.

The sequencer's drain proof later gained the assumption that a waiting read is taken within 32 cycles,
because the fetch units now keep a waiting read on offer across a flush. In the last ``.ci/run`` on a clean
clone, alone on 8 cores, ``make formal`` took 211 s of wall time, and ``jnp_drain.seq`` 208 s of it, the
longest task by far.

After the second weight walker and its tile queue were added, the task with the real walkers and plan no
longer finished within its limit of 600 s. With the plan stand-in alone it passed in 175 s of wall time
(99 s of CPU time) with the load average near 24. With the walker stand-ins it took 31 s, 88 s with two
other proofs running and the load average near 30, and 80 s in the run above.

Each job has a time limit of 120 to 1,800 s in its ``.sby`` file.

Test plan for parts not built
-----------------------------

These cases wait for the features they test. Each becomes a top-level test, checked bit for bit against the
reference model, when its feature lands.

- A tile that runs its top pass while the tile before it waits for its decision, on the 16x16x32 layer of
  ``top_spec_cycles_two_blocks``, which must then save part of the 2,880 lower-pass cycles of its dropped
  tiles.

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

Column    Meaning
id        ``m01``, ``m02`` and so on
class     ``control`` or ``data``
unit      the unit directory under ``rtl/``
file      the RTL file, relative to the repository root
line      the line number when the row was drawn
old       the line as it stands in the design, without its indentation
new       the line with the fault
test      the tests that should catch it, separated by commas

The table is committed before any run. A row leaves it only if the mutant does not build or its
line is gone. Later draws only add rows.

The timing work on the patch buffer's credit flags, the pixel block and the PE array's drain grant
removed the lines of five rows (m55 and m72 to m75), which therefore left the table. A draw over the
rewritten files alone (``MUTANT_FILES`` naming ``jnp_dist_credits.sv``, ``jnp_dist_pixels.sv`` and
``jnp_pe_array.sv``, three control and two data rows) added m76 to m80, and all five were killed. The
line of every row was set to the line that holds its text at the same time, where the runner had found
many of them only by its nearest-line search. The burst slots of the DMA engine later removed the line of
m07, and a draw over ``jnp_dma_bursts.sv`` alone added m81 in its place. Two rows sit on the eligible line of
the PE array's drain pick. m80 turns its first AND into an OR, and m82 leaves out the mask of the PE taken
in the cycle before, so a PE can be granted again before its registered request shows its next beat.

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

Old         New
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
fails, the run stops, because its failures would otherwise count as kills. ``MUTANT_BASELINE`` may
name the test folder of a ``make test`` run on the same tree, and CI sets it to ``build/test``. A test
whose log there passed by the same rule and is newer than every file of the tree is then judged from
that log instead of running again. Then, for each row and in parallel up to the number of cores:

- the tracked and untracked files of the tree (not the ignored ones) are copied to
  ``build/mutants/<id>/``,
- the old text is looked up at its line, or else as the line holding it that is nearest to the recorded one,
- the new text replaces it in the copy,
- the tests of the row run there one after the other through ``make test``, until one kills
  the mutant,
- a survivor with a line in ``proofs.tsv`` is checked against the unmutated copy with eqy.

Each row gets one verdict:

============== ====================================================== =============
Verdict        Meaning                                                Fails the run
============== ====================================================== =============
killed         it built and ran, and a check, an assertion or the     no
               cycle watchdog failed
survived       every test passed, and no eqy proof passed             yes
proved         survived, and its eqy proof passed in the same run     no
waived         survived and is listed in ``waivers.tsv``              no
no build       compilation or elaboration failed                      yes, remove the row
line gone      the old text is no longer in the file                  yes, remove the row
no verdict     a wall-clock time-out, a missing log, or a failure     yes
               with no failed check in the log
============== ====================================================== =============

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
  ``item.addr``, so the chain registers are split into bits and bits 15 to 23 are left unmatched.
- ``jnp_acc_intake.eqy`` proves m35. ``t1_column_mask`` differs in its top bits and is left
  unmatched. The tile queue (``jnp_fifo``) is read as a black box on both sides to keep the
  partition count near 140.

Every job uses the ``sat`` strategy with a depth of 2. We checked each job against a fault that
does reach the outputs, and eqy failed it as it should.

Settings
~~~~~~~~

Variable               Default                      Use
MUTANT_UNITS           every unit                   units to draw or run
MUTANT_TABLE           ``dv/mutants/mutants.tsv``   table to draw into or run
MUTANT_WAIVERS         ``dv/mutants/waivers.tsv``   waivers
MUTANT_PROOFS          ``dv/mutants/proofs.tsv``    equivalence proofs
MUTANT_PROOF_TIMEOUT   600                          wall-clock limit of a proof, in seconds
MUTANT_PROOF_JOBS      2                            partitions eqy checks at once
EQY                    ``eqy``                      equivalence checker, set in ``tools/tools.mk``
MUTANT_DIR             ``build/mutants``            copies, logs and verdicts
MUTANT_BASELINE        not set                      test folder of an earlier ``make test`` on the tree
MUTANT_JOBS            number of cores              rows run at once, never above the cores
MUTANT_SEED            ``jujube``                   key of the shuffle
CONTROL_COUNT          15                           control rows added by a draw
DATA_COUNT             15                           data rows added by a draw
TEST_TIMEOUT           900                          wall-clock limit of a test, in seconds

Results
~~~~~~~

The table holds 68 rows. Rows leave it only when their line is gone, and rows whose line moved follow it by
their old text. ``make mutants MUTANT_UNITS="regs cmd dma spad seq recoder monitor dist pe acc vpu"`` on the
design as it stands gave 65 killed and 3 proved, with no survivor, no waiver and no row without a verdict.
The proofs:

===== ======== ========================================================================
Row   Verdict  Reason
===== ======== ========================================================================
m21   proved   eqy, ``jnp_seq_act.eqy``
m24   proved   eqy, ``jnp_seq_act.eqy``
m35   proved   eqy, ``jnp_acc_intake.eqy``
===== ======== ========================================================================

The only RTL file added since the last draw is ``rtl/common/jnp_reset_stage.sv``, a single flop. The
common library is not among the units that the draw takes lines from, so it has no row.

Layout and gate level
---------------------

The block holds about 2.6 million cells, far past what the router takes in one run, so ``make pnr`` lays
out the units of ``jnp_top`` one at a time. Each unit is synthesized alone with the parameter values of
its instance in ``jnp_top``. The PE array is laid out in two levels: ``jnp_pe`` is laid out alone as a
block, and ``jnp_pe_array`` holds 64 copies of that layout as macros beside its own logic (below). No
unit is laid out at a reduced size. Every layout uses the one configuration ``syn/config.mk`` and the
block's constraints ``syn/jnp_top.sdc``: a 2,500 ps clock, a maximum input and output delay of 40% of the
period and a minimum of 5% on the AXI ports, irq, fault and rst_n, and the port budgets and the hold offset
of the microarchitecture notes (section Port budgets) on the ports between units, all counted from the
clock arrival that the SoC gives the registers across the port (below). The router's flow times the ASAP7
slow (WC) and fast (BC) corners together. A unit passes with every net routed, no DRC violation after
detailed routing, no negative setup or hold slack at either corner, and a proof by the equivalence checker
that its routed netlist equals its RTL. ``tools/README.rst`` gives the steps.

The clock has 50 ps of setup uncertainty and 20 ps of hold uncertainty. With 50 ps for hold as well,
``jnp_cmd`` and ``jnp_pe`` ended with -13.6 ps and -10.9 ps of hold slack at BC, and a 30 ps hold repair
margin on top of it ran hold repair out of buffers on ``jnp_recoder``, ``jnp_cmd`` and ``jnp_dma``.

The SoC balances its clock tree against the tree of the block, so the registers on the far side of a port
see the clock edge about as late as the registers inside. The port delays therefore count from a virtual
clock with a source latency of 300 ps, which the router keeps after the tree is built. Until then the real
clock carries the same 300 ps as ideal latency, and the built tree takes its place. The value is the same
for every unit, so a unit whose tree is much shorter than 300 ps loses hold margin at its outputs, and one
whose tree is much longer loses setup margin at its outputs and hold margin at its inputs. The trees of
``jnp_regs`` and ``jnp_monitor`` take 272 to 296 ps at WC and 142 to 156 ps at BC, and that of ``jnp_spad``
up to 626 ps and 387 ps.

The minimum delays of the ports between units follow the hold offset of the Port budgets section, so a
signal's source and sink check the same moment and no gap is left between them. Each unit pays for the
difference between its own tree and the 300 ps in hold buffers: a short tree at its outputs at BC, a
long one at its inputs at WC. The scratchpad's requests hold from 50 ps after the SoC clock arrival
instead of -125 ps, because its input hold buffers lie on the paths that also carry its request-to-grant
logic. With an offset of 25 ps it missed setup at WC by 73.5 ps, and with 50 ps it passes. The DMA engine
then needs about 29,000 hold buffers, more than twice the default limit of hold repair, which ``syn/config.mk`` lifts for it.
Between the two there is little room: at an offset of 50 ps with the default limit the DMA engine missed
hold at BC by 12.1 ps, and at 0 ps it passes with the default limit. The sequencer's fetches hold from
25 ps, because at 50 ps its request addresses missed hold at BC by 9.7 ps, and by 13.4 ps with a hold
margin of 30 ps, where setup at WC held its hold buffers back. The scratchpad passes with the sequencer's
fetches at 25 ps as well as at 50 ps.

Floorplans use 40% core utilization and a placement density of 0.55. ``jnp_dma`` gets 25%, because at
40% detailed routing left 1,432 violations beside the pins of its macros, and ``jnp_vpu`` gets 25% as
well, because at 40% it left 48 violations at the pin edges of its macros.
``jnp_dist`` gets 36% and ``jnp_spad`` 68% at an aspect ratio of 0.64, because 94% of the cell area of
the scratchpad is macros (both below).

After macro placement, ``syn/macro_tracks.tcl`` moves every macro by less than one track pitch, so that
the edge that carries its pins lies on an M5 track and its pin centers lie on M4 tracks. The router
reaches the pins of ``fakeregfile_128x64`` with a via from M5, and those pins end 24 nm from the macro's
own M4 power straps and 76 nm from its M4 obstruction. With the pin edge off the track, the via's M4
shape came too close to either, and the router could not clear the violations. Each of these macros
also takes 210 pins out of one 33.6 um edge, so the units that hold them (``jnp_dma``, ``jnp_dist`` and
``jnp_vpu``) give them 6 um of halo on the left and right instead of 2 um, and ``jnp_vpu`` 10 um.

Where a unit sets ``MACRO_PIN_KEEPOUT`` in ``syn/config.mk`` (``jnp_dma`` and ``jnp_vpu``, 0.5 um), the same script also
blocks M5 within that distance of each macro's pin edge, along the span of its pins. The router then
reaches every pin with an M4 wire from outside and drops its vias farther out, where each pin has a track
of its own. Without the keepout, the router dropped vias straight onto the pins, which are 144 nm apart,
from the single M5 track at the pin edge, and broke that track's end-of-line rules.

The macro placer packed the 192 ``fakeregfile_128x64`` macros of ``jnp_dist`` with pin edges a few um from
the backs of other macros, and its placement does not look at the core grid's M5 straps, which come in
VDD and VSS pairs every 5.4 um and run over the macros. A strap pair over or beside a pin edge takes the
M5 tracks that the pin vias need. ``syn/dist_macros.tcl`` therefore places the macros of ``jnp_dist``
itself:

- Eight pairs of columns stand back to back with their pins outward, so every pin edge faces a channel
  of about 30 um and no other macro.
- A column holds three stacks of four macros. The four row tiles of one tile column of a weight bank
  share a stack, so their read multiplexer sits beside it.
- Every pin edge lies between two strap pairs, at least 2.2 um from either. In the first layout of the
  column pairs, placed without this step, 3 of the 17 pin edges lay within 0.2 um of a strap pair, and
  that layout was stopped before routing.
- The six ``fakeregfile_32x46`` macros of the row buffer stand at the right edge, facing the last channel.

The unit also gets 36% core utilization with an aspect ratio of 1.15 and rows that keep 4 um from every
macro (``MACRO_ROWS_HALO_X``). Its nets are routed up to M9 instead of M7, with the M8 and M9 parasitics
of ``syn/layer_rc.tcl``, because routed up to M7 it missed setup at WC by 49.8 ps on a reset path behind
a chain of hold buffers, and without those parasitics the estimates put its clock tree 100 ps early at WC.
``syn/port_path_pins.tcl`` puts the ports of every port-to-port path of the unit in one group before pin
placement. Without it the pin placer put ``row_in.meta[15]`` and ``row_in.ready`` on opposite edges of the
die, and that path missed timing by 196 ps after placement and by 47.8 ps after clock tree synthesis.

Every Min Step violation that detailed routing left in ``jnp_dist`` has one form. The router moves a wire
from one M8 track to the next with a wrong-way M8 jog 40 nm wide, and where that jog meets a VIA78, whose M8
pad is 54 nm wide, the pad sticks out of the jog by 7 nm on each side, or by 19 nm on one side when the via
sits off the jog's center. Both steps are shorter than the 40 nm minimum step of M8. The router's
iterations do not count them, so only its final check finds them. After detailed routing,
``syn/route_repair.tcl`` rips up the nets of each violation in the router's report and routes them again.
From the second round it also takes every net whose wire comes within 2 um of a violation, for up to three
rounds, and a round that follows one without progress also keeps those nets off a block of 20 nm around
each violation on its layer for that route. It ends with the router's check of the whole design and
stops the flow if that check finds a violation that the last route did not report, so the count that
``make pnr`` judges is that of the whole layout. In the passing run the main route left two violations on
one net. Routing that net again left both, and the second round, which routed 1,089 nets within 2 um
again around two blocks, cleared them.

The macro placer stacked the 64 ``fakeram7_2048x39`` macros of ``jnp_spad`` in three rows with no rows of
cells between them, above a strip of logic. The clock tree then reached the clock pins of the upper rows
through nets of hundreds of um with slews of about 1.3 ns, and it was built to that delay, in 21 levels and
830 to 880 ps at WC. Options of clock tree synthesis alone (skew and slew limits, M9 for the trunks) left
the same 17 slow nets. ``syn/spad_macros.tcl`` therefore places the macros in two rows of 16 back-to-back
pairs, with channels of 4.4 um between pairs, above a band of logic about 120 um high along the bottom edge.
Both rows are mirrored, so the clock pin of every macro, at the top of its pin edge, faces rows of cells.
The lower row faces the band and the upper row a 10 um channel between the rows. ``syn/spad_pins.tcl``
keeps the 371 ports of the request-to-ready paths in one group, which the pin placer puts on the bottom edge
beside the band, and puts the clock pin in the middle of that edge. Before this the ready paths ran between
pins 580 um apart, and buffers and wire took 730 ps of the path from ``vpu_rd.req_wmask`` to
``dma_wr0.req_ready``. Hold is repaired to 5 ps and setup to 180 ps, because the estimate after global
routing puts the WC tree about 120 ps later than extraction does (758 to 774 ps against 635 to 656 ps).
Without the setup margin the paths from the request valids to the bank request registers lost that much
after routing and missed by 75.4 ps, and with 10 ps and 150 ps ``dma_rd.req_addr`` ended 3.8 ps short. The tree now has 15 levels and
reaches the registers 474 to 626 ps after the source at WC and 298 to 387 ps at BC. It still lies past the
SoC's clock arrival of 300 ps, so the paths from the input ports need delay for hold, and hold repair added
about 44,000 buffers (23% of the cells).

The units below were laid out by a plain ``make pnr`` from commit 4f94af3, on four threads. Its run of
``jnp_acc`` stopped when the disk filled and was repeated alone from the same commit. Slack is in ps, at the slow (WC) and fast (BC) corners, and areas are in um2. Cells and cell area
count every cell but fill, tap and decap cells, and utilization is the flow's own figure for the core.

================ ======= ========= ========= === ======== ======= ======== ======= === ======== =========== =======
Unit             Cells   Cell area Die area  Use WC setup WC hold BC setup BC hold DRC Unrouted Equivalence Verdict
================ ======= ========= ========= === ======== ======= ======== ======= === ======== =========== =======
``jnp_recoder``  8,770   1,061     2,372     50% 127.9    45.5    218.9    8.4     0   0        proved      pass
``jnp_regs``     6,833   744       1,500     56% 290.2    23.5    370.5    11.7    0   0        proved      pass
``jnp_monitor``  11,222  1,650     4,096     44% 146.2    24.4    215.0    7.3     0   0        proved      pass
``jnp_seq``      32,941  3,883     7,662     54% 47.9     41.5    155.4    19.6    0   0        proved      pass
``jnp_cmd``      33,481  5,058     11,098    48% 41.5     39.4    266.8    8.2     0   0        proved      pass
``jnp_pe``       35,032  5,166     11,333    48% 257.3    42.6    492.7    8.8     0   0        proved      pass
``jnp_pe_array`` 493,426 780,348   1,289,737 61% 53.1     36.4    332.5    9.3     0   0        proved      pass
``jnp_dma``      85,873  14,786    48,053    32% 46.8     55.9    214.2    5.5     0   0        proved      pass
``jnp_acc``      210,218 55,931    130,468   44% 157.7    36.3    236.8    4.7     0   0        proved      pass
``jnp_vpu``      335,714 51,345    185,515   28% 7.3      26.2    261.6    5.9     0   0        proved      pass
``jnp_dist``     243,790 82,092    208,738   40% 16.9     45.4    310.7    12.1    0   0        proved      pass
``jnp_spad``     192,051 237,402   342,264   70% 63.8     36.4    453.4    3.6     0   0        proved      pass
================ ======= ========= ========= === ======== ======= ======== ======= === ======== =========== =======

The router's estimate before extraction puts the BC tree 12 to 45 ps later than extraction does, so hold
repair sees some paths meet that then miss after routing, and ``jnp_seq``, ``jnp_cmd``, ``jnp_dma``,
``jnp_dist``, ``jnp_spad``, ``jnp_vpu`` and ``jnp_pe_array`` repair hold with a margin (``syn/config.mk``
gives each reason). ``jnp_dist`` also repairs setup to 100 ps, because that estimate puts its WC tree up to
130 ps later than extraction, and without the margin it missed setup by 71.7 ps.

``jnp_vpu`` passes with 7.3 ps of setup slack at WC and 5.9 ps of hold slack at BC. Its request valids
come from their registers and its write readies select only registered steering masks and layer-end flags
(Jujube-NPU microarchitecture, section Post-processor), so no path runs from ``ctl.flush`` to a request
valid, and the hold buffers at its ready inputs lie on short paths. The router's estimate before routing
puts its WC tree 70 to 90 ps later than extraction does (492 to 539 ps against 402 to 472 ps), and hold
repair after global routing left request outputs to the scratchpad up to 30.4 ps short of hold at BC after
routing. The router therefore repairs its setup and hold once more on extracted parasitics after detailed
routing, to margins of 5 ps, routes the changed nets again and checks the whole design
(``tools/pnr_routed_repair.tcl``). ``jnp_dma`` takes the same step, because its request valids to the
scratchpad (for example ``spad_wr1.req_valid``, a short path from a queue head through three gates and a
chain of hold buffers) ended 2.9 ps short of hold at BC after extraction with hold repaired to 30 ps
before routing, and 2.6 ps short with 40 ps. With the step it passes with 5.5 ps at BC.

``make pnr`` gives the equivalence checker ``PNR_CORES`` threads. With no thread count, the check of
``jnp_acc`` left 10 compare points undecided after 3,600 s (four bits of a beat counter in the intake and
four of the dropped-group count in the speculation stage), and on two threads it passed in 11 minutes.

PE array
~~~~~~~~

The PE array is laid out in two levels. ``jnp_pe`` is laid out alone as a block, with its nets up to M5,
the platform's grid for a block, whose supply pins lie on M5, and its pins on all four edges, and the flow
then writes its abstract: a LEF view, a timing model for each corner from the extracted layout, and its
GDS. ``jnp_pe_array`` is synthesized with ``jnp_pe`` as a black box timed by that model, and
``syn/pe_array_macros.tcl`` places the 64 PEs in an 8 by 8 grid with channels of at least 30 um. The
columns step by whole pitches of the grid's M5 straps (2.16 um), so that no strap lies at a pin edge, and
``syn/pe_array_tracks.tcl`` puts the PE's M5 pins on M5 tracks and its M4 pins on M4 tracks. With the pin
edges a quarter track off, detailed routing stopped on 13,136 unreachable pins. Its routed netlist is
compared with its RTL with the PEs as boxes, and every PE is proved against its RTL in the run of
``jnp_pe``.

The array's own logic lies in the channels: the input registers of the rows (one copy a column), of the
queue lanes and of the decision, the request registers and the pick of the drain, the column registers,
the output queue and the idle registers. Every path across the array starts or ends at one of them
(Jujube-NPU microarchitecture, section Port budgets). Its nets cross the PEs on M6 to M9, and before
global routing the signal wires are priced as M7 (``syn/pe_array_rc.tcl``), because at the platform's
value timing repair built chains of 30 to 50 buffers. The clock, ``rst_n``, ``ctl.flush`` and the
decision enter at the middle of the bottom edge, beside the drain port, ``ring_ok`` and the idle flag
(``syn/pe_array_pins.tcl``). The pin placer had put the clock near a corner, 1.9 mm from the farthest PE.

The array's clock tree reaches its registers 1.1 to 1.5 ns after the source at WC. Its ports count from a
SoC clock generated at the clock pin of its ``ring_ok`` register (``tools/pnr_follow.tcl``), so they
follow the tree at each corner. The router's own follow of the virtual clock gives one latency for both
corners, which cost the outputs 770 ps of setup at WC and asked for about 700 ps of hold buffers at the
inputs. Registers elsewhere in the tree see the clock up to about 400 ps from that point.

Detailed routing leaves Min Step violations on M8 of the form described above for the distribution network.
``syn/route_repair.tcl`` routes the violating nets again for up to ten rounds, and not their neighbors,
because the nets near a violation include broadcast nets across the whole array. In a trial, a round that took
the nets within 2 um as well routed 134,529 nets again and left 3,069 violations where it had found 620. Hold
is repaired to 20 ps, because with no margin an input to the lane registers ended at -15.8 ps at BC after
extraction, and setup to 50 ps, because the estimate after global routing put the broadcast nets up to 1.1 ns
later than placement did.

The PE array passes with 53.1 ps of setup slack and 36.4 ps of hold slack at WC, and 332.5 ps and 9.3 ps
at BC. Of its 493,426 cells, 435,110 are buffers of timing repair (46,437 um2), most of them on the nets
from its registers to the 64 PEs. Detailed routing left 792 Min Step violations, and the repair took them
to 7 and then 6 on 4 nets, which stayed when those nets were routed again. The next round kept the 4 nets
off blocks of 20 nm around each violation on M8 and left 2 on one net, and a round later the same step
cleared them (the blocks are taken out again before the check of the whole design).

Gate level
~~~~~~~~~~

``tb_top`` reaches into the design's hierarchy (the scratchpad backdoor, the idle flags of internal
interfaces, a PE's product) and builds its instances with INSTANCE_ID 1 and 2, so it cannot be built
around the netlist of ``make synth``, which has none of those names and INSTANCE_ID 0. Two testbenches in
``dv/gate`` use the block's ports alone, with the AXI4-Lite host and the AXI4 port model of ``tb_top``,
and build around the RTL and the netlist alike. Every flop and macro of the netlist starts unknown. Both
benches hold rst_n low for four cycles and require every control output (irq, fault and each valid and
ready of both AXI ports) to be low from the first reset edge on and known at every edge after it. They
share that check in ``tb_control_check``, which reports the first unknown output once.

- ``tb_gate`` reads the ID register and the reset values of six registers, checks that an unmapped read
  answers SLVERR with data 0, waits for INIT_DONE, checks byte lanes and a write mask, and raises and
  clears the doorbell-ignored interrupt. Expected values are those of the register map in the
  specification. The memory port is held idle.
- ``tb_ports`` runs one job, a dense INT8 3x3 convolution of 8x8x16 to 16 channels with padding 1. The
  job's own transfers load the activations, weights and requantization entries from the memory model
  into the scratchpad and store the outputs back. The memory model applies random latency, reordering
  and backpressure. After the interrupt the bench compares every byte that the design or the reference
  model stored, and checks STATUS, ERR_CODE, ERR_ADDR, RING_HEAD, IRQ_STATUS, FAULT_STATUS, both
  correctable-error counters, JOB_CYCLES against the interrupt, and the skip, tile and monitor registers
  against the model's choices. On the RTL it is the test ``top_ports_conv`` of ``make test``.
- ``tb_ports`` with ``+recovery`` (the test ``top_ports_recovery``) first runs a job of two layers, the
  convolution and a copy of it with its own operands and outputs in memory and its own scratchpad
  regions, from a memory of a fixed 64-cycle latency. One weight beat of the copy is answered SLVERR,
  which arrives while the first layer computes. The bench checks STATE FAILED, code AXI_READ with
  ERR_CODE.LATER one below the failing responses seen at the port, ERR_ADDR against the ARADDR of the
  failing burst, RING_HEAD at the job's tail, IRQ_STATUS FAILED alone with irq high, FAULT_STATUS 0 with
  fault low throughout, JOB_CYCLES, no burst outstanding at the interrupt, no AR, AW or strobed W beat
  more than four cycles after the failing response, no store of the copy, and FAILED within ``L + 786``
  cycles of the failing response. A store of the first layer before the error fails the test, because the
  error would then miss the compute. The host clears IRQ_STATUS.FAILED and rings the doorbell once more,
  and the convolution runs from the next entry with the checks above, against the model, on the random
  memory.
- With ``+store_error`` as well (``top_ports_recovery_store``) the B response of one output beat of the
  first layer is SLVERR instead, which arrives while the copy computes, and the failed job must show
  AXI_WRITE with the AWADDR of the failing burst. The other checks and the convolution after it are those
  of ``top_ports_recovery``.

The cell models change a flop's output in the same time step as the clock edge, so the netlist is
clocked 0.2 ns after the testbench and its inputs arrive 0.5 ns after the testbench drives them. The
testbench then samples settled outputs, as it does on the RTL. The cells have zero delay.

``make gates`` ran on the netlist of the ``make synth`` run of the current RTL (2,746,412 cells, 542,761
registers; README, Measured results). All four runs passed: ``tb_gate`` at cycle 2,114, ``tb_ports`` in 3,138
cycles with every stored byte and job register equal to the reference model (38.2 s of simulation CPU), and
the two recovery runs in 3,724 cycles (``top_ports_recovery``) and 4,177 cycles
(``top_ports_recovery_store``), each with the failed job and the convolution after it checked as above. On an
earlier netlist of the block, a copy of the netlist with the inverter that drives bit 3 of ``m_axi_wdata``
turned into a buffer failed the job run with 26 stored bytes wrong and W beats that changed before their
handshake, and a copy of ``tb_gate``'s netlist whose cells were cut from rst_n failed with every control
output unknown in reset, which shows that the netlist ran rather than the RTL.

No other test runs at gate level, because the other top-level tests use the hierarchy. Recovery is run at
gate level from AXI errors alone. The routed
netlists of ``make pnr`` were not simulated. Each is proved equal to its RTL instead.
