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
| `make lint` | Verilator (`-Wall`) and slang on the shipped build, the formatter check of every RTL and testbench file, and the SECDED tables against their generator | yes |
| `make test` | every unit and top-level test of `dv/tests.list` in the simulator, and the reference model against NumPy and onnxruntime | yes |
| `make elab` | the design as synthesis reads it, with no latch, loop, undriven or multiply driven net | yes |
| `make formal` | the SymbiYosys proofs of `formal/` (FIFO, skid buffer, PE queue credits, scratchpad bank arbitration, DMA bursts, reorder buffer and drain) | yes |
| `make coverage` | line, branch and cover point coverage of the unit benches under Verilator, at least 90% | yes |
| `make mutants` | the mutant table of `dv/mutants/`, with equivalence proofs for the rows of `proofs.tsv` | yes |
| `make coverage-full` | coverage over every test, the top-level tests included | no |
| `make synth` | `jnp_top` synthesized at the ASAP7 slow corner, with area and timing by unit | no |
| `make pnr` | the units of `jnp_top` laid out one at a time (one PE stands for the PE array), each routed netlist proved equal to its RTL | no |
| `make gates` | the netlist of `make synth` run from unknown state in the simulator | no |

`.ci/run` installs what the flow needs and runs the test command, the proofs, the coverage and the mutants.
The tools and their versions are listed in `tools/README.rst`.

## Measured results

Each figure is printed by the make target named beside it. The targets are the specification's, or the
architecture's budget where that is said.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad, SKIP_MODE and SLICE_ORDER auto | at least 85% of 512 a cycle | 99.9% (226,087 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 55.7% (125,846 cycles) of the MAC-bound minimum (225,792 cycles), which is stricter | `make test T=top_perf_conv_half_zero` |
| Same layer, forced mode W | at least 85% of 512 a cycle, as in mode A | 99.3% (227,422 cycles) | `make test T=top_perf_conv_mode_w` |
| 1x1 conv 56x56x64 to 64, INT8 | at least 85% (architecture budget) | 90.9% | `make test T=top_perf_feed` |
| Matrix multiply 3136x64x64, INT8 | at least 85% (architecture budget) | 91.4% | `make test T=top_perf_feed` |
| Depthwise 3x3 56x56x64, INT8 | at least 25% (architecture budget) | 16.1% | `make test T=top_perf_feed` |
| Weight-sparse layer (half the weight slices zero) in auto mode | below the dense cycle count | 4,788 against 4,904 dense cycles | `make test T=top_modes_wgt_sparse` |
| Mode W, 3x3 conv 24x24x64 to 64 INT8, feed path alone | dense at least 85%, half-zero weights below dense | 96.9% dense, 80.8% of the mode A dense cycles (95.5% in auto mode) | `make test T=feed_mode_w_perf` |
| High-first against merged order, INT16 x INT8 3x3 8x8x32 | at most 4.0 times | 2.22 times | `make test T=top_modes_high_first` |
| Speculation, 3x3 ReLU layer 8x16x128 to 64 with negative biases, 4 of 8 tiles dropped whole (4,608 lower-pass cycles) | fewer cycles than without | 16,909 against 20,170 cycles (16.2% fewer) | `make test T=top_spec_cycles` |
| Same layer, 6 of 8 tiles dropped whole (6,912 lower-pass cycles) | fewer cycles than without | 15,688 against 20,173 cycles (22.2% fewer) | `make test T=top_spec_cycles` |
| Speculation, 3x3 ReLU layer 16x16x32 to 64, 10 of 16 tiles dropped whole (2,880 lower-pass cycles) | fewer cycles than without | 10,436 against 10,440 cycles | `make test T=top_spec_cycles_two_blocks` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA store, contiguous, 300-cycle memory | reported only | 10.2 GB/s | `make test T=top_perf_dma_store` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Descriptor fetch gap, ring of 24 small 1x1 layers, 300-cycle memory | no gap | 0 cycles | `make test T=top_ring_gap` |
| Elementwise add, INT8, 32x32x64 | one beat a cycle | 1.000 beats a cycle | `make test T=top_perf_vpu_add` |
| Same add with INT16 outputs | one beat a cycle | 0.929 beats a cycle | `make test T=top_perf_vpu_int16` |
| Scrub read wait with clients busy every cycle | at most 18 cycles | 18 cycles | `make test T=spad_scrub_busy` |
| Client wait for a scratchpad bank | at most 32 cycles | proven by k-induction at depth 36 | `make formal` |
| Error detection to ready | at most 2,000 cycles | 474 cycles at most | `make test T=top_err_abort` and the other `top_err_*` tests |
| Synthesis of the whole `jnp_top`, ASAP7 slow corner, 2,500 ps | no negative setup slack | +4.0 ps with the layout estimate; -191.1 ps before buffering (5,160 endpoints); 3,104,341 cells, 637,203 registers, 795,499 um2, 72 fakeram7_2048x39, 237 fakeregfile_128x64, 646 fakeregfile_32x46, 8 fakeregfile_64x64 | `make synth` |
| Layout unit by unit, ASAP7 WC and BC corners, 2,500 ps, one PE for the PE array | every net routed, no DRC violation, no negative setup or hold slack, routed netlist proved equal to the RTL | 6 of 11 units pass (`jnp_recoder`, `jnp_regs`, `jnp_monitor`, `jnp_seq`, `jnp_cmd`, `jnp_pe`), with at least 145.2 ps of setup slack (`jnp_pe`, WC) and 7.9 ps of hold slack (`jnp_cmd`, BC); `jnp_dma` fails with 906 DRC violations, the others in the known issues | `make pnr PNR_UNITS=<unit>` |
| Gate level, netlist of `make synth` from unknown state | every control output known after reset | every control output low in reset and known after it, register test `tb_gate` passed (2,119 cycles, 72 s) | `make gates` |
| Line and branch coverage of the RTL, unit tests under Verilator | at least 90% of lines and of branches, every cover point hit | 99.2% of lines, 99.3% of branches, 50 of 51 cover points (`c_sums_full` listed as not hit) | `make coverage` |
| Formal proofs | every proof passes | 11 of 11 tasks pass (FIFO at three depths, skid buffer, PE queue credits, scrub and client bank waits, DMA writes, reads, drain and abort) | `make formal` |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed or proved, at most two waived | 59 rows: 56 killed, 3 proved equivalent, none waived | `make mutants` |

