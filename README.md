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
- High-slice-first output speculation: after the top slice pass, output groups that ReLU or max pooling
  provably makes irrelevant skip their lower passes, with bit-exact results.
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
make -j3 lint test elab
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator (`-Wall`) and slang on the shipped build, Verilator's lint pass over every testbench with the options of its builds, the formatter check of every RTL and testbench file, and the SECDED tables against their generator | yes |
| `make test` | every unit and top-level test of `dv/tests.list` in the simulator, and the reference model against NumPy and onnxruntime | yes |
| `make elab` | the design as synthesis reads it, with no latch, loop, undriven or multiply driven net | yes |
| `make formal` | the SymbiYosys proofs of `formal/` (FIFO, skid buffer, PE queue credits, scratchpad bank arbitration, DMA bursts, reorder buffer and drain, the command processor's error-to-failure sequence and the drain of the feed units) | yes |
| `make coverage` | line, branch and cover point coverage of the unit benches under Verilator, at least 90% | yes |
| `make mutants` | the mutant table of `dv/mutants/`, with equivalence proofs for the rows of `proofs.tsv` | yes |
| `make coverage-full` | coverage over every test, the top-level tests included | no |
| `make synth` | `jnp_top` synthesized at the ASAP7 slow corner, with area and timing by unit | no |
| `make pnr` | the units of `jnp_top` laid out one at a time, the PE array in two levels with the PE's own layout as 64 blocks, each routed netlist proved equal to its RTL | no |
| `make gates` | the netlist of `make synth` run from unknown state in the simulator, with a register test, a convolution job at the ports, and the same job after a job failed on a load and on a store error | no |

`.ci/run` installs what the flow needs and runs the test command, the proofs, the coverage and the mutants.
The tools and their versions are listed in `tools/README.rst`.

## Measured results

Each figure is printed by the make target named beside it. The targets are the specification's, or the
architecture's budget where that is said.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad, SKIP_MODE and SLICE_ORDER auto | at least 85% of 512 a cycle | 99.9% (226,094 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 55.8% (125,977 cycles) of the MAC-bound minimum (225,792 cycles), which is stricter | `make test T=top_perf_conv_half_zero` |
| Same layer, forced mode W | at least 85% of 512 a cycle, as in mode A | 99.3% (227,435 cycles) | `make test T=top_perf_conv_mode_w` |
| 1x1 conv 56x56x64 to 64, INT8 | at least 85% (architecture budget) | 90.0% | `make test T=top_perf_feed` |
| Matrix multiply 3136x64x64, INT8 | at least 85% (architecture budget) | 90.4% | `make test T=top_perf_feed` |
| Depthwise 3x3 56x56x64, INT8 | at least 25% (architecture budget) | 24.5% (14,386 cycles) | `make test T=top_perf_feed` |
| Depthwise 3x3 48x48x64 INT8, stride 2 | reported only | 9.96% (6,507 cycles) | `make test T=top_review_depthwise_stride2` |
| INT4 x INT4 3x3 conv 16x8x64 to 64, mode A, activations with 50% zero slices | below the dense cycle count | 2,117 against 2,756 dense cycles (76.8%) | `make test T=top_modes_int4_sparse` |
| Weight-sparse layer (half the weight slices zero) in auto mode | below the dense cycle count | 4,798 against 4,908 dense cycles | `make test T=top_modes_wgt_sparse` |
| Mode W, 3x3 conv 24x24x64 to 64 INT8, feed path alone | dense at least 85%, half-zero weights below dense | 96.9% dense, 80.5% of the mode A dense cycles (95.3% in auto mode) | `make test T=feed_mode_w_perf` |
| High-first against merged order, INT16 x INT8 3x3 8x8x32 | within `4C + V + 2A + 136D + S` of the specification | 2.09 times (5,128 against 2,457 cycles, of 14,990 allowed) | `make test T=top_modes_high_first` |
| High-first against merged order, INT16 x INT8 1x1 layers of 8x8 pixels to 64 channels, data in the scratchpad | within `4C + V + 2A + 136D + S` of the specification | matrix multiply of 64 channels 1.98 times and 1x1 conv 1.99, 16 channels 1.63, 256 channels 3.91 (34,872 against 8,911 cycles, of 44,622 allowed); 1.72 times in mode W | `make test T=top_modes_high_first_bound` |
| Same, matrix multiply of 8x8 pixels from 2,048 to 64 channels, 4/5 of the activations zero, bound by the word port | within `4C + V + 2A + 136D + S` of the specification | 4.022 times (279,306 against 69,446 cycles, of 346,016 allowed) | `make test T=top_modes_high_first_port` |
| High-first against merged order, INT16 x INT8 1x1 layers of 32x32 and 48x48 pixels over 2 or 8 input channels to 64, drain-bound, data in the scratchpad | within `4C + V + 2A + 136D + S` of the specification | 2.13 times at 32x32 (9,249 against 4,345 cycles, of 29,742 allowed) and 2.17 at 48x48 in mode A, and 1.34 times in mode W | `make test T=top_modes_high_first_drain` |
| Same, forced mode W with speculation allowed and half the weight slices zero, 8x8x32 to 32 | within `4C + V + 2A + 136D + S` of the specification | 2.57 times (9,995 against 3,887 cycles, of 21,836 allowed) | `make test T=top_modes_high_first_spec_w` |
| Speculation, 3x3 ReLU layer 8x16x128 to 64 with negative biases, 4 of 8 tiles dropped whole (4,608 lower-pass cycles) | fewer cycles than without | 16,465 against 19,845 cycles (17.0% fewer) | `make test T=top_spec_cycles` |
| Same layer, 6 of 8 tiles dropped whole (6,912 lower-pass cycles) | fewer cycles than without | 14,327 against 19,855 cycles (27.8% fewer) | `make test T=top_spec_cycles` |
| Speculation, 3x3 ReLU layer 16x16x32 to 64, 10 of 16 tiles dropped whole (2,880 lower-pass cycles), four data sets | fewer cycles than without | 9,971 against 10,101 cycles, and 9,967 to 9,973 against 10,096 to 10,110 on the three data sets whose upper input rows are zero (129 to 137 fewer) | `make test T=top_spec_cycles_two_blocks` |
| Same layer with zero upper input rows and shift 0, five data sets from fixed seeds | fewer cycles than without | 9,967 to 9,970 against 10,098 to 10,104 cycles (131 to 134 fewer) | `make test T=top_spec_cycles_two_blocks_random` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA store, contiguous, 300-cycle memory | reported only | 10.3 GB/s | `make test T=top_perf_dma_store` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Descriptor fetch gap, ring of 24 small 1x1 layers, 300-cycle memory | no gap | 0 cycles | `make test T=top_ring_gap` |
| Elementwise add, INT8, 32x32x64, from the cycles of the 8x32x64 add, six data sets | one beat a cycle | 1.000 beats a cycle on every data set (3,072 to 3,073 cycles for 3,072 beats), with a margin of one cycle (known issues) | `make test T=top_perf_vpu_add` |
| Same add with INT16 outputs | at least 0.95 beats a cycle | 0.959 beats a cycle | `make test T=top_perf_vpu_int16` |
| Scrub read wait with clients busy every cycle | at most 18 cycles | 18 cycles | `make test T=spad_scrub_busy` |
| Client wait for a scratchpad bank | at most 32 cycles | proven by k-induction at depth 36 | `make formal` |
| Error detection to ready | at most 2,000 cycles | 439 cycles at most in the tests with read beats one a cycle; the specification's bound is `L + 786` cycles, 1,086 at a latency of 300 (proven in part, see the known issues). With a read beat every fourth cycle 1,538 cycles, and 1,808 cycles with the youngest burst returned first. Behind a read latency of 2,500 cycles an abort took 2,607 cycles, within `L + 786` | `make test T=top_err_abort` and the other `top_err_*` tests, `make formal`, `make test T="top_axi_slow_responses top_axi_drain_youngest_first top_axi_long_latency_abort"` |
| Synthesis of the whole `jnp_top`, ASAP7 slow corner, 2,500 ps | no negative setup slack | +26.8 ps before buffering (post-processor, pooling stride to window rows) and +1.0 ps with the layout estimate, at the default seed and effort of synthesis (other seeds fail, see the known issues); 2,747,591 cells, 542,750 registers, 745,074 um2, 72 fakeram7_2048x39, 237 fakeregfile_128x64, 652 fakeregfile_32x46, 8 fakeregfile_64x64 | `make synth` |
| Layout unit by unit, ASAP7 WC and BC corners, 2,500 ps, port budgets and hold offsets by interface, PE array in two levels | every net routed, no DRC violation, no negative setup or hold slack at the constraints' clock, uncertainty and SoC clock latency, a minimum and a maximum delay on every port, no timing exception or unconstrained endpoint, routed netlist proved equal to the RTL, every unit of `jnp_top` laid out | all 12 layouts pass, with at least 7.3 ps of setup slack (`jnp_vpu`, WC) and 3.6 ps of hold slack (`jnp_spad`, BC); the PE array with 53.1 ps of setup and 9.3 ps of hold slack | `make pnr` |
| Gate level, netlist of `make synth` from unknown state | every control output known after reset, one top-level test passes | every control output low in reset and known after it, through a job; on the netlist of the `make synth` run above `tb_gate` passed (2,114 cycles) and `top_ports_conv`, a 3x3 INT8 convolution 8x8x16 to 16 driven at the ports, passed with every stored byte and job register equal to the reference model (3,138 cycles, 48.0 s of CPU on a loaded machine). `top_ports_recovery` and `top_ports_recovery_store`, in which a job fails on a read or a write SLVERR while a layer computes and the convolution then runs again without a reset, passed on the same netlist (3,724 and 4,177 cycles) | `make gates` |
| Line and branch coverage of the RTL, unit tests under Verilator | at least 90% of lines and of branches, every cover point hit | 99.2% of lines, 99.2% of branches, 51 of 51 cover points | `make coverage` |
| Formal proofs | every proof passes | 21 of 21 tasks pass (FIFO at four depths, skid buffer, PE queue credits and drain, scrub and client bank waits, DMA writes, reads, drain and abort, command processor sequence and bound, drain of the sequencer with its three walkers, recoder, distribution network and monitor) | `make formal` |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed or proved, at most two waived | 68 rows: 65 killed, 3 proved equivalent, none waived | `make mutants` |

Area by unit, from the same `make synth` run:

| Instance | Cells | Registers | Macros | Area (um2) | Share |
|---|---|---|---|---|---|
| `u_pe_array` | 1,872,279 | 353,900 | 640 | 309,061 | 41.5% |
| `u_spad` | 99,978 | 20,575 | 64 | 228,940 | 30.7% |
| `u_dist` | 150,605 | 32,272 | 198 | 75,581 | 10.1% |
| `u_acc` | 180,030 | 40,040 | 16 | 54,987 | 7.4% |
| `u_vpu` | 293,042 | 59,573 | 30 | 50,512 | 6.8% |
| `u_dma` | 58,060 | 15,935 | 15 | 12,776 | 1.7% |
| `u_cmd` | 28,369 | 7,915 | 6 | 4,684 | 0.6% |
| `u_seq` | 23,169 | 5,084 | 0 | 3,319 | 0.4% |
| other units and the top | 42,059 | 7,456 | 0 | 5,216 | 0.7% |

`make pnr` lays out each unit of `jnp_top` alone at full size, from one configuration (`syn/config.mk`) and
the block's constraints (`syn/jnp_top.sdc`). The PE array is laid out in two levels: `jnp_pe` is laid out
alone as a block with pins on all four edges, and its abstract (LEF view, timing model of each corner and GDS)
stands for each of the 64 PEs in the layout of `jnp_pe_array`, in an 8 by 8 grid with channels of at least 30
um. The array's own logic lies in the channels: the input registers of the rows, the queue lanes and the
decision, the drain pick, the column registers of the drain, the output queue and the idle registers. Every
path across the array starts or ends at one of those registers, and the array's ports follow a SoC clock
generated at the clock pin of its `ring_ok` register. The minimum delays of the ports between units follow one
hold offset per interface group, so both ends of a signal check the same moment (Jujube-NPU microarchitecture,
section Port budgets). The distribution network is laid out whole, with its 192 register-file macros placed by
`syn/dist_macros.tcl` so that every pin edge faces a channel, and the scratchpad with its 64 RAM macros placed
by `syn/spad_macros.tcl` (Jujube-NPU verification, section Layout and gate level). No ECO or metal change is
applied to any layout. The reset stages of `jnp_top`, one flop each, are not laid out alone, because every
unit's `rst_n` input delay stands for their output, and `make pnr` fails if any other module of `jnp_top` is
left out. Every unit was laid out by a plain `make pnr` from commit 4f94af3, whose RTL is that of the
`make synth` run above. That run stopped in `jnp_acc` when the disk filled, and `jnp_acc` was laid out again
alone from the same commit (`make pnr PNR_UNITS=jnp_acc`). Later commits changed benches and documents only,
and no layout was run after them (worst slack over the WC and BC corners, in ps).

| Unit | Cells | Utilization | Worst setup slack | Worst hold slack | DRC | Equivalence | Verdict |
|---|---|---|---|---|---|---|---|
| `jnp_recoder` | 8,770 | 50% | 127.9 | 8.4 | 0 | proved | pass |
| `jnp_regs` | 6,833 | 56% | 290.2 | 11.7 | 0 | proved | pass |
| `jnp_monitor` | 11,222 | 44% | 146.2 | 7.3 | 0 | proved | pass |
| `jnp_seq` | 32,941 | 54% | 47.9 | 19.6 | 0 | proved | pass |
| `jnp_cmd` | 33,481 | 48% | 41.5 | 8.2 | 0 | proved | pass |
| `jnp_pe` | 35,032 | 48% | 257.3 | 8.8 | 0 | proved | pass |
| `jnp_pe_array` | 493,426 and 64 PE blocks | 61% | 53.1 | 9.3 | 0 | proved | pass |
| `jnp_dma` | 85,873 | 32% | 46.8 | 5.5 | 0 | proved | pass |
| `jnp_acc` | 210,218 | 44% | 157.7 | 4.7 | 0 | proved | pass |
| `jnp_vpu` | 335,714 | 28% | 7.3 | 5.9 | 0 | proved | pass |
| `jnp_dist` | 243,790 | 40% | 16.9 | 12.1 | 0 | proved | pass |
| `jnp_spad` | 192,051 | 70% | 63.8 | 3.6 | 0 | proved | pass |

`.ci/run` on a clean clone with an empty HOME passed in 1,680 s (28.0 minutes) on 6 cores (`taskset -c 2-7`)
beside a 2-core run, with `make test` at 721 s (196 simulations, all passed, 3,351 s of simulator CPU) and
the model cross-check (678 cases). On 2 cores (`taskset -c 0,1`), beside the 6-core run for its first 28
minutes, it passed in 3,921 s (65.4 minutes), with `make test` at 2,292 s. The run writes up to 3 GB into its clone. The figures and what was run are in the
verification notes (Jujube-NPU verification, section Run time).

## Known issues

These are open. Each test named as failing is listed in `dv/xfail.list` and does not fail `make test`.

- Depthwise 3x3 reaches 24.5% of the MAC rate against the architecture's budget of 25%. The patch of a tile
  is fetched on both ports (even rows on the word port, odd rows beside the weights on the row port), and
  the layer then takes 274 cycles more than its queue fill (196 tiles of 576 queue words at 8 a cycle),
  which alone allows exactly 25%. Only a faster queue fill into the PE array could reach the budget. A
  stride 2 depthwise tile reads a 17x17 patch (289 words) against the same 72 cycles of queue fill, and a
  48x48x64 layer with stride 2 ran at 9.96% of the MAC rate (`make test T=top_review_depthwise_stride2`).
- A depthwise super-tile starts at most every 64 cycles, because the monitor's estimator takes about 52
  cycles a super-tile and its report queues overflowed on a 1x1 INT16 depthwise layer of one tile a
  super-tile. Small split depthwise layers gain little or nothing from the second port.
- `top_perf_vpu_add` passes with a margin of one cycle. The INT8 add of 32x32x64 takes 3,072 to 3,073
  cycles more than the add of 8x32x64 on six data sets for the 3,072 extra beats (the test allows 0.9995
  beats a cycle). Both read ports of the post-processor are busy every cycle in such an add, so a read that
  meets a bank's write-back is lost for good. The post-processor steers its own writes off the banks that
  its operand reads need three cycles later, but the scrubber's write-backs cannot be seen from it, and
  once its write queue is three quarters full it writes wherever the words go. The rate therefore depends
  on where the scrubber stands when the add begins, and a longer add loses more.
- Speculation saves few cycles in layers whose tiles have short lower passes. A waiting tile idles the
  array for about 107 cycles, the drain of its top round and the decision, and a dropped one still sends
  the last block of its final pass. A tile of two blocks a pass therefore gains about 46 cycles from a
  correct wait and loses about 107 from a wrong one. The 16x16x32 to 64 layer of
  `top_spec_cycles_two_blocks` drops 10 of its 16 tiles whole (2,880 lower-pass cycles) but saves only 129
  to 137 cycles on its four data sets, two of its waits being wrong on each. Running the next tile's top
  pass while a tile waits for its decision has not been built. Where the decisions of a channel slot
  alternate between dropping and keeping whole tiles of short lower passes, the waits cost more than the
  drops save, and a probe outside `make test` ran such a layer slower with SPEC_EN 1 than with SPEC_EN 0.
  The wait rule's threshold of 128 dense cycles does not cover a wait and the last block that a dropped
  tile still sends.
- A mode A tile is predicted from the latest decision of its channel slot, which misses where the drops
  change from one super-tile to the next. The first layer of `top_spec_cycles` keeps every tile of its
  second super-tile, and takes 227 cycles more than with the prediction from the layer's latest decision.
- The PE holds a closed accumulator bank for one cycle after its last add only to keep the drain latency of
  the earlier PE pipeline. With the drain a cycle earlier, an earlier design took 14 cycles more on the
  layer of `top_spec_cycles_two_blocks` with speculation than without, so the gain of that layer depends
  on the drain latency to the cycle.
- In a layer that holds its patch, a mode A high-first tile sends the markers of its lower passes at once,
  so a decision that arrives later no longer cuts them short, and only a tile that waits for its decision
  saves its lower passes. `feed_drop` now cuts one tile late where it cut seven, and no test cuts a held
  mode A tile late.
- A high-first tile drains twice, its top round for the decision and then the whole sums, so a layer
  bound by the drain takes about twice its merged cycles in mode A (2.17 times at 48x48 pixels in
  `top_modes_high_first_drain`).
- High-first order can take more than four times the cycles of merged order on INT16 x INT8 layers, within
  the specification's bound `4C + V + 2A + 136D + S`. On a layer bound by the word port whose pixels take a
  power-of-two number of activation words, a pass loses more reads to the row port than a quarter of a
  merged tile does. The largest ratio a test measures is 4.022 (`top_modes_high_first_port`, 2,048 input
  channels). Probes outside `make test` went higher on other shapes and data, and no test holds those
  layers. With SPEC_EN 1 a tile that waits for its decision and is then kept idles the array, which costs
  most on layers of short tiles whose decisions alternate between dropping and keeping whole tiles. No test
  measures such a layer against merged order.
- The high-first checks count every high-first tile of a layer with SPEC_EN 1 as waiting, because the
  testbench does not model which tiles wait, so on such layers they check a looser bound than the
  specification's.
- `check_mode_counts` compares SKIP_WGT of a mode W layer with the count without speculation, so a mode W
  layer whose lower passes are cut short fails there, although the specification allows a range. No test
  runs such a layer through it.
- A bypassed mode A tile, the lower round of a high-first tile included, sends the end of its layer before
  the beats of PEs outside the output have drained, so the next layer's start and configuration reach the
  accumulator unit under those beats. This is harmless only because those beats need neither, and the
  lower round never waits for the bias window that the start frees (`acc_sparse_hf` starts a layer
  there). A bypassed tile whose beats all lie outside the output would send no layer end. That should not
  occur, because pixel 0 of every block and channel c0 of every tile lie inside the output, but no
  assertion checks it.
- No test is known to reach a tile that waits for its speculation decision behind an earlier tile that is
  still undecided. `top_spec_hold` runs the wait.
- INT4 x INT4 tiles in mode A fetch the upper half of every weight group on the word port, but only the
  first tile of each super-tile is split this way (both tiles in the layer's last super-tile), so the word
  port can fetch the next patch while the second tile runs. The half-zero layer of `top_modes_int4_sparse`
  takes 2,117 cycles, 76.8% of its dense 2,756, and the split makes the dense layer slower, because the
  first tile's upper words wait for the whole held patch. INT4 x INT4 layers whose patch is not held
  (3x3 above 160 input channels) have not been measured.
- Mode W holds the weights of a super-tile in the weight buffer of the distribution network only where they
  fit (`64 * W * K <= 4096`, 3x3 layers up to 112 input channels at INT8), and their high-first tiles
  replay the lower passes from it also where speculation is allowed. Other layers fetch every weight word
  once per array tile (or pass) and run at about half the MAC rate in mode W with 64 output channels, and in
  proportion slower with fewer, because every tile streams the weight words of all 64 channel slots. The
  automatic choice keeps such layers in mode A, but SKIP_MODE 2 still forces them.
- The monitor's estimates leave out the spread of work between PEs, which mode W meets more than mode A.
  On the dense 3x3 layer of `feed_perf` with random weights the automatic choice moves two of nine
  super-tiles to mode W and takes 43,582 cycles against 41,615 in mode A. The overlap of a change to mode W
  with the last mode A tile is taken as that tile's dense cycles, which is an estimate.
- The monitor's mode W estimate counts the output channels of a super-tile, but a mode W tile has 64 channel
  slots whatever the channel count. On the 3x3 INT8 layer of 32 to 32 channels with half its weight slices
  zero (`top_review_high_first_w`) the automatic choice takes mode W as the specification's rule says, in
  7,802 cycles against 5,285 in forced mode A. At 64 to 64 channels (run by hand with
  `+review_channels=64`) mode W came within 4% of dense mode A, so half-zero weight slices gain little in
  mode W on that layer.
- Max pooling drops an output only when every window that holds it lies inside its own PE group, as the
  specification states. A mode A group is one pixel, so mode A tiles drop only outputs that lie in no
  window.
- A high-first tile of a layer that allows speculation waits for the bias entries of its 64-channel window
  unless a table bank of the accumulator unit holds them, and bias reads go ahead of the post-processor's
  parameter fetches. Neither cost has been measured at the top level.
- The PE array holds the lower drain round of every high-first tile until the decision, which costs a
  drain-bound layer the decision latency once a tile (`pe_high_first_stall` drains in 19,894 cycles; the
  run without the hold was not measured again).
- The PE multipliers take ring rows straight from the macros, so in the simulator the multiply stage
  computes on unknown values in cycles without a read. The PE checker requires every addend of an
  accumulator to be known when it is added (`a_addend_known`), which holds in every PE and top-level test,
  but this check works only in the simulator, because Verilator has no unknown values.
- The accumulator unit's decision assumes a mode A tile starts at a multiple of 8 channels, which the
  sequencer gives and an assertion checks.
- `acc_owed_hf` makes high-first tiles wait for magnitude sum sets owed to ended tiles, and `acc_sums_full`
  owes sets to three ended tiles at once, but the accumulator bench forwards no biases, so it shows the
  waits and not which set a tile reads.
- Pooling relies on output bands of eight rows arriving in order for every channel group. This holds for
  mode A, mode W and high-first tiles (`top_pool_types`), and any new tile order must keep it.
- DMA stores read one beat a cycle from the scratchpad, but the 16 write bursts in flight limit them to
  about 0.81 beats a cycle (10.3 GB/s) behind a 300-cycle write response.
- The DMA engine issues a burst address only into an empty AR or AW register, so at most one address every
  two cycles. Bursts of two beats or more never notice it. Bursts of one beat behind a memory that answers
  within 24 cycles would be held to half an address a cycle, which no test measures.
- A job whose LAST layer has finished still waits for descriptor fetches past its LAST entry, so a memory
  that never answers one ends the job with WATCHDOG, or never ends it with the watchdog off.
- The bound from a detected error to STATE FAILED (`L + 786` cycles, 1,086 at a latency of 300) holds for a
  memory that accepts addresses at once and returns the beats of a read burst one a cycle. A slower memory
  adds its own time. Behind a 300-cycle memory that returns a read beat every fourth cycle, a load SLVERR
  with 24 bursts open returned oldest first took 1,538 cycles to STATE FAILED (`top_axi_slow_responses`),
  and an abort with 24 bursts open returned youngest first took 1,808 cycles, most of it the memory's own
  time up to the last R beat (`top_axi_drain_youngest_first`). A memory slower than that can exceed the
  specification's 2,000 cycles, and the specification states no bound for it. The bound is proven in part: the
  sequence and bound of the command processor and the drains of the sequencer, the recoders, the
  distribution network, the monitor and one PE are proven, while the drains of the accumulators (3 cycles),
  the post-processor (34 cycles) and the DMA behind a slow memory come from the RTL and are checked in
  simulation only (`jnp_drain_sva`). That checker bounds the design's share of a drain, from the cycle the
  AXI port goes quiet, and not the memory's share, so a DMA that kept its port busy longer than needed would
  pass it. The tests with read beats one a cycle saw at most 439 cycles, and behind a read latency of 2,500
  cycles an abort ended 2,607 cycles after the write (`top_axi_long_latency_abort`).
- A detection that reaches the command processor in the cycle in which it ends the job (STATE still BUSY)
  neither fails the job nor counts in ERR_CODE.LATER. The specification's tie rule covers only the cycle in
  which the last store finishes.
- The specification does not say when MONITOR_MARGIN and MONITOR_THRESHOLD written while a job runs take
  effect, and no test writes them then.
- The window of delayed reads in `top_err_addr_after_last` assumes that entries h + 1 and h + 2 lie next to
  each other, which holds for the entries it uses but not where the ring wraps between them.
- No top-level test checks the fetch-ahead rule (at most two fetches after the LAST entry and every entry
  before it have arrived, none later than four cycles) or the watchdog restart at most 11 cycles after a
  layer's last B response. The command processor's bench checks both at its own ports. A fetch offered past
  the LAST entry is never withdrawn, so a DMA engine that held it off would make the job wait longer.
- The specification's drain rules say when an AXI error is detected. When a scratchpad, accumulator or
  residue error counts as detected, relative to the AXI port, has not been traced, and the DMA engine stops
  issuing one cycle after the command processor records the error.
- The accumulator part of `top_ecc_correct` reads ACC_CE_COUNT as 0 and does not check it, so no top-level
  test makes the accumulator SRAM correct a word. The accumulator bench does (`acc_ecc`).
- Unit benches start their RAMs from unknown values in the simulator and from zeros under Verilator, so
  stale SRAM contents reach only the top-level tests with random initial state and the accumulator bench,
  which fills its SRAM with random words (`acc_random_sram`).
- If RING_SIZE is lowered below RING_HEAD, the next doorbell walks the entries past RING_SIZE - 1 up to index
  65535 before it wraps to 0. The specification defines no wrap for such a head.
- The top-level port model raises AWREADY after the first or after every W beat of a burst only in
  `top_axi_aw_after_w`, on three convolutions and a store SLVERR. The random ring and the other top-level
  tests never take these orders, nor the slow read beats and late B responses of `top_axi_slow_responses`.
- Pooled layers with 4 or fewer output columns run in blocks of 8 by 8 pixels, so at most half of the PEs
  hold pixels, and INT4 x INT4 layers with three or more input-channel blocks and a patch that is not held
  fetch their weights on the row port alone. Both keep outputs in order or avoid a hang, and neither speed
  has been measured.
- The monitor's `F_W = 2c` term for a forced SLICE_ORDER 2 is what the specification states, but it is
  pessimistic for layers that hold their weights, so the automatic choice undervalues mode W there. With
  SKIP_MODE 0 it can keep in mode A a high-first layer whose patch is fetched again on every pass, where
  merged order of the same layer moves to mode W, and a probe outside `make test` saw such a layer take
  far more than four times its merged cycles. The specification's high-first bound therefore covers only
  SKIP_MODE 1 and 2.
- No checker at the post-processor asserts that output bands arrive in order. The sequencer's checker
  guards the block shape that keeps them in order.
- `make synth` passes with +26.8 ps before buffering and +1.0 ps with the layout estimate only at the
  default seed and effort of synthesis. The slack before buffering follows the order in which synthesis
  meets the gates as much as the RTL: on the same RTL, `make synth SYNTH_SEED=1` gave -52.9 ps in every PE
  (`queue_lg` to `second_multiple`), and seeds 2 and 3, run by hand outside `make synth`, gave -14.0 and
  -80.1 ps, while the layout estimate stayed between +2.0 and +4.0 ps. Changes that moved the failing paths
  of those seeds (the PE's window masks in flops, a shorter element path in the post-processor) only moved
  the worst path to other units, and were not taken. The unit layouts, which buffer, meet the clock on all
  of these paths at their interface budgets. The margin of +1.0 ps with the layout estimate is thin, so an
  unrelated change can fail the target.
- `make pnr` checks each unit at the constraints' clock period, uncertainty and SoC clock latency, with no
  timing exception, but not for a timing derate, and it does not compare the port delays of a layout with
  the values of the constraints. Its expected values come from `syn/jnp_top.sdc` itself, so an easing of
  that file would be found only by review.
- `feed_drop` ends exactly one dropped tile early at seed 1 and fails at seeds 3 and 4 ("no dropped tile was
  ended early"), so it holds its check by its seed. Any new process that draws random values in the feed
  bench can shift it, and mutants m64 and m65 rely on it.
- A read of a sequencer fetch port that the scratchpad grants after a flush has dropped would return data
  that the port takes for its next word. This is safe only because the command processor holds the flush
  until the sequencer is idle, which includes no read held or in flight. No check at the fetch port itself
  enforces it.
- The pair stage of the accumulator unit's speculation compares 34-bit signed bounds in one stage. These
  are compares, not adds, but each is a 34-bit carry chain beside the rule that no stage holds more than a
  32-bit add.
- The register file and the DMA engine take `rst_n` from the port with a 40% input delay, in all their
  flops and in the readies of the DMA engine's FIFOs, because the specification ties the port readies to
  the first reset edge. The store reader's issue reads the queue counts instead of those readies, so there
  `rst_n` ends at the flop resets and the queue writes. Every other unit enters and leaves reset one cycle
  later, through its own stage flop.
- The PE array holds 65% of the registers and 41% of the area of the block (table above), mostly the PE
  accumulators (2,048 flops a PE) and the queue of four words in each PE. Both are read and written across
  all lanes every cycle, so no register-file macro fits them.
- The PE array's layout holds 435,110 buffers of timing repair (46,437 um2, more than the array's own
  logic), most of them on the nets that cross the array from its registers to the 64 PEs. Their power has
  not been estimated. Its Min Step violations on M8 clear only once the route repair keeps the last stuck nets off
  small blocks of M8 for one route, and the ports of the array follow the clock of its `ring_ok` register,
  while registers elsewhere in its tree see the clock up to about 400 ps from that point.
- The units have 3.6 to 17.6 ps of hold slack, and `jnp_vpu` 7.3 ps of setup slack at WC. The router's estimate before extraction puts the BC
  clock trees 12 to 45 ps later than extraction does and the WC tree of the distribution network up to
  130 ps later, so `jnp_seq`, `jnp_cmd`, `jnp_dma`, `jnp_dist`, `jnp_spad`, `jnp_vpu` and `jnp_pe_array`
  repair with margins, and the
  DMA engine and the sequencer need hold repair's buffer limit lifted. `jnp_vpu` and `jnp_dma` repair setup
  and hold once more on extracted parasitics after detailed routing. The scratchpad's request hold offset
  of 50 ps leaves little room between the scratchpad's setup and its clients' hold. The hold uncertainty of
  20 ps is counted at both ends of every signal between units. The 100 ps wire allowance of the port
  budgets is an assumption that no layout of the whole block has checked.
- `tb_top` reaches into the design's hierarchy and sets INSTANCE_ID, so only the two port benches
  (`tb_gate` and `tb_ports`) run on the netlist of `make synth`, `tb_ports` at 63 to 130 cycles per CPU
  second. It runs one 3x3 INT8 convolution job
  (`top_ports_conv`), and the same job after a job failed on a read or a write SLVERR (`top_ports_recovery`
  and `top_ports_recovery_store`). Recovery from the other error codes, the second instance and long layers
  are not run at gate level, and gate-level timing is not simulated. No fault planted in a netlist has
  shown that the recovery runs catch a flop left without reset.
- `make coverage` runs the unit tests only, because the top-level tests take hours of CPU under Verilator.
  `make coverage-full` adds them outside CI and has not run whole. The coverage data of the 31 one-instance
  top-level tests that ran under Verilator, merged with that of the unit tests, hit no further line or
  branch.
- Under Verilator every test of `dv/tests.list` has run except the four PE array flow tests
  (`top_array_ring_fill`, `top_array_drain_stall`, `top_abort_drain` and `top_array_layer_chain`).
  `top_random_ring_s1` fails there (`dv/xfail_verilator.list`), because Verilator's random generator draws
  other layers for its seed, none of its 51 layers drops a speculation group, and the test requires every
  feature to occur. All 25 of its jobs matched the reference model before that check. The two-instance build
  of `tb_top` takes about 28 minutes of compile CPU, two thirds of it in the 128 PE instances, which Verilator
  writes out apart.
- `make lint` reads every testbench under Verilator with `--lint-only`, so a bench that Verilator refuses
  fails lint, but CI still compiles no Verilator build. A bench that translates but whose C++ fails to
  compile or crashes at run time (as a string freed twice by a coroutine once did) is found only by
  `make coverage` for the unit benches, and for `tb_top` only by a Verilator run by hand.
- The lint pass reads every bench with the coverage options as well, because they define no macro of
  their own (checked with `--dump-defines`). A construct that Verilator refuses only without them would
  pass lint.
- Verilator 5.052 runs all of its passes up to the code writer even with `--lint-only`, so the lint pass
  over the testbenches takes 522 to 725 s of CPU, 173 to 282 s of it and 2.2 GB for the two-instance
  `tb_top`, which bounds its wall time on any number of cores.
- Every top-level test builds `tb_top` again (7 to 12 s of simulator CPU each, 97 tests), because the
  simulator keeps no build of a bench that imports DPI-C functions. Its batch mode builds such a bench again
  for every run as well, so it gives nothing back. The reference model is compiled once into a library
  that every top-level test loads.
- `.ci/run` of the current content took 65.4 minutes on 2 cores beside a 6-core run for its first 28
  minutes, inside CI's 120 minutes, but the 2-core runs have varied with the load on the other cores (31.9,
  42.1, 52.7, 84.8 and 91.6 minutes were measured before, the longer ones on busier machines), so the
  margin is not certain on a busier machine. The lint pass over the testbenches adds 522 to 725 s of CPU,
  and the mutant table gives about as much back by judging its baseline from the logs of `make test`. A
  run needs about 3 GB of free disk, and one that found too little failed in the coverage builds of the
  three largest unit benches.
- The proof `jnp_cmd.bound` of `make formal` takes a different path through its engine in every run. Six
  runs alone on idle cores took 85 to 433 s, and a 2-core run of `.ci/run` stopped on it when its limit was
  600 s, with 176 s of engine CPU time spent in those 600 s. Its limit is now 1,800 s (2,100 s for the
  wall-clock limit of every task), and it still fails as a time-out beyond that. Its input
  that says the DMA's port is quiet is free, and its link to the real AXI port is not proved.
- The bound checkers take about a quarter of the simulator's CPU time. On a machine loaded far beyond its
  cores the simulator often restarts a long test from its first cycle after an internal fault, which loses
  the CPU time spent and can exceed the 900 s `TEST_TIMEOUT`.
- The specification has no idle flag per unit, so after every failed job the top-level tests read the idle
  outputs of the top's internal interfaces.
- The testbench accepts mode counters that the reference model reproduces for some tile shape of each layer
  and one of four issue orders of each job, because the specification leaves both to the design.
- `top_array_drain_stall` and `top_abort_drain` back up the drain of the PE array by forcing the ready of
  the accumulator unit's output beats low inside the design, because no port of the block can back-pressure
  the drain. The stalls are the tests' own and not ones that the post-processor makes.
- `top_array_ring_fill` prints the cycles of two of its layers beside their dense cycles, but it checks
  neither these figures nor that the rings filled or that some PEs ran ahead, so a change that kept the
  rings from filling would still pass it.
- The output beat hold of the PE array flow tests comes from the random stream of the testbench process,
  which `+SEED` does not move, so every run holds the same cycles.
- A flush stops the post-processor's new requests but not those registered in the cycle before it, so each
  write port can still write one word of the flushed layer that it first offers in the flush's first
  cycle, besides a word it offered before the flush. The specification allows it, because it requires only
  that partially computed tiles are dropped.
