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
make lint test elab
```

`make lint` runs Verilator and slang on the shipped build, `make test` runs every unit and top-level test of
`dv/tests.list`, and `make elab` checks the design as synthesis reads it for latches, loops and undriven or
multiply driven nets. `make mutants` runs the mutant table, with equivalence proofs for the mutants listed
in `dv/mutants/proofs.tsv`. `make formal` runs the SymbiYosys proofs of `formal/` (FIFOs, PE queue
credits, scratchpad bank arbitration and the DMA's bursts, reorder buffer and drain). `make synth` synthesizes `jnp_top` at the slow corner and reports area and timing.
in `dv/mutants/proofs.tsv`. `make synth` synthesizes `jnp_top` at the slow corner and reports area and timing.
`make pnr` lays out the units of `jnp_top` one at a time, with one PE standing for the PE array, because the
block is far too large for one layout run. It proves each routed netlist equal to the unit's RTL. `make gates`
runs the netlist of `make synth` from unknown state in the simulator. Neither is part of CI.
`make test SIM=verilator` and `make coverage` run the tests under Verilator and measure line and branch
coverage. The tools and their versions are listed in `tools/README.rst`. `.ci/run` installs what the flow
needs and runs the test command, the proofs and the mutants.

## Measured results

Each figure is printed by the make target named beside it. The targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad, SKIP_MODE and SLICE_ORDER auto | at least 85% of 512 a cycle | 99.9% (226,084 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 55.6% (125,503 cycles) of the MAC-bound minimum (225,792 cycles), which is stricter | `make test T=top_perf_conv_half_zero` |
| Same layer, forced mode W | at least 85% of 512 a cycle, as in auto mode | 99.3% | `make test T=top_perf_conv_mode_w` |
| 1x1 conv 56x56x64 to 64, INT8 | at least 85% (architecture budget) | 91.0% | `make test T=top_perf_feed` |
| Matrix multiply 3136x64x64, INT8 | at least 85% (architecture budget) | 91.6% | `make test T=top_perf_feed` |
| Depthwise 3x3 56x56x64, INT8 | at least 25% (architecture budget) | 16.1% | `make test T=top_perf_feed` |
| Weight-sparse layer (half the weight slices zero) in auto mode | below the dense cycle count | 4,792 against 4,901 dense cycles | `make test T=top_modes_wgt_sparse` |
| Mode W, 3x3 conv 24x24x64 to 64 INT8, feed path alone | dense at least 85%, half-zero weights below dense | 96.9% dense, 80.8% of the mode A dense cycles (95.5% in auto mode) | `make test T=feed_mode_w_perf` |
| High-first against merged order, INT16 x INT8 3x3 8x8x32 | at most 4.0 times | 2.23 times | `make test T=top_modes_high_first` |
| Speculation, 3x3 ReLU layer 8x16x128 to 64 with negative biases, 4 of 8 tiles dropped whole | fewer cycles than without | 17,736 against 20,183 cycles (12.1% fewer) | `make test T=top_spec_cycles` |
| Same layer, 6 of 8 tiles dropped whole | fewer cycles than without | 16,512 against 20,179 cycles (18.2% fewer) | `make test T=top_spec_cycles` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA store, contiguous, 300-cycle memory | reported only | 10.2 GB/s | `make test T=top_perf_dma_store` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Descriptor fetch gap, ring of 24 small 1x1 layers, 300-cycle memory | no gap | 0 cycles | `make test T=top_ring_gap` |
| Elementwise add, INT8, 32x32x64 | one beat a cycle | 0.99 beats a cycle | `make test T=top_perf_vpu_add` |
| Same add with INT16 outputs | one beat a cycle | 0.928 beats a cycle | `make test T=top_perf_vpu_int16` |
| Scrub read wait with clients busy every cycle | at most 18 cycles | 18 cycles | `make test T=spad_scrub_busy` |
| Error detection to ready | at most 2,000 cycles | 459 cycles at most | `make test T=top_err_abort` |
| Synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | worst slack -120 ps (unbuffered), -147 ps with the layout estimate; 2,985,642 cells, 740,741 um2, 72 fakeram7_2048x39, 646 fakeregfile_32x46, 77 fakeregfile_128x64, 8 fakeregfile_64x64 | `make synth` |
| Layout unit by unit, ASAP7 WC and BC corners, 2,500 ps, one PE for the PE array | every net routed, no DRC violation, no negative setup or hold slack, routed netlist proved equal to the RTL | 6 of 11 units pass (`jnp_recoder`, `jnp_regs`, `jnp_monitor`, `jnp_seq`, `jnp_cmd`, `jnp_pe`), with at least 145.2 ps of setup slack (`jnp_pe`, WC) and 7.9 ps of hold slack (`jnp_cmd`, BC); `jnp_dma` fails with 906 DRC violations, the others in the known issues | `make pnr PNR_UNITS=<unit>` |
| Gate level, netlist of `make synth` from unknown state | every control output known after reset, one top-level test passes | every control output low in reset and known after it, register test `tb_gate` passed (2,119 cycles, 72 s) | `make gates` |
| Line and branch coverage, 10 top-level tests under Verilator | reported only | 85.2% of lines, 83.7% of branches | `make coverage` (command in `doc/verification.rst`) |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed or proved, at most two waived | 59 rows: 56 killed, 3 proved equivalent, none waived | `make mutants` |

In the last two runs of `.ci/run` on a clean clone, `make test` ran 165 simulation tests (162 passed, 3
known failures) and the model cross-check (721 cases) in 769 s and 1,017 s on 8 cores, with 5,721 s and
6,484 s of simulator CPU, and the whole script took 22 and 24 minutes. That is above the ten minutes the
flow aims at. Every simulation runs on one simulator thread,
tests that use one instance of `jnp_top` are built with one (`+one_instance`), and the longest tests start
first. Since those runs the random ring tests stop starting jobs after 40,000 cycles instead of 100,000,
the pooling tests and the INT16 extremes layers of the mode tests have fewer input channels,
`top_random_init` uses one instance, and the unit benches are built once for all their tests. These
changes are estimated to save about 650 s of CPU time, and a full run after them has not been timed
(`doc/verification.rst`, Run time). The forced mode W run of the 3x3 layer (`top_perf_conv_mode_w`, 311 s
of CPU) sets the tail.

The synthesis figures are for the design with speculation built, taken before the last change of the
accumulator unit's sum hold (a few gates of control). The run before this round's timing fixes gave
-642 ps unbuffered and -338 ps with the layout estimate. Place and route, hold timing and the fast corner
are measured unit by unit by `make pnr`, whose figures for each unit are in `doc/verification.rst` (Layout and
gate level).

## Known issues

- Max pooling drops an output only when every window that holds it lies inside its own PE group, as the
  specification states. A mode A group is one pixel, so mode A tiles drop only outputs that lie in no
  window. Judging a window across groups would need the top-pass partials of the whole tile at once.
- Speculation saves cycles only in layers whose passes hold several input-channel blocks. The sequencer
  runs far ahead of the PEs, so a decision usually arrives after the tile's lower passes have been
  fetched, and a tile can be cut only while both walkers are still on it. A 16x16x32 to 64 3x3 ReLU layer
  with 10 of its 16 tiles dropped whole took 10,425 cycles against 10,427 without speculation. The
  sequencer can hold a tile predicted to drop at the end of its top pass until its decision (`SPEC_WAIT`
  of `jnp_seq`, checked by `feed_drop_wait`), which took `top_spec_cycles` from
  18.2% to 22.3% fewer cycles, but it is 0 in `jnp_top`: with it set, a 1x1 INT16 x INT16 mode A layer of
  `top_spec_relu_a` hangs with some PEs short of the top pass of one tile, and on a layer of two blocks a
  pass it made the layer 8 to 18% slower.
- Speculation saves cycles only in layers whose tiles have long lower passes. The sequencer holds a tile
  predicted to drop at the end of its top pass until its decision only when its lower passes take at
  least 512 dense cycles, because the wait idles the array for about 300 cycles. The 8x16x128 to 64 3x3
  ReLU layer of `make test T=top_spec_cycles` takes 15,681 cycles against 20,181 without speculation with 6
  of 8 tiles dropped whole (6,912 lower-pass cycles). The 16x16x32 to 64 layer (two blocks a pass, 2,880
  lower-pass cycles in its 10 dropped tiles) does not wait and saves almost nothing, because its decisions
  arrive after the sequencer has left the tile. Holding its tiles made it 18.4% slower. Running the next
  tile's top pass while a tile waits for its decision has not been built.
- A waiting tile once took an earlier, still undecided tile's decision for its own, which hung a 1x1 INT16
  layer of `top_spec_relu_a` and gave wrong outputs in a 24-channel form of `top_spec_hold`. Since tiles
  with short lower passes no longer wait, no test is known to reach a waiting tile behind an undecided
  one. `top_spec_hold` (192 channels) runs the wait but passes on the earlier form too.
- A high-first tile of a layer that allows speculation waits for the bias entries of its 64-channel window
  unless a table bank of the accumulator unit holds them, and bias reads go ahead of the post-processor's
  parameter fetches on its read port 0. Neither cost has been measured at the top level.
- The PE array holds the lower drain round of every high-first tile until the decision, which costs a
  drain-bound layer the decision latency once a tile (`pe_high_first_stall`: 18,855 against 19,622
  cycles). A PE that has finished a dropped group before the decision has done its full work.
- The accumulator unit's decision assumes a mode A tile starts at a multiple of 8 channels, which the
  sequencer gives and an assertion checks.
- Mode W holds the weights of a super-tile in the weight buffer of the distribution network (160
  register-file macros, about 44,000 um2) only where they fit (`64 * W * K <= 4096`, 3x3 layers up to 112
  input channels at INT8). Other layers, and high-first tiles of layers that allow speculation, fetch every
  weight word once per array tile (or pass) and run at about half the MAC rate in mode W. The automatic
  choice keeps such layers in mode A (`feed_mode_w_perf`), but SKIP_MODE 2 still forces them.
- The monitor's estimates leave out the spread of work between PEs, which mode W meets more than mode A
  (half-zero weights give 80.8% of the mode A cycles on the feed bench, not 50%). On the dense 3x3 layer of
  `feed_perf` with random weights, the automatic choice moves two of nine super-tiles to mode W and takes
  43,586 cycles against 41,614 in mode A. The overlap of a change to mode W with the last mode A tile is
  taken as that tile's dense cycles, which is a guess.
- The specification leaves the tile shape of a layer and the issue order of super-tiles to the design. The
  testbench therefore accepts mode counters that the reference model reproduces for some tile shape of each
  layer and one of four issue orders of each job.
- Depthwise 3x3 reaches 16.1% against its 25% budget, because every 16-channel tile fetches its input patch
  (100 words for an 8x8 tile) through the word port, while queue fill allows 72 cycles a tile. Splitting the
  fetch across both ports has not been built. It needs both walkers to share the row port within a tile,
  a second write path into the patch buffer (words split by address parity land in different banks), and
  the monitor to count each operand on each port.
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
- `make synth` misses 400 MHz (table above). Only two groups of paths fail: the post-processor's lane
  multipliers and activation-table slope products (171 endpoints, -120 ps unbuffered; the post-processor
  alone gives -87 ps, `make synth TOP=jnp_vpu`) and the accumulator unit's speculation bound
  `R = 2048 S + 128 S + 8 S` (77 endpoints, -87 ps, although `make synth TOP=jnp_acc_spec` alone meets
  timing by 77 ps). The held patch, the word fetch, the monitor, the PE's occupancy flags and the
  post-processor's reset path, which failed in the previous run, now meet timing. The monitor
  alone, with its choice datapath and the mode W floor, meets timing by +368.7 ps (`make synth
  TOP=jnp_monitor`, 8,609 cells). The distribution network alone (`make synth TOP=jnp_dist`, with the
  weight buffer) gives -337.7 ps unbuffered and +6.0 ps with the layout estimate, on paths from the layer
  fields at its input ports to the patch's pixel flags (58 endpoints) and from the lane count to the
  magnitude sums of the rows unit (1,722 endpoints, -227.2 ps). No path of the weight buffer fails. The reset term stays in the ready of `jnp_fifo` and
  `R = 2048 S + 128 S + 8 S` (77 endpoints, -87 ps). The bound now takes two stages, and `make synth
  TOP=jnp_acc_spec` alone meets timing by 186 ps (107 ps with the layout estimate), but the whole design
  has not been synthesized again. The held patch, the word fetch, the monitor, the PE's occupancy flags and the
  post-processor's reset path, which failed in the previous run, now meet timing. `make synth
  TOP=jnp_monitor` builds the monitor with `MODE_W_BUILT` and `HIGH_FIRST_BUILT` at 0, so it does not time
  the choice datapath that `jnp_top` builds. The reset term stays in the ready of `jnp_fifo` and
  `jnp_skid`, because the checkers require every ready low in the first cycle that rst_n is low, which a
  registered ready cannot give. The design is about ten times the planned size, mostly PE pipeline and
  accumulator flops, and synthesis needs up to 7.5 GB.
- A high-first tile that meets magnitude sum sets still owed to tiles that have ended must wait. `make test
  T=acc_owed_hf` delays every set by 400 cycles and requires such waits (714 cycles of them), and
  `acc_high_first` reaches the case for 14 cycles. The accumulator bench forwards no biases, so no output
  qualifies there, and a tile that read another tile's sums would still drop nothing. The tests therefore
  show the wait but not which set the tile reads. On an earlier form of that hold, a mutant that ignored
  the owed count survived `acc_spec_*`, `top_spec_relu_auto`, `top_spec_pool_auto` and
  `top_random_ring_s1`, and it has not been run against `acc_owed_hf`.
- The bound checkers take about a quarter of the simulator's CPU time (measured on `top_layer_precision`).
- The specification has no idle flag per unit, so after every failed job the top-level tests read the idle
  outputs of the top's internal interfaces.
- Under Verilator only part of the suite runs (`dv/xfail_verilator.list`). `tb_top` takes about 21 minutes
  to build at `-O0` and runs about 85 cycles a second; 14 top-level tests pass there and the others have
  not been run. The accumulator backdoor is now kept in Verilator
  builds and translates there, but the tests that use it (the `acc_*` unit tests and four top-level tests)
  have not run under Verilator yet and stay listed. The speculation benches and tests (`acc_spec_*`,
  `pe_spec_*`, `feed_drop*`, `top_spec_*`), `monitor_long` and `feed_mode_w_perf` have not been run under
  Verilator, and neither have the unit benches changed since the last Verilator run.
- `make test` takes about 15 minutes on 8 cores, above the ten minutes the flow aims at. The longest tests
  (`top_perf_conv_mode_w`, about 467,000 cycles, the random ring tests and `top_pool_types`) set the tail
  and exceed the 900 s `TEST_TIMEOUT` on a heavily loaded machine.
- `make pnr` does not exist yet. `make formal` proves the DMA with two read and two write bursts in flight
  and with stand-ins for its row walkers, burst splitters, load writer and store reader. Its reads, drain
  and abort tasks are bounded (16, 24 and 24 cycles). The 2,000-cycle bound from a detected error to STATE
  FAILED is not proven: the abort task shows only a DMA drain of at most 12 cycles, with bursts of one or
  two beats and a memory that answers at once.
- `make formal` does not exist yet.
- `make pnr` passes for 6 of the 11 units. `jnp_dma` missed twice on detailed routing (best 906 DRC
  violations, at 25% utilization), 807 of them on M4 and 645 against power, at the pin edges of its
  `fakeregfile_128x64` macros. `jnp_dist` was stopped in detailed routing with 2,137 violations left,
  and `jnp_spad` in placement, both for lack of time. `jnp_acc` and `jnp_vpu` were not
  laid out for lack of time on the shared machine. Figures per unit are in `doc/verification.rst` (Layout and
  gate level).
- `tb_top` reaches into the design's hierarchy and sets INSTANCE_ID, so no test of `dv/tests.list` runs on
  the netlist of `make synth`. `make gates` runs `dv/gate/tb_gate.sv` instead, which checks reset from
  unknown state and the register file at the ports, and runs no job.
- `make test` took 13 to 17 minutes on 8 cores, above the ten minutes the flow aims at. After the cuts of
  the test sizes it is estimated at 5,100 to 5,800 s of CPU time (11 to 12 minutes on 8 cores, 42 to 49 on
  2), which has not been measured. Every top-level test builds `tb_top` again (7 s of CPU time with one
  instance, 12 s with two), because the simulator keeps no build of a bench with DPI-C code.
- On a machine loaded far beyond its cores the simulator often restarts a long test from its first cycle
  after an internal fault, which loses the CPU time spent and can exceed the 900 s `TEST_TIMEOUT`. Its
  repeatable mode avoids this but took twice the CPU time on `vpu`, so it is off.
- `make formal` and `make pnr` do not exist yet.