Area by unit, from the same `make synth` run:

| Instance | Cells | Registers | Macros | Area (um2) | Share |
|---|---|---|---|---|---|
| `u_pe_array` | 2,213,726 | 445,479 | 640 | 358,575 | 45.1% |
| `u_spad` | 100,854 | 20,575 | 64 | 228,998 | 28.8% |
| `u_dist` | 164,290 | 37,457 | 192 | 76,818 | 9.7% |
| `u_acc` | 199,178 | 42,814 | 16 | 57,344 | 7.2% |
| `u_vpu` | 284,402 | 57,397 | 30 | 49,279 | 6.2% |
| `u_dma` | 57,111 | 15,722 | 15 | 12,652 | 1.6% |
| `u_cmd` | 28,362 | 7,897 | 6 | 4,688 | 0.6% |
| `u_seq` | 21,660 | 4,132 | 0 | 3,003 | 0.4% |
| other units and the top | 34,758 | 5,730 | 0 | 4,138 | 0.5% |

The synthesis run was made before the last change of the monitor's order rule, which adds one gate. The
layout and gate-level figures come from earlier netlists of the same units (`doc/verification.rst`).

`.ci/run` on a clean clone with an empty HOME passed in 1,586 s (26.4 minutes) on 8 cores. Its `make test`
ran 156 simulations (154 passed, 2 known failures) and the model cross-check (678 cases) in 520 s of wall
time and 3,909 s of simulator CPU, `make formal` took 71 s and `make coverage` 705 s, and lint, elaboration,
the installs and the mutant table the remaining 290 s. On 2 cores we estimate `.ci/run` at 70 to 90 minutes
from these figures; it has not been measured there. The figures and what was run are in
`doc/verification.rst`.

## Known issues

These are open. Each test named as failing is listed in `dv/xfail.list` and does not fail `make test`.

