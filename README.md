# Jujube-NPU

Jujube-NPU is a signed bit-slice neural-network accelerator IP in SystemVerilog. It has 64 processing
elements of 32 signed 5x5 slice multipliers each (2,048 in all), a 512 KiB scratchpad with (137,128)
SECDED, an AXI4 DMA engine, accumulators with a mod-3 residue check, and a vector post-processor. It runs on
one 400 MHz clock in ASAP7. An SoC can place several instances, which differ only in `INSTANCE_ID`.

```
           AXI4-Lite                                  AXI4 256-bit manager
               |                                            ^   |
          +----v----+  job, abort   +---------+  transfers  +-+---v-+
   irq <--+  regs   +-------------->+   cmd   +------------>+  dma  |
 fault <--+         +<--------------+         | descriptors +---+---+
          +---------+ status, error +----+----+                 |
                                         | layer config         v
          +---------+  fetch ports  +----v----+  params   +---------+
          |   seq   +-------------->+  spad   +<--------->+   vpu   |
          +----+----+               | 16 banks|  outputs  +----^----+
               | words, tiles       +---------+                | output beats
          +----v----+   counts      +---------+           +----+----+
          | recoder +-------------->+ monitor |           |   acc   |
          +----+----+               +---------+           +----^----+
               | slice words                                   | drained groups
          +----v----+        rows, queue words           +-----+-----+
          |  dist   +----------------------------------->+ pe_array  |
          +---------+                                    +-----------+
```

## Features

- Layers from a descriptor ring in memory: 2-D convolution (kernels up to 7x7, stride 1 or 2, padding per
  side), depthwise convolution, matrix multiply and elementwise add.
- INT4, INT8 and INT16 activations and weights in any pairing, recoded into signed radix-16 slices; zero
  slices of the streamed operand are skipped.
- Per-channel requantization (32-bit multiplier, right shift, rounding to nearest with ties away from zero,
  saturation), bias and ReLU on the output.
- 4-D strided, unaligned DMA with 24 reads and 16 writes in flight.
- SECDED on the scratchpad and the accumulator SRAM, scrubber with poisoning, residue check of every
  finished tile, and containment of every error to its job with drain and recovery without a reset.

The specification of the ports and registers is `doc/interface.rst`. The microarchitecture is in
`doc/architecture.rst`, the design review in `doc/design_review.rst`, the verification flow in
`doc/verification.rst`, and the register offsets for software in `include/jnp_regs.h`.

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator and slang on the shipped build, `make test` runs every unit and top-level test of
`dv/tests.list`, and `make elab` checks the design as synthesis reads it for latches, loops and undriven or
multiply driven nets. `make mutants` runs the mutant table, with equivalence proofs for the mutants listed
in `dv/mutants/proofs.tsv`. `make synth` synthesizes `jnp_top` at the slow corner and reports area and timing.
`make test SIM=verilator` and `make coverage` run the tests under Verilator and measure line and branch
coverage. The tools and their versions are listed in `tools/README.rst`. `.ci/run` installs what the flow
needs and runs the test command and the mutants.

## Measured results

