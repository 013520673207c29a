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
- INT4, INT8 and INT16 activations and weights in any pairing, recoded into signed radix-16 slices. Zero
  slices of either operand are skipped (mode A skips activation slices, mode W weight slices), and a
  sparsity monitor picks the mode and the slice order (merged or high-first) for every super-tile.
- Per-channel requantization (32-bit multiplier, right shift, rounding to nearest with ties away from zero,
  saturation), bias, ReLU, a piecewise-linear activation table, and 2x2 or 3x3 max and average pooling
  with stride 1 or 2 on the output.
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
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad, SKIP_MODE and SLICE_ORDER auto | at least 85% of 512 a cycle | 99.9% (226,084 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 55.6% (125,503 cycles) of the MAC-bound minimum (225,792 cycles), which is stricter | `make test T=top_perf_conv_half_zero` |
| Same layer, forced mode W | reported only | 48.4% | `make test T=top_perf_conv_mode_w` |
| 1x1 conv 56x56x64 to 64, INT8 | at least 85% (architecture budget) | 92.1% | `make test T=top_perf_feed` |
| Matrix multiply 3136x64x64, INT8 | at least 85% (architecture budget) | 92.9% | `make test T=top_perf_feed` |
| Depthwise 3x3 56x56x64, INT8 | at least 25% (architecture budget) | 16.2% | `make test T=top_perf_feed` |
| Weight-sparse layer (half the weight slices zero) in auto mode | below the dense cycle count | 7,422 against 4,901 dense cycles | `make test T=top_modes_wgt_sparse` |
| Mode W with the weight buffer (`HOLD_WEIGHTS`, off in `jnp_top`), feed path alone | dense at least 85%, half-zero weights below dense | 96.9% dense, 80.7% of the mode A dense cycles | `make test T=feed_hold_mode_w_perf` |
| High-first against merged order, INT16 x INT8 3x3 8x8x32 | at most 4.0 times | 2.23 times | `make test T=top_modes_high_first` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA store, contiguous, 300-cycle memory | reported only | 10.2 GB/s | `make test T=top_perf_dma_store` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Descriptor fetch gap, ring of 24 small 1x1 layers, 300-cycle memory | no gap | 0 cycles | `make test T=top_ring_gap` |
| Elementwise add, INT8, 32x32x64 | one beat a cycle | 0.99 beats a cycle | `make test T=top_perf_vpu_add` |
| Same add with INT16 outputs | one beat a cycle | 0.928 beats a cycle | `make test T=top_perf_vpu_int16` |
| Scrub read wait with clients busy every cycle | at most 18 cycles | 18 cycles | `make test T=spad_scrub_busy` |
| Error detection to ready | at most 2,000 cycles | 459 cycles at most | `make test T=top_err_abort` |
| Synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | worst slack -642 ps (unbuffered), -338 ps with the layout estimate; 2,762,253 cells, 712,816 um2, 72 fakeram7_2048x39, 646 fakeregfile_32x46, 77 fakeregfile_128x64 | `make synth` |
| Line and branch coverage, 10 top-level tests under Verilator | reported only | 85.2% of lines, 83.7% of branches | `make coverage` (command in `doc/verification.rst`) |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed or proved, at most two waived | 49 rows: 46 killed, 3 proved equivalent, none waived | `make mutants` |

`make test` ran 142 simulation tests (139 passed, 3 known failures) and the model cross-check (432 cases)
in 924 s on 8 cores, above the ten minutes the flow aims at, and the whole of `.ci/run` on a clean clone
took about 22 minutes. Tests that use one instance of `jnp_top` are built with one (`+one_instance`), and
the longest tests start first. The forced mode W run of the 3x3 layer (`top_perf_conv_mode_w`, 759 s)
and the random ring tests (up to 645 s) set the tail.

The synthesis figures are for the design as it stands. The run before the last timing fixes of the PE,
the monitor, the post-processor and the accumulator unit gave -1,388 ps unbuffered and -169 ps with the
layout estimate; the fixes closed those paths, and the held patch, the broadcast buffer and the
speculation hooks added the new worst paths listed below. Place and route, hold timing and the fast
corner have not been run.

## Known issues

- Speculation is not enabled. The accumulator unit decides the ReLU rule and counts drops (`acc_spec_*`),
  and the PE array stops the lower passes of dropped groups (`pe_spec_*`), both behind `SPEC_BUILT`, which
  is 0 in `jnp_top`. The post-processor still forwards bias and multiplier sign only when it loads a
  parameter window, the distribution network does not hold its magnitude sums while the accumulator unit
  is not ready (with both units built, `top_random_ring_s1` hangs after the checker reports a changed
  sum), and the sums wrap instead of saturating. The max-pooling rule and the early end of a tile whose
  groups all drop are not built, and the forwarded multiplier carries only its sign, so a multiplier of 0
  would qualify. GROUPS_DROPPED stays 0.
- With speculation built, the PE array holds the lower drain round of every high-first tile until the
  decision, which costs a drain-bound layer the decision latency once a tile (`pe_high_first_stall`: 18,855
  against 19,622 cycles). A PE that has finished a dropped group before the decision has done its full
  work. `SPEC_BUILT` of the PE array and of the accumulator unit must be set together.
- Mode W is bound by the fetch ports in `jnp_top`, because every weight word is fetched once per array tile.
  A dense INT8 3x3 layer runs at 48.4% of the MAC rate in forced mode W, and a layer with half its weight
  slices zero takes 7,422 cycles in auto mode against 4,901 dense (`top_modes_wgt_sparse`, a known failure;
  `feed_mode_w_perf` is one too). The weight buffer of the distribution network (`HOLD_WEIGHTS`, 160
  register-file macros, about 44,000 um2) reaches 96.9% dense and 80.7% of the dense cycles with half-zero
  weights on the feed bench, but it is 0 in `jnp_top` until the reference model counts held weights once per
  super-tile.
- The specification leaves the tile shape of a layer and the issue order of super-tiles to the design. The
  testbench therefore accepts mode counters that the reference model reproduces for some tile shape of each
  layer, one of four issue orders and either held-patch setting of each job.
- Depthwise 3x3 reaches 16.2% against its 25% budget, because every 16-channel tile fetches its input patch
  through one port. Splitting the fetch across both ports needs the monitor to count each operand on each
  port.
- INT4 x INT4 layers gain almost nothing from zero activation slices (2,695 against 2,699 dense cycles,
  `make test T=top_modes_int4_sparse`).
- An elementwise add with INT16 outputs runs at 0.928 beats a cycle (`top_perf_vpu_int16`, a known failure
  against its 0.95 bound), because it keeps all four post-processor scratchpad ports busy and a bank
  conflict costs a cycle that no port makes up. A 32-word write queue gave 0.923.
- Pooling relies on output bands of eight rows arriving in order for every channel group. This holds for
  mode A, mode W and high-first tiles (`top_pool_types`), and any new tile order must keep it.
- DMA stores read one beat a cycle from the scratchpad, but the 16 write bursts in flight limit them to
  about 0.81 beats a cycle (10.2 GB/s) behind a 300-cycle write response.
- A job whose LAST layer has finished still waits for descriptor fetches past its LAST entry, so a memory
  that never answers one ends the job with WATCHDOG, or never ends it with the watchdog off.
- The scratchpad client wait bound of 32 cycles is measured (29 cycles at most), not proven.
- `make synth` misses 400 MHz (table above). The worst paths, with their unbuffered slack, are the held
  patch's read pipeline valid through the distribution network's ready into the sequencer's word fetch
  register (-642 ps) and into the patch queue words (-377 ps), the monitor's dense estimate (-417 ps,
  although the monitor alone meets timing by 63 ps), the PE's remaining-work counter of the speculation
  hooks (-393 ps), and rst_n, which arrives at 40% of the cycle, into the post-processor's operand queue
  count (-308 ps), the scratchpad bank operands (-90 ps) and the DMA read port head (-85 ps). The PE and
  monitor fixes were checked by unit synthesis before the whole run. The reset term stays in the ready of
  `jnp_fifo` and `jnp_skid`, because the checkers require every ready low in the first cycle that rst_n is
  low, which a registered ready cannot give. The design is about ten times the planned size, mostly PE
  pipeline and accumulator flops (the PE head register and decoded slice maps add about 1,130 flops a PE),
  and synthesis needs up to 7.5 GB.
- The specification has no idle flag per unit, so after every failed job the top-level tests read the idle
  outputs of the top's internal interfaces. It does not say whether elementwise add layers count in the
  TILES registers.
- Under Verilator only part of the suite runs (`dv/xfail_verilator.list`). `tb_top` takes about 21 minutes
  to build at `-O0` and runs about 85 cycles a second; 14 top-level tests pass there and the others have
  not been run. The accumulator backdoor is now kept in Verilator
  builds and translates there, but the tests that use it (the `acc_*` unit tests and four top-level tests)
  have not run under Verilator yet and stay listed. The new benches of this release (`acc_spec_*`,
  `pe_spec_*`, `feed_hold_mode_w_perf`) have not been run under Verilator either.
- `make test` takes about 15 minutes on 8 cores, above the ten minutes the flow aims at. The longest tests
  (`top_perf_conv_mode_w`, about 467,000 cycles, the random ring tests and `top_pool_types`) set the tail
  and exceed the 900 s `TEST_TIMEOUT` on a heavily loaded machine.
- `make formal` and `make pnr` do not exist yet.