- Depthwise 3x3 reaches 16.1% of the MAC rate against the architecture's budget of 25%, because every
  16-channel tile fetches its input patch (100 words for an 8x8 tile) through the word port while queue fill
  allows 72 cycles a tile. Splitting the fetch across both ports has not been built. It needs both walkers
  to share the row port within a tile, a second write path into the patch buffer and the monitor to count
  each operand on each port.
- Speculation saves cycles only in layers whose tiles have long lower passes. A tile predicted to drop waits
  for its decision only when its lower passes take at least 512 dense cycles, because the wait idles the
  array for about 300 cycles. The 16x16x32 to 64 layer of `top_spec_cycles_two_blocks` drops 10 of its 16
  tiles whole (2,880 lower-pass cycles) but saves 4 cycles, because its decisions arrive after the
  sequencer has left each tile, and holding its tiles made it 18.4% slower. Running the next tile's top
  pass while a tile waits for its decision has not been built.
- A waiting tile once took an earlier, still undecided tile's decision for its own, which hung a 1x1 INT16
  layer of `top_spec_relu_a`. It is fixed, but since tiles with short lower passes no longer wait, no test
  is known to reach a waiting tile behind an undecided one. `top_spec_hold` runs the wait and passes on the
  earlier form too.
- INT4 x INT4 layers gain almost nothing from zero activation slices. `top_modes_int4_sparse` fails: the
  half-zero layer takes 2,703 cycles against 2,696 dense. It passed by 4 cycles (2,695 against 2,699)
  before the post-processor's lanes took three more stages for timing.
- An elementwise add with INT16 outputs runs at 0.929 beats a cycle (`top_perf_vpu_int16` fails against its
  0.95 bound), because it keeps all four post-processor scratchpad ports busy and a bank conflict costs a
  cycle that no port makes up.
- Mode W holds the weights of a super-tile in the weight buffer of the distribution network only where they
  fit (`64 * W * K <= 4096`, 3x3 layers up to 112 input channels at INT8). Other layers, and high-first
  tiles of layers that allow speculation, fetch every weight word once per array tile (or pass) and run at
  about half the MAC rate in mode W. The automatic choice keeps such layers in mode A, but SKIP_MODE 2 still
  forces them.
- The monitor's estimates leave out the spread of work between PEs, which mode W meets more than mode A.
  On the dense 3x3 layer of `feed_perf` with random weights the automatic choice moves two of nine
  super-tiles to mode W and takes 43,586 cycles against 41,614 in mode A. The overlap of a change to mode W
  with the last mode A tile is taken as that tile's dense cycles, which is an estimate.
- The review case of automatic high-first order in mode W (a 3x3 INT8 layer of 64 to 64 channels with ReLU
  and half its weight slices zero) has no top-level test of its own. The rule that now keeps automatic
  high-first order to mode A is checked against the reference model on every automatic layer.
- Max pooling drops an output only when every window that holds it lies inside its own PE group, as the
  specification states. A mode A group is one pixel, so mode A tiles drop only outputs that lie in no
  window.
- A high-first tile of a layer that allows speculation waits for the bias entries of its 64-channel window
  unless a table bank of the accumulator unit holds them, and bias reads go ahead of the post-processor's
  parameter fetches. Neither cost has been measured at the top level.
- The PE array holds the lower drain round of every high-first tile until the decision, which costs a
  drain-bound layer the decision latency once a tile (`pe_high_first_stall`: 18,855 against 19,622 cycles).
- The accumulator unit's decision assumes a mode A tile starts at a multiple of 8 channels, which the
  sequencer gives and an assertion checks.
- `acc_owed_hf` makes high-first tiles wait for magnitude sum sets owed to ended tiles (714 cycles of such
  waits), but the accumulator bench forwards no biases, so it shows the wait and not which set a tile reads.
- Pooling relies on output bands of eight rows arriving in order for every channel group. This holds for
  mode A, mode W and high-first tiles (`top_pool_types`), and any new tile order must keep it.
- DMA stores read one beat a cycle from the scratchpad, but the 16 write bursts in flight limit them to
  about 0.81 beats a cycle (10.2 GB/s) behind a 300-cycle write response.