Each figure is printed by the make target named beside it. The targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad | at least 85% of 512 a cycle | 99.9% (226,084 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 53.8% | `make test T=top_perf_conv` |
| 1x1 conv 56x56x64 to 64, INT8 | at least 85% (architecture budget) | 46.8% | `make test T=top_perf_feed` |
| Matrix multiply 3136x64x64, INT8 | at least 85% (architecture budget) | 46.9% | `make test T=top_perf_feed` |
| Depthwise 3x3 56x56x64, INT8 | at least 25% (architecture budget) | 16.2% | `make test T=top_perf_feed` |
| Mode W, dense INT8 3x3 24x24x64 to 64, feed path alone | at least 85% | 47.8% | `make test T=feed_mode_w_perf` |
| High-first against merged order, INT16 x INT8 3x3 8x8x32, feed path alone | at most 4.0 times | 3.84 times at most | `make test T=feed_high_first_perf` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA store, contiguous, 300-cycle memory | reported only | 10.2 GB/s | `make test T=top_perf_dma_store` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Descriptor fetch gap, ring of 24 small 1x1 layers, 300-cycle memory | no gap | 0 cycles | `make test T=top_ring_gap` |
| Elementwise add, INT8, 32x32x64 | one beat a cycle | 0.99 beats a cycle | `make test T=top_perf_vpu_add` |
| Same add with INT16 outputs | one beat a cycle | 0.92 beats a cycle | `make test T=top_perf_vpu_int16` |
| Scrub read wait with clients busy every cycle | at most 18 cycles | 18 cycles | `make test T=spad_scrub_busy` |
| Error detection to ready | at most 2,000 cycles | 459 cycles at most | `make test T=top_err_abort` |
| Synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | worst slack -1,455 ps (unbuffered), -12 ps with the layout estimate; 2,464,157 cells, 651,070 um2, 72 fakeram7_2048x39, 646 fakeregfile_32x46, 47 fakeregfile_128x64 | `make synth SYNTH_MEMORY_MAX_BITS=10240` |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed or proved, at most two waived | 44 rows: 39 killed, 3 proved equivalent, 2 waived | `make mutants` |

`make test` ran 126 simulation tests (106 passed, 20 known failures) and the model cross-check (432 cases)
in about 16 minutes on 8 cores, above the ten minutes the flow aims at. The whole of `.ci/run` took about
18 minutes.

The synthesis figures come from a run on the design before the last timing fixes (the PE ring write
select, the FIFO head register, the DMA read slot, the descriptor check multiply, the scratchpad reset
gating and the counter carries). Those fixes were checked by unit synthesis and simulation only.
Line and branch coverage has been measured for a few units only (`doc/verification.rst`). Place and route,
hold timing and the fast corner have not been run.

## Known issues

- Pooled layers are refused. The pooling stage (a buffer of 640 partial windows in the post-processor) is
  built and passes the post-processor unit test, and `top_pool_int4` passed with validation opened in a
  copy of the tree, but `top_pool_int8`, `top_pool_int16` and `top_pool_types` had not finished there, so
  validation still refuses every pooled layer with sub-code POOL. The four `top_pool_*` tests are known
  failures, and `top_layer_pool` checks no pooled output. Pooling relies on 8-row output bands arriving in
  order.
- Mode W and high-first order run in the feed path, the PE array and the accumulator unit, and the monitor
  applies the choice rule of the specification, but `jnp_top` builds the monitor with mode W and high-first
  order disabled, so every super-tile runs in mode A and merged order. TILES_MODE_W, TILES_HIGH_FIRST and
  GROUPS_DROPPED stay 0. The `top_modes_*` tests that check these counters, the monitor's choice or the
  high-first cycles are known failures, although their outputs match the reference model. The random ring
  tests and the mode tests still expect the counters of a design without mode W, so they must be updated
  before the modes are enabled.
- Mode W fetches every weight word once per array tile and is bound by the fetch ports. A dense INT8 3x3
  layer runs at 47.8% of the MAC rate (`feed_mode_w_perf`, a known failure), and a weight-sparse layer never
  runs below the dense mode A cycle count. Weights must be reused across the tiles of a super-tile to meet
  either target. The monitor's estimates do not model this bound.
- High-first order fetches both operands again for every slice position, so INT16 x INT8 layers take up to
  3.84 times the merged cycles (the specification guarantees at most 4.0).
- Speculation is not built. The post-processor forwards bias and multiplier sign when it loads a parameter
  window, not before a tile's top pass ends.
- 1x1 convolution and matrix multiply at INT8 reach 46.8% and 46.9% of the MAC rate, because the activation
  patch is fetched again for every channel group. The held patch that reaches 93.6% on the feed bench
  (`make test T=feed_hold_perf`) is off in `jnp_top`, because it changes what MONITOR_ZEROS_ACT counts.
  Depthwise 3x3 reaches 16.2% against 25%, because every 16-channel tile fetches its input patch through
  one port.
- `top_err_acc_ded` and `top_err_watchdog_acc` are known failures. The post-processor now takes INT16
  outputs at full rate, so the tiles of their layer never wait in the accumulator SRAM and the backdoor
  flips find no word in use. Their stimulus must route tiles through the SRAM (for example mode W tiles,
  once mode W is enabled). Accumulator double-bit errors are still covered by the unit tests (`acc_ecc`,
  `acc_ecc_banks`, `acc_ded_hf`).
- INT4 x INT4 layers gain almost nothing from zero activation slices (2,705 against 2,708 dense cycles,
  `make test T=top_modes_int4_sparse`).
- An elementwise add with INT16 outputs runs at 0.92 beats a cycle (`top_perf_vpu_int16`, a known failure
  against its 0.95 bound), because it keeps all four post-processor scratchpad ports busy and a bank
  conflict costs a cycle that no port makes up.
- DMA stores read one beat a cycle from the scratchpad, but the 16 write bursts in flight limit them to
  about 0.81 beats a cycle (10.2 GB/s) behind a 300-cycle write response.
- A job whose LAST layer has finished still waits for descriptor fetches past its LAST entry, so a memory
  that never answers one ends the job with WATCHDOG, or never ends it with the watchdog off.
- The scratchpad client wait bound of 32 cycles is measured (29 cycles at most), not proven.
- `make synth` misses 400 MHz (table above). The worst paths are in the PE (queue head to the first
  multiplier stage, the queue credits to the distribution network, the accumulate), the post-processor
  multiplies and its reset terms, the monitor's estimate, the accumulator region entry and the reset in
  shared FIFO and skid ready terms. The design is about ten times the planned size, mostly PE pipeline and
  accumulator flops, and synthesis needs up to 7.5 GB. The measured design needed
  `SYNTH_MEMORY_MAX_BITS=10240` for the transposer store, which has since been rewritten as flops.
- The specification has no idle flag per unit, so after every failed job the top-level tests read the idle
  outputs of the top's internal interfaces. It does not say whether elementwise add layers count in the
  TILES registers.
- Under Verilator only part of the suite runs (`dv/xfail_verilator.list`). The top-level testbench is
  translated, but its C++ holds one process of about 229,000 lines that did not compile within 34 minutes,
  so no top-level test and no top-level coverage has run under Verilator.
- Two mutants (m45, m46) are waived as equivalent by reasoning: they change the monitor's estimate only for
  a super-tile of 2^26 or more words of an operand. No assertion checks that bound, and eqy cannot assume it.
- `make formal` and `make pnr` do not exist yet.
