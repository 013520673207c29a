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
multiply driven nets. `make mutants` runs the mutant table. The tools and their versions are listed in
`tools/README.rst`. `.ci/run` installs what the flow needs and runs the test command.

## Measured results

Each figure is printed by the test named beside it. The targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC utilization, dense INT8 3x3 conv 56x56x64 to 64, stride 1, padding 1, data in the scratchpad | at least 85% of 512 a cycle | 99.9% (226,073 cycles) | `make test T=top_perf_conv` |
| Same layer, activations with 50% zero slices | at most 65% of the dense cycles | 53.7% | `make test T=top_perf_conv` |
| DMA read, contiguous, 300-cycle memory | at least 10 GB/s | 12.5 GB/s | `make test T=top_perf_dma_read` |
| DMA read, 256-byte rows at a 1 KiB pitch | reported only | 7.56 GB/s | `make test T=dma_bandwidth` |
| Error detection to ready | at most 2,000 cycles | 459 cycles at most | `make test T=top_err_abort` |
| Mutants (deliberate test bugs in copies of the RTL) | every one killed, at most two waived | 28 killed, 2 waived | `make mutants` |

`make test` ran 67 simulation tests and the model cross-check (284 cases) in about 5 minutes on 8 cores.
Line and branch coverage, formal proofs, synthesis and place and route have not been run.

## Known issues

- Pooling is not built. A descriptor with POOL_MODE other than 0 fails validation with sub-code POOL.
- Mode W (weights skipped), high-first slice order and speculation are not built. The sparsity monitor
  computes its estimates (MONITOR registers) but always selects mode A in merged order, and TILES_MODE_W,
  TILES_HIGH_FIRST and GROUPS_DROPPED stay 0.
- 1x1 convolution and matrix multiply at INT8 reach only about 50% of the MAC rate, because the
  activation patch is fetched again for every channel group. Depthwise layers are bounded by queue fill.
- The post-processor writes INT16 outputs at half rate and runs elementwise add at half a beat a cycle,
  because it has one write and one read port. DMA stores run at 0.5 beats a cycle for the same reason.
- Errors found while a job drains are not counted in ERR_CODE.LATER by the DMA, and when several
  scratchpad or accumulator banks find an uncorrectable word in one cycle only the lowest bank's address
  is reported (the fault flag is set either way).
- The command processor fetches the next descriptor only once the prefetched one has entered its load
  phase, so layers shorter than a fetch and validation (about 30 cycles plus the memory latency) leave gaps.
- The scrubber has no aging and can wait indefinitely on a bank that clients never leave idle.
- The RAM backdoor tasks stop the run under Verilator, so the error tests that flip RAM bits run only in
  the simulator.
- Two mutants (m21, m24) are waived as equivalent by reasoning, without an equivalence proof.
- `make coverage`, `make formal`, `make synth` and `make pnr` do not exist yet.