- A job whose LAST layer has finished still waits for descriptor fetches past its LAST entry, so a memory
  that never answers one ends the job with WATCHDOG, or never ends it with the watchdog off.
- `make synth` fails its own check on the slack before buffering: -191.1 ps at 2,500 ps on 5,160 endpoints,
  although the slack with the layout estimate is +4.0 ps. The worst paths run from the lane count of the
  distribution network's rows unit to its magnitude sums (907 endpoints, -191.1 ps), through the PE
  accumulate stage (4,097 endpoints, -122.5 ps, where `jnp_pe` alone meets timing by 85.4 ps), in the DMA
  engine (76, -163.7 ps), the sequencer (40, -74.4 ps) and the post-processor (40, -46.5 ps).
- The register file and the DMA engine take `rst_n` from the port with a 40% input delay, in all their
  flops and in the readies of the DMA engine's FIFOs, because the specification ties the port readies to
  the first reset edge. Every other unit enters and leaves reset one cycle later, through its own stage flop.
- The design is about ten times the planned size, mostly PE pipeline and accumulator flops. Three
  flop-saving changes are proposed and not applied: the PE slice product in the stage that adds the pairs
  (16,384 flops), PE ring banks without read hold registers (28,672 flops), and the distribution network's
  row buffer in eight `fakeregfile_32x46` macros.
- `make pnr` passes for 6 of the 11 units. `jnp_dma` missed twice on detailed routing (best 906 DRC
  violations at 25% utilization, most of them on M4 and against power at the pin edges of its
  `fakeregfile_128x64` macros). `jnp_dist` was stopped in detailed routing with 2,137 violations left and
  `jnp_spad` in placement, and `jnp_acc` and `jnp_vpu` were not laid out, for lack of machine time. Figures
  per unit are in `doc/verification.rst` (Layout and gate level).
- `tb_top` reaches into the design's hierarchy and sets INSTANCE_ID, so no test of `dv/tests.list` runs on
  the netlist of `make synth`. `make gates` runs `dv/gate/tb_gate.sv` instead, which checks reset from
  unknown state and the register file at the ports, and runs no job.
- `make formal` proves the DMA with two read and two write bursts in flight and with stand-ins for its row
  walkers, burst splitters, load writer and store reader. Its reads, drain and abort tasks are bounded (16,
  24 and 24 cycles). The 2,000-cycle bound from a detected error to STATE FAILED is not proven: the abort
  task shows only a DMA drain of at most 12 cycles, with bursts of one or two beats and a memory that
  answers at once.
- `make coverage` runs the unit tests only, because the top-level tests take about 6 CPU hours under
  Verilator at 188 cycles per CPU second. `make coverage-full` adds them outside CI and has not been run
  whole. No test ends three tiles while their magnitude sum sets are still owed (`c_sums_full`).
- Under Verilator 32 top-level tests have not run (`dv/xfail_verilator.list`). `top_err_acc_ded`,
  `top_spec_errors` and `top_modes_high_first_errors` stopped with "did not converge" before the convergence
  limit was raised and have not run since, and `top_err_watchdog_acc` crashed with a double free, not yet
  diagnosed. Verilator 5.052 keeps the first of two nonblocking writes to one variable in one time step
  after a clock wait, so a bench that drops and raises a valid in one step loses stimulus there.
- `.ci/run` is estimated at 70 to 90 minutes on 2 cores (not measured), which is inside CI's 120 minutes
  but not well under the 100 minutes the flow allows there. `make coverage` (about 60 CPU minutes of
  Verilator builds and runs) and `make test` take most of it.
- The bound checkers take about a quarter of the simulator's CPU time. On a machine loaded far beyond its
  cores the simulator often restarts a long test from its first cycle after an internal fault, which loses
  the CPU time spent and can exceed the 900 s `TEST_TIMEOUT`.
- The specification has no idle flag per unit, so after every failed job the top-level tests read the idle
  outputs of the top's internal interfaces.
- The testbench accepts mode counters that the reference model reproduces for some tile shape of each layer
  and one of four issue orders of each job, because the specification leaves both to the design.
