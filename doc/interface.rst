Jujube-NPU interface specification
==================================

Jujube-NPU is a neural-network accelerator with one 400 MHz clock and one synchronous reset. Software
places layer descriptors in a ring in memory and rings a doorbell. The block fetches the descriptors over
its AXI4 manager port, loads tensors into its 512 KiB scratchpad, computes each layer, writes the outputs
back to the scratchpad, stores them to memory and raises its interrupt. This document specifies everything
that can be seen at the ports and registers. It is the reference for the reference model and the tests.

Conventions
-----------

* Addresses are byte addresses. Memory and the scratchpad are little-endian: byte ``k`` of a word holds
  bits ``[8k+7:8k]``.
* A scratchpad word is 16 bytes (128 bits). Word ``w`` holds scratchpad bytes ``16w`` to ``16w+15``.
* An element of precision ``B`` bits (4, 8 or 16) at position ``e`` of a word occupies bits
  ``[e*B+B-1:e*B]``. A word holds ``E = 128/B`` elements (32, 16 or 8).
* ``ceil(a/b)`` rounds up. Integers are two's complement.

Ports
-----

``jnp_top`` has one parameter, ``INSTANCE_ID`` (8 bits, default 0), readable in the ID register. Nothing
else about an instance can be configured.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - subordinate
     - 12-bit address, 32-bit data
     - AXI4-Lite register window of 4 KiB; ``awprot`` and ``arprot`` are ignored
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - manager
     - 40-bit address, 256-bit data, 6-bit ID
     - AXI4 with ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``,
       ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arcache``, ``arprot``, ``rid``, ``rdata``, ``rresp``, ``rlast`` and the handshakes
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``fault``
     - out
     - 1
     - level, ``|FAULT_STATUS``, to the SoC safety controller

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk`` and must stay low for at least two cycles. From the first
rising edge at which it is low until it is high again:

* every READY and VALID output of both AXI ports is low, so no transfer is accepted or issued;
* all control state holds the reset values given below, and ``irq`` and ``fault`` are low.

Before that first edge the outputs are undefined, as for any synchronous reset.

Inside the block, ``rst_n`` reaches the register file and the DMA engine directly and every other unit
through one register stage. Those units enter reset at the second rising edge at which ``rst_n`` is low and
leave it one cycle after the ports do. The PEs register their reset once more and follow one cycle after
the PE array, which the two cycles of reset cover. Every unit holds the readies of its
own inputs low while it is in reset. The latency is not seen at the ports: in the first cycle after reset ends the register
file and the DMA engine send nothing to the other units, and the job start of a doorbell accepted in that
cycle reaches the command processor after it has left reset. The scratchpad initialization below starts
when the scratchpad leaves reset, and its cycle count includes the stage.

``rst_n`` is also the reset of both AXI interfaces. It must be asserted together with the reset of the
interconnect ports that face the block. A transaction left open by a reset is abandoned on both sides, and
its responses must never reach the block after reset.

The scratchpad contents are not reset. In the first cycle after reset ends the register file accepts
accesses and returns reset values. The scratchpad then writes a valid all-zero codeword (data zero) into
every word, which takes ``SPAD_INIT_CYCLES`` = 2,048 cycles plus at most 16 cycles of pipeline. While it does
so, ``STATUS.INIT_DONE`` reads 0, the scrubber is held, and a job whose doorbell was accepted waits before
its first descriptor fetch. Scratchpad contents written before ``INIT_DONE`` is 1 (by a backdoor in a
testbench) are overwritten.

Register map
------------

Registers are 32 bits wide at word-aligned offsets, and address bits ``[1:0]`` are ignored. Bits not listed
read 0 and ignore writes. Each byte lane is written only when its WSTRB bit is set. Types: RO read-only
(writes ignored), RW read-write, W1C write 1 to clear, WO write-only (reads 0), RC read-write where any write
clears the register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x0100_00ii
     - ``[7:0]`` INSTANCE_ID, ``[31:16]`` VERSION (0x0100)
   * - 0x004
     - STATUS
     - RO
     - 0
     - ``[1:0]`` STATE (0 IDLE, 1 BUSY, 2 DONE, 3 FAILED), ``[2]`` INIT_DONE, ``[3]`` ABORTING (abort
       requested, job not yet ended)
   * - 0x008
     - ABORT
     - WO
     - 0
     - ``[0]`` write 1 to abort the running job
   * - 0x010
     - RING_BASE_LO
     - RW
     - 0
     - ``[31:8]`` ring base address bits 31 to 8; bits ``[7:0]`` read 0 (the ring is 256-byte aligned)
   * - 0x014
     - RING_BASE_HI
     - RW
     - 0
     - ``[7:0]`` ring base address bits 39 to 32
   * - 0x018
     - RING_SIZE
     - RW
     - 0
     - ``[15:0]`` number of entries
   * - 0x01C
     - RING_HEAD
     - RO
     - 0
     - ``[15:0]`` index of the entry the next job starts at
   * - 0x020
     - RING_TAIL
     - RW
     - 0
     - ``[15:0]`` doorbell; a write rings it (see Jobs)
   * - 0x030
     - ERR_CODE
     - RO
     - 0
     - ``[3:0]`` CODE, ``[15:8]`` SUB_CODE, ``[31:16]`` LATER (errors after the first, saturating)
   * - 0x034
     - ERR_ADDR_LO
     - RO
     - 0
     - ``[31:0]`` address bits 31 to 0 of the first error
   * - 0x038
     - ERR_ADDR_HI
     - RO
     - 0
     - ``[7:0]`` address bits 39 to 32
   * - 0x040
     - FAULT_STATUS
     - W1C
     - 0
     - ``[0]`` SPAD_DED, ``[1]`` ACC_DED, ``[2]`` RESIDUE
   * - 0x044
     - IRQ_STATUS
     - W1C
     - 0
     - ``[0]`` DONE, ``[1]`` FAILED, ``[2]`` FAULT, ``[3]`` DOORBELL_IGNORED
   * - 0x048
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x050
     - SPAD_CE_COUNT
     - RC
     - 0
     - single-bit errors corrected in the scratchpad, saturating at 2^32-1
   * - 0x054
     - ACC_CE_COUNT
     - RC
     - 0
     - single-bit errors corrected in the accumulator SRAM, saturating
   * - 0x060, 0x064
     - JOB_CYCLES_LO, _HI
     - RO
     - 0
     - cycles of the last or running job, 64 bits
   * - 0x068, 0x06C
     - SKIP_ACT_LO, _HI
     - RO
     - 0
     - activation slices skipped by the PEs in the job, 64 bits
   * - 0x070, 0x074
     - SKIP_WGT_LO, _HI
     - RO
     - 0
     - weight slices skipped by the PEs in the job, 64 bits
   * - 0x078
     - TILES_MODE_A
     - RO
     - 0
     - array tiles run with activations skipped
   * - 0x07C
     - TILES_MODE_W
     - RO
     - 0
     - array tiles run with weights skipped
   * - 0x080
     - TILES_MERGED
     - RO
     - 0
     - array tiles run in merged slice order
   * - 0x084
     - TILES_HIGH_FIRST
     - RO
     - 0
     - array tiles run in high-first slice order
   * - 0x088
     - GROUPS_DROPPED
     - RO
     - 0
     - output groups whose low-slice work speculation dropped
   * - 0x0A0
     - WATCHDOG
     - RW
     - 0
     - cycle limit per layer, 0 disables
   * - 0x0A4
     - SCRUB_CONTROL
     - RW
     - 1
     - ``[0]`` ENABLE
   * - 0x0A8
     - SCRUB_INTERVAL
     - RW
     - 256
     - ``[15:0]`` cycles between scrub reads; 0 counts as 1
   * - 0x0B0
     - MONITOR_MARGIN
     - RW
     - 8
     - ``[7:0]`` high-first order is taken when its estimate is within MARGIN/64 of merged order
   * - 0x0B4
     - MONITOR_THRESHOLD
     - RW
     - 64
     - ``[15:0]`` estimated saving in cycles below which the monitor keeps the previous mode
   * - 0x0C0
     - MONITOR_ZEROS_ACT
     - RO
     - 0
     - zero slices of the activation words of the last super-tile the monitor reported
   * - 0x0C4
     - MONITOR_ZEROS_WGT
     - RO
     - 0
     - zero slices of the weight words of that super-tile
   * - 0x0C8
     - MONITOR_ESTIMATE_A
     - RO
     - 0
     - estimated cycles of that super-tile in mode A, merged order
   * - 0x0CC
     - MONITOR_ESTIMATE_W
     - RO
     - 0
     - estimated cycles of that super-tile in mode W, merged order
   * - 0x0D0
     - MONITOR_SUPER_TILE
     - RO
     - 0
     - ``[15:0]`` INDEX of that super-tile within its layer, ``[16]`` VALID (a super-tile was reported
       in the job)

Unmapped offsets return SLVERR, and their reads return 0. Every other access returns OKAY.

The 64-bit counters read atomically. Each one captures its own high word when its low word is read, and
a read of its high word returns the value captured by the last read of its own low word. The per-job
counters (JOB_CYCLES, SKIP_*, TILES_*, GROUPS_DROPPED) and the MONITOR_* registers from 0x0C0 are cleared
when a doorbell starts a job and hold their values after the job ends. JOB_CYCLES counts the cycles in which
STATE reads BUSY. Counter inputs are registered, so a counter follows the event that increments it by one
cycle. A write to an RC register clears it whatever its WSTRB.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

The AW and W channels are independent and either may arrive first. A write takes effect in the cycle after
both its address and data have been accepted, and its B response follows. At most one write and one read
are outstanding. A read returns the register value of the cycle in which its address is accepted, so a read
accepted in the same cycle as a write takes effect returns the old value. Every channel may be
backpressured by the host, and the block holds its B and R responses until accepted.

Jobs and the descriptor ring
----------------------------

The ring is ``RING_SIZE`` entries of 256 bytes at ``RING_BASE``. Entry ``i`` is at ``RING_BASE + 256*i``.
A job is the sequence of entries from ``RING_HEAD`` up to and including the first entry whose LAST bit is
set, wrapping from ``RING_SIZE - 1`` to 0.

Doorbell. Every write to RING_TAIL is a doorbell, and the value is merged under WSTRB. A write while STATE
is not BUSY stores the value. If the new tail differs from
RING_HEAD and is below RING_SIZE, a job starts: STATE becomes BUSY, ERR_CODE and ERR_ADDR are cleared, the
per-job counters are cleared, and RING_BASE, RING_SIZE, RING_HEAD and RING_TAIL are taken for the job.
Otherwise no job starts and IRQ_STATUS.DOORBELL_IGNORED is set. A write to RING_TAIL while STATE is BUSY is
ignored (RING_TAIL keeps its value) and sets DOORBELL_IGNORED. Writes to RING_BASE and RING_SIZE while busy
take effect for the next job. Software must not change ring entries from head to tail while a job runs.

Success. When every phase of the LAST layer has finished (the last store's B responses have returned) and
no descriptor fetch is outstanding, RING_HEAD becomes the entry after the LAST entry (modulo RING_SIZE),
STATE becomes DONE and IRQ_STATUS.DONE is set.

Failure. When a job fails or is aborted, RING_HEAD becomes the job's RING_TAIL, before STATE becomes FAILED
and IRQ_STATUS.FAILED is set. The next job therefore starts at the entry after the failed job's doorbell
and never runs the rest of the failed job.

Running past the tail. If the entry just before RING_TAIL has been fetched and has no LAST bit, the job fails
with DESC_INVALID, sub-code PAST_TAIL, with that entry's address. No entry at or beyond RING_TAIL is
fetched.

Fetch ahead. Up to four entries are fetched ahead of the one being validated, in ring order. The DMA engine
passes read data on in the order the reads were issued, loads included, and an entry has arrived when its
first beat has been passed on. This happens after every earlier read has been passed on, and at the earliest
four cycles after the beat is taken at the port. Fetching stops once the LAST entry and every entry before it
have arrived. At most two fetches are issued after that, and with ARREADY high and a read ID free no fetch is
issued later than four cycles after it. Entries after the LAST entry and before RING_TAIL may therefore be
read. They are dropped, and a read error on them is never reported. A read error on an entry of the job is
reported as AXI_READ when validation reaches that entry.

Abort. A write of 1 to ABORT[0] while STATE is BUSY ends the job with code ABORTED unless an error has
already been recorded, in which case the first error stays. STATUS.ABORTING reads 1 from such a write until
the job ends, also when an earlier error makes the abort ignored. An abort while not busy is ignored.

A job may start before INIT_DONE. It waits for INIT_DONE before its first fetch.

Descriptors
-----------

A descriptor is 256 bytes, 64 words of 32 bits (word ``i`` at bytes ``4i`` to ``4i+3``). It is fetched as
one AXI burst of 8 beats of 32 bytes. Fields and reserved bits:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [3:0]
     - TYPE
     - 0 conv2d, 1 depthwise conv, 2 matrix multiply, 3 elementwise add
   * - 0
     - [4]
     - LAST
     - last layer of the job
   * - 0
     - [9:8], [11:10], [13:12]
     - ACT_PREC, WGT_PREC, OUT_PREC
     - 0 INT4, 1 INT8, 2 INT16
   * - 0
     - [16]
     - FENCE_LOAD_AFTER_COMPUTE
     - loads wait until the compute phase of every earlier layer of the job has finished
   * - 0
     - [17]
     - FENCE_LOAD_AFTER_STORE
     - loads wait until the store phase of every earlier layer has finished
   * - 0
     - [18]
     - FENCE_COMPUTE_AFTER_STORE
     - compute waits until the store phase of every earlier layer has finished
   * - 1
     - [1:0]
     - SKIP_MODE
     - 0 auto, 1 activations skipped (mode A), 2 weights skipped (mode W)
   * - 1
     - [3:2]
     - SLICE_ORDER
     - 0 auto, 1 merged, 2 high-first
   * - 1
     - [4]
     - SPEC_EN
     - speculation allowed
   * - 1
     - [5], [6], [7]
     - RELU_EN, TABLE_EN, BIAS_EN
     - fused ReLU, piecewise-linear table, bias add
   * - 1
     - [9:8]
     - POOL_MODE
     - 0 none, 1 max, 2 average
   * - 1
     - [11:10]
     - POOL_SIZE
     - window 2 or 3
   * - 1
     - [13:12]
     - POOL_STRIDE
     - 1 or 2
   * - 2
     - [15:0], [31:16]
     - IN_H, IN_W
     - input height and width in pixels
   * - 3
     - [15:0], [31:16]
     - IN_C, OUT_C
     - input and output channels
   * - 4
     - [3:0], [7:4]
     - KERNEL_H, KERNEL_W
     - 1 to 7
   * - 4
     - [9:8]
     - STRIDE
     - 1 or 2, both axes
   * - 4
     - [15:12], [19:16], [23:20], [27:24]
     - PAD_TOP, PAD_BOTTOM, PAD_LEFT, PAD_RIGHT
     - zero padding in pixels
   * - 5
     - [15:0], [31:16]
     - OUT_H, OUT_W
     - output height and width before pooling
   * - 6 to 10
     - [18:0]
     - ACT_BASE, WGT_BASE, OUT_BASE, QUANT_BASE, TABLE_BASE
     - scratchpad byte addresses, multiples of 16
   * - 16 + 12t
     - [0], [1]
     - XFER_EN, XFER_STORE
     - transfer slot ``t`` (0 to 3) is used; 0 load (memory to scratchpad), 1 store
   * - 17 + 12t
     - [31:0]
     - EXT_ADDR bits 31 to 0
     - memory byte address of the first row
   * - 18 + 12t
     - [7:0]
     - EXT_ADDR bits 39 to 32
     -
   * - 19 + 12t
     - [18:0]
     - SPAD_ADDR
     - scratchpad byte address of the first row, any alignment
   * - 20 + 12t
     - [15:0], [31:16]
     - SIZE0, COUNT1
     - bytes per row, rows in dimension 1
   * - 21 + 12t
     - [15:0], [31:16]
     - COUNT2, COUNT3
     - counts of dimensions 2 and 3
   * - 22 + 12t to 24 + 12t
     - [31:0]
     - EXT_STRIDE1 to EXT_STRIDE3
     - memory byte strides, unsigned, addresses wrap at 2^40
   * - 25 + 12t to 27 + 12t
     - [18:0]
     - SPAD_STRIDE1 to SPAD_STRIDE3
     - scratchpad byte strides

Every other bit of words 0 to 15 and of the transfer words is reserved and must be 0. The fields of a slot
whose XFER_EN is 0 must be 0 as well. Words 11 to 15 are reserved.

A transfer copies ``SIZE0`` bytes for every ``(i3, i2, i1)`` with ``i3 < COUNT3``, ``i2 < COUNT2``,
``i1 < COUNT1``, outermost ``i3``, between memory address ``EXT_ADDR + i1*EXT_STRIDE1 + i2*EXT_STRIDE2 +
i3*EXT_STRIDE3`` and scratchpad address ``SPAD_ADDR + i1*SPAD_STRIDE1 + i2*SPAD_STRIDE2 +
i3*SPAD_STRIDE3``. Scratchpad bytes outside the rows keep their values.

Validation
~~~~~~~~~~

Every descriptor is validated when it is fetched, while earlier layers may still run. The first rule that
fails, in the order below, ends the job with DESC_INVALID, the sub-code in ERR_CODE.SUB_CODE and the
descriptor's address in ERR_ADDR. Layers of the job that are still running are abandoned.

.. list-table::
   :header-rows: 1

   * - Sub-code
     - Name
     - Rule that fails
   * - 1
     - RESERVED
     - a reserved bit is 1
   * - 2
     - LAYER_TYPE
     - TYPE above 3
   * - 3
     - PRECISION
     - a precision code of 3
   * - 4
     - SHAPE
     - IN_H, IN_W, IN_C, OUT_C, OUT_H or OUT_W is 0
   * - 5
     - KERNEL
     - a kernel size of 0 or above 7, STRIDE not 1 or 2, or a padding not below the kernel size on its axis
   * - 6
     - OUT_SHAPE
     - ``IN_H + PAD_TOP + PAD_BOTTOM < KERNEL_H`` or ``OUT_H != floor((IN_H + PAD_TOP + PAD_BOTTOM -
       KERNEL_H) / STRIDE) + 1``, or the same for the width
   * - 7
     - TYPE_RULE
     - depthwise with ``IN_C != OUT_C``; matrix multiply with a kernel other than 1x1, stride 2 or any
       padding; elementwise add with a kernel other than 1x1, stride 2, any padding, ``OUT_C != IN_C`` or a
       POOL_MODE other than 0
   * - 8
     - POOL
     - POOL_MODE 3, or pooling with POOL_SIZE not 2 or 3, POOL_STRIDE not 1 or 2, or ``OUT_H`` or ``OUT_W``
       below POOL_SIZE, or pooling with ``R * OW * ceil(OUT_C/16)`` above 640, where ``OW`` is the pooled
       width and ``R`` is 9 for 2x2 and 10 for 3x3 windows at stride 1, 4 for 2x2 and 5 for 3x3 at stride 2
   * - 9
     - OPTION
     - SKIP_MODE 3 or SLICE_ORDER 3
   * - 10
     - ALIGN
     - ACT_BASE, WGT_BASE, OUT_BASE, QUANT_BASE, or TABLE_BASE when TABLE_EN is 1, not a multiple of 16
   * - 11
     - SPAD_BOUNDS
     - a tensor region of the layer (see Layouts) ends past 524,288
   * - 12
     - XFER
     - an enabled transfer with SIZE0, COUNT1, COUNT2 or COUNT3 equal to 0
   * - 13
     - XFER_BOUNDS
     - an enabled transfer whose last scratchpad byte, ``SPAD_ADDR + (COUNT1-1)*SPAD_STRIDE1 +
       (COUNT2-1)*SPAD_STRIDE2 + (COUNT3-1)*SPAD_STRIDE3 + SIZE0 - 1``, lies past 524,287
   * - 14
     - PAST_TAIL
     - the descriptor before RING_TAIL has no LAST bit

Layer phases and fences
~~~~~~~~~~~~~~~~~~~~~~~

A layer has three phases: load (its load transfers in slot order), compute, and store (its store transfers in
slot order). A phase with nothing to do finishes at once. Within a layer the phases run in that order. Across
layers:

* loads of consecutive layers run one after the other, and so do stores;
* compute of a layer starts only after compute of the previous layer has finished, and compute has finished
  only when every output of the layer is in the scratchpad, so a layer can read the previous layer's outputs;
* otherwise phases of different layers overlap: the load of layer n+1 may run during the compute of layer n,
  and the store of layer n during the compute of layer n+1 and the load of layer n+2;
* the fence bits of a descriptor hold its load or compute back until the named phase of every earlier layer
  of the job has finished.

Software sets a fence wherever a phase of a later layer writes bytes that an overlapping phase of an earlier
layer reads or writes. Without the fence the outcome is undefined.

Scratchpad layouts
------------------

Every tensor region starts at its base (a multiple of 16) and is a whole number of words. For a tensor of
precision ``B`` the number of words per group of ``C`` channels is ``cw(C, B) = ceil(C / (128/B))``. Channel
``c`` is element ``c mod (128/B)`` of word ``c div (128/B)`` of its group. Elements of a word past the last
channel are padding.

.. list-table::
   :header-rows: 1

   * - Tensor
     - Word index of element, relative to the base word
     - Region size in words
   * - activations ``A[y][x][c]`` (HWC), ACT_PREC
     - ``(y*IN_W + x)*cw(IN_C) + c div E_a``
     - ``IN_H*IN_W*cw(IN_C)``
   * - conv weights ``W[o][ky][kx][c]``, WGT_PREC
     - ``((o*KERNEL_H + ky)*KERNEL_W + kx)*cw(IN_C) + c div E_w``
     - ``OUT_C*KERNEL_H*KERNEL_W*cw(IN_C)``
   * - depthwise weights ``W[ky][kx][c]``
     - ``(ky*KERNEL_W + kx)*cw(IN_C) + c div E_w``
     - ``KERNEL_H*KERNEL_W*cw(IN_C)``
   * - matrix multiply: A is M x K with ``M = IN_H*IN_W`` and ``K = IN_C``; B is stored N by K as conv
       weights with ``N = OUT_C`` and a 1x1 kernel
     - as above
     - as above
   * - elementwise second operand ``B[y][x][c]`` at WGT_BASE, WGT_PREC
     - ``(y*IN_W + x)*cw(IN_C) + c div E_w``
     - ``IN_H*IN_W*cw(IN_C)``
   * - outputs ``O[y][x][c]`` at OUT_BASE, OUT_PREC
     - ``(y*OW + x)*cw(OUT_C) + c div E_o``
     - ``OH*OW*cw(OUT_C)``
   * - requantization table at QUANT_BASE
     - one word per output channel ``o``: bytes 0 to 3 bias (int32), 4 to 7 multiplier (int32), byte 8
       bits ``[5:0]`` shift (0 to 63); other bytes ignored
     - ``OUT_C``
   * - activation table at TABLE_BASE, when TABLE_EN
     - one word per segment ``i`` (0 to 15): bytes 0 to 3 breakpoint ``t_i`` (int32, unused for ``i = 0``),
       bytes 4 and 5 slope ``k_i`` (int16, 8 fraction bits), bytes 8 to 11 offset ``f_i`` (int32)
     - 16

``OH`` and ``OW`` are OUT_H and OUT_W, or the pooled sizes when pooling is on. Padding elements of weight
words (and of the elementwise second operand) must be 0. Padding elements of activation words can hold any
value and never change a result. The block writes every word of the output region, with 0 in padding
elements.

Arithmetic
----------

Every output is defined exactly by the steps below. The block computes the same bits whatever the skip mode,
slice order, speculation, sparsity or backpressure.

Signed-slice recoding
~~~~~~~~~~~~~~~~~~~~~

An operand of ``B`` bits becomes ``N = B/4`` digits. With ``n_i`` the signed value of nibble ``i`` (bits
``[4i+3:4i]`` read as a 4-bit two's complement number) and ``h_i`` its top bit, digit ``d_i = n_i +
h_{i-1}`` with ``h_{-1} = 0``. Every digit lies in [-8, 8] and ``sum(d_i * 16^i)`` equals the operand. For
example -128 gives ``d1 = -8, d0 = 0``; 127 gives ``d1 = 8, d0 = -1``; INT16 -32768 gives ``d3 = -8`` and
zeros; 32767 gives ``d3 = 8, d2 = 0, d1 = 0, d0 = -1``. Recoding is internal and exact, so it never shows in
an output. A slice is zero when its digit is 0. SKIP_ACT counts the zero slices of every activation word
delivered to a PE that holds a valid output pixel, in mode A. That includes the zero words of padded input
positions and the padding channels of a pixel's last word. For depthwise layers with mixed precisions only
the digits of the stored precision count. SKIP_WGT counts the zero slices of every weight word delivered in
mode W to a PE that holds a channel below OUT_C, including the padding channels of a channel's last word.

Accumulation
~~~~~~~~~~~~

Activation ``A``, weight ``W`` and the accumulator are signed; accumulation wraps modulo 2^32. Out-of-range
input positions (padding) contribute 0. With ``iy = y*STRIDE + ky - PAD_TOP`` and ``ix = x*STRIDE + kx -
PAD_LEFT``:

* conv2d: ``acc[y][x][o] = sum over ky, kx, c of A[iy][ix][c] * W[o][ky][kx][c]``;
* depthwise: ``acc[y][x][c] = sum over ky, kx of A[iy][ix][c] * W[ky][kx][c]``;
* matrix multiply: ``acc[m][n] = sum over k of A[m][k] * B[n][k]``, with ``m = y*IN_W + x``;
* elementwise add: ``acc[y][x][c] = A[y][x][c] + B[y][x][c]``.

Post-processing
~~~~~~~~~~~~~~~

For each output with channel ``o`` and the entry (bias ``b``, multiplier ``m``, shift ``s``) of its channel:

1. Bias: ``v = acc + b`` wrapped to 32 bits when BIAS_EN, else ``v = acc``.
2. Requantization: ``p = v * m`` exactly (64 bits); ``r = p`` when ``s = 0``, else ``r = sign(p) *
   floor((|p| + 2^(s-1)) / 2^s)``, which rounds to nearest with ties away from zero.
3. ReLU when RELU_EN: ``r = max(r, 0)``.
4. Table when TABLE_EN: ``y = sat32(r)``; ``i`` is the number of breakpoints ``t_1`` to ``t_15`` that are
   at most ``y``; ``r = round(y * k_i / 256) + f_i``, rounding to nearest with ties away from zero.
5. Saturation to OUT_PREC: ``q = min(max(r, -2^(B-1)), 2^(B-1) - 1)``.
6. Pooling when POOL_MODE is not 0, over the saturated outputs ``q`` of one channel: pooled output ``(py,
   px)`` covers rows ``py*S`` to ``py*S+P-1`` and columns ``px*S`` to ``px*S+P-1`` (``P`` POOL_SIZE, ``S``
   POOL_STRIDE) and ``OH = floor((OUT_H - P)/S) + 1``, ``OW`` likewise. Max pooling takes the maximum. Average
   pooling takes the sum divided by ``P*P``, rounded to nearest with ties away from zero. Outputs that lie
   in no window are dropped.

Skip mode, slice order and speculation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SKIP_MODE, SLICE_ORDER and SPEC_EN change only the cycle count and the counters, never an output bit.
Every array tile counts once in TILES_MODE_A or TILES_MODE_W and once in TILES_MERGED or TILES_HIGH_FIRST.
An elementwise add layer runs on the post-processor alone and has no array tiles, so it adds nothing to the
TILES registers, SKIP_ACT, SKIP_WGT or GROUPS_DROPPED.
A super-tile of ``C`` channels has ``ceil(C/E_w)`` array tiles of 64 pixels in mode A, and ``64/E_a`` array
tiles of ``E_a`` pixels and all ``C`` channels in mode W, whether or not their pixels lie inside the output.
Speculation may drop the low-slice work of an output only when ReLU or max pooling provably makes it
irrelevant, by the rule given under Speculation below.
The sparsity monitor chooses the skip mode and the slice order of every super-tile by the rule given
below, and follows the fields wherever they force a value.

High-first order fetches the operands again for every slice position of the streamed operand, except an
activation patch or weights that a super-tile holds, so it can be bound by the fetch ports where merged
order is not. A layer of INT16 activations and INT8 weights whose SKIP_MODE is 1 or 2 takes at most
``4*C + V + 2*A + 136*D + S`` cycles in high-first order, where

* ``C`` is the cycles of the same layer in merged order;
* ``V`` is the number of words of the broadcast operand (the weights in mode A, the activations in mode W)
  that the high-first run streams, which is the count of the lists under Sparsity monitor over every array
  tile of the layer times the passes (4 in mode A, 2 in mode W);
* ``A`` is the number of scratchpad accesses of the post-processor, the DMA and the scrubber during the
  high-first run;
* ``D`` is the number of tiles that wait for their decision (see Speculation), which is 0 with SPEC_EN 0;
* ``S`` is the number of cycles in which, while a tile waits, the post-processor holds off an output of an
  earlier tile, which is 0 where the post-processor takes every output as it comes.

``4*C`` covers the words and the slice work of the passes. ``V`` and ``2*A`` cover the reads of the
streamed operand that lose their scratchpad bank to another access, and ``136*D + S`` the waits. How many
reads lose their bank depends on the addresses and the data, and the waits come on top, so the cycles
alone can come to more than four times those of merged order. Where SKIP_MODE is 0 the monitor may choose
another skip mode for a super-tile in each order, and no bound relates the two runs.

Speculation
~~~~~~~~~~~

Speculation works on high-first tiles. After the top pass the accumulator unit knows a partial sum of every
output of the tile and a bound on what the lower passes can still add. An output group whose outputs are
all irrelevant to the result is dropped: its lower passes are not computed, or only in part, and the
partial sum reached stands in for the full sum. The outputs stay bit-exact, because a dropped output either gives 0 after ReLU
whatever its lower passes add, or never decides the maximum of a pooling window.

Speculation is applied to a tile when all of the following hold. In every other tile nothing is dropped.

* The layer is a 2-D convolution or a matrix multiply (depthwise layers always run in merged order).
* SPEC_EN is 1, TABLE_EN is 0, and RELU_EN is 1 or POOL_MODE is 1 (max).
* The tile runs in high-first order, so its streamed operand is INT8 or INT16.

The streamed operand ``x`` (the activations in mode A, the weights in mode W) has ``N = B/4`` digits, and
the top pass takes digit ``N-1`` of every element. The broadcast operand is ``w``. For an output with
reduction entries ``e`` (tap and input channel):

* ``P = sum over e of d_{N-1}(x_e) * 16^(N-1) * w_e`` is the top-pass partial, with ``d`` the digits of
  the recoding above.
* ``S`` is the magnitude sum of the broadcast operand over the output's reduction. In mode A it belongs to
  the output channel ``o`` and is the sum of ``|W[o][ky][kx][c]|`` over every tap and input channel (for
  matrix multiply, of ``|B[n][k]|``). In mode W it belongs to the output pixel and is the sum, over every
  tap whose input position lies inside the input, of the magnitudes of all elements of the ``cw(IN_C)``
  activation words at that position, padding elements included as stored. Padded positions add 0.
* ``R = 8 * (16^m - 1) / 15 * S`` bounds the lower passes, with ``m = N - 1`` remaining positions, because
  every digit lies in [-8, 8]. The full sum lies in ``[P - R, P + R]``.
* ``M = 2^(B-1) * S`` bounds the magnitude of the full sum, of ``P`` and of every partial sum.

.. list-table::
   :header-rows: 1

   * - Streamed operand
     - Positions ``N``
     - Remaining ``m``
     - Bound ``R``
     - Bound ``M``
   * - INT8 (INT4, INT8 or INT16 broadcast)
     - 2
     - 1
     - ``8 * S``
     - ``128 * S``
   * - INT16 (INT4, INT8 or INT16 broadcast)
     - 4
     - 3
     - ``2184 * S``
     - ``32768 * S``

An output qualifies when its channel's multiplier ``mult`` is above 0 and ``M + |b| < 2^31``, where ``b`` is
the channel's bias when BIAS_EN is 1 and 0 otherwise. Then neither the accumulation nor the bias add can
wrap, ``P`` is exact, and bias, requantization, ReLU and saturation are non-decreasing in the sum. An
output that does not qualify is never irrelevant, and it never decides another output's drop.

An output is irrelevant when one of the following holds.

* ReLU. RELU_EN is 1, the output qualifies and ``P + b + R <= 0``. The full sum and the stand-in both
  lie in ``[P - R, P + R]``, so both plus ``b`` are at most 0 and both give 0.
* Max pooling. POOL_MODE is 1, the output qualifies, and either it lies in no pooling window, or every
  window that holds it lies wholly inside the output's PE group (defined below) and holds another output
  ``o'`` of the same channel such that ``o'`` qualifies and ``P' - R' >= P + R``. The bias is the same on
  both sides and cancels.

Ties are included on purpose, in both rules (``P + b + R = 0``, ``P' - R' = P + R``). The stand-in of a
dropped output is at most ``P + R``, so it never exceeds the window's maximum. If a dropped output holds
the maximum, its dominating ``o'`` has ``P' - R' = P + R``, which equals the maximum, so ``o'`` holds it
too. Should ``o'`` be dropped as well, its output is still exact, by the ReLU rule or because dominating it
needs ``R' = 0``. The window's maximum is therefore unchanged even when two outputs dominate each other.

The sequencer cuts the output into blocks of 64 pixels, ``2^w`` columns wide and ``64/2^w`` rows high,
starting at pixel (0, 0). It picks ``w`` once per layer. With ``h`` and ``v`` the smallest integers up to 6
for which ``OUT_H <= 2^h`` and ``OUT_W <= 2^v``, ``w`` starts at ``max(6 - h, 3)``, or at ``v`` when ``v`` is
smaller and pooling is off, and moves one step toward 3 while the patch ``P`` of such a block (see Sparsity
monitor) exceeds 512 words. A layer with pooling therefore has blocks at most 8 rows high.
Pixel ``i`` of a block lies at row ``i >> w`` and column ``i mod 2^w`` of the block. A mode A tile
holds the 64 pixels of its block, and a mode W tile holds ``E_a`` consecutive pixels of it (``i`` from
``k * E_a`` to ``k * E_a + E_a - 1``). A window that reaches a pixel outside the group never lets an output
be dropped, because the rest of the window is decided in another group or tile.

The decision is made per PE output group. In mode A a group is one pixel of the tile with the ``E_w``
channels of the tile that lie below OUT_C, and in mode W it is one channel below OUT_C with the pixels of
the tile that lie inside the output. A mode A group holds a single pixel, so in mode A the max-pooling
rule drops only outputs that lie in no window. A group is dropped when it holds at least one output and
every output it holds is irrelevant. In place of the accumulator of every output of the group the
post-processor then receives ``P`` plus the lower-pass terms computed before the drop took effect. This
stand-in lies in ``[P - R, P + R]`` and within ``M``, and the output words are the same as without
speculation. A
tile whose groups are all dropped can end before its lower passes are complete. Its lower-pass words
after the decision may then be missing, except those of the last input-channel block (mode A) or weight
word (mode W) of the final pass, which are always sent. A mode W tile of a layer that holds its weights
(see Sparsity monitor) always sends every pass, because the weight buffer replays its lower passes. The monitor counts only the top pass, so its
counts are not affected.

The sequencer also holds some tiles at the end of their top pass until the tile's own decision has
arrived. A tile waits when all of the following hold:

* its layer allows speculation and it runs in high-first order;
* it runs in mode A, or in mode W in a layer that does not hold its weights;
* it is predicted to drop;
* its lower passes without the last block of the final pass take at least 128 cycles on dense operands,
  which is ``32 * K * (U * (N - 1) - 1) / N`` for ``U = B`` input-channel blocks in mode A or ``U = W``
  weight words in mode W (see Sparsity monitor), ``K`` taps and ``N`` slice positions of the streamed
  operand.

A tile is predicted to drop when the latest decision of its layer at the time the tile is issued dropped
its tile. A mode A tile follows instead the latest decision on a mode A tile of its layer whose first
channel ``c0`` is the same modulo 64, once there is one. Before the first decision of its layer a tile is
predicted to drop when the cycles above come to at least 512. A waiting tile that is dropped ends right
after its top pass, and of its lower passes only the last block of the final pass is sent. A waiting tile
that is not dropped sends every word. No other tile waits, and a flush ends the wait.

SKIP_ACT and SKIP_WGT of a job that drops a group depend on when the decision reaches the PEs. They lie
between the count without the lower passes of the dropped groups and the count without speculation.

GROUPS_DROPPED counts every dropped group once. With SPEC_EN 0 a high-first tile drops nothing, and SPEC_EN
also allows the monitor to choose high-first order (see Sparsity monitor).

Sparsity monitor
~~~~~~~~~~~~~~~~

A super-tile is the group of array tiles that share one block of 64 output pixels and one range of up to
64 output channels. Super-tiles are numbered from 0 within a layer in the order they are issued. For every
super-tile the monitor counts the recoded words of both operands that stream to the distribution network,
and their zero slices (32 slices a word). The sequencer picks one tile shape of TH x TW pixels (TH*TW = 64)
per layer. An array tile holds ``G = E_w`` output channels, or ``G = E = min(E_a, E_w)`` channels in a
depthwise layer, and it streams these words.

* Activations. For every input-channel block (``B = ceil(IN_C/E_a)`` blocks, or one in a depthwise layer)
  there is one word for every position of the input patch of ``(TH-1)*STRIDE + KERNEL_H`` rows by
  ``(TW-1)*STRIDE + KERNEL_W`` columns. Positions outside the input give all-zero words.
* Weights. For every block, tap and output channel there are the weight words that hold the block's input
  channels, which is ``E_a/E_w`` words when ``E_a > E_w`` and one word otherwise. Words past ``cw(IN_C)``
  and channels past OUT_C give all-zero words. A depthwise tile streams one word per tap.

Depthwise words carry ``E`` channels, with the narrower operand sign-extended to the wider precision, and
all digits of the wider precision are counted. Padding elements of activation words are counted as stored.

The lists above describe a mode A super-tile in merged order. In mode W each of the ``64/E_a`` array tiles
of a super-tile streams the following words, with ``W = ceil(IN_C/E_w)`` weight words per channel and tap.

* Weights. For every weight word and tap there is one word for each of the 64 channels of the super-tile.
  Channels at or above OUT_C give all-zero words.
* Activations. For every weight word and tap there are ``max(1, E_w/E_a)`` activation words, each sent once
  for every pixel of the tile. A weight word narrower than an activation word uses the activation word that
  holds its channels, and that word is sent and counted again for every weight word it covers. Pixels
  outside the output, padded positions and words past IN_C give all-zero words.

A mode W super-tile therefore counts ``64 * W * K * max(1, E_w/E_a)`` activation words and ``64 * W * K *
64/E_a`` weight words. Each word is counted with its operand whatever port carries it. In high-first order
both operands are sent once per slice position, and only the words of the first pass are counted. ``c``
below depends only on the layer and the super-tile's channels, so it is the same in every mode and order.

The sequencer and the distribution network hold the patch of a super-tile across its array tiles. A held patch
is used by a mode A super-tile in merged order of a layer other than depthwise when ``B * P <= 512``, where
``P`` is the patch size in words. With ``R`` rows and ``Q`` columns in the patch given above, ``P = R * p``
for STRIDE 1 and ``P = 2 * R * p`` for STRIDE 2, and the pitch ``p`` is ``ceil(Q/STRIDE)``, raised for tiles
narrower than 8 columns by ``(TW - ceil(Q/STRIDE)) mod 8``. The first tile of such a super-tile sends the
activation words of all blocks once and the other tiles send none, so MONITOR_ZEROS_ACT and the activation
counts hold the words of one array tile instead of ``T``. The weight counts and ``c`` do not change. Every
tile of a mode A super-tile streams the same activation words, so MONITOR_ESTIMATE_A equals that of a fetched
patch when ``T`` is a power of two, and otherwise differs only by the truncation of ``q``.

They also hold the weights of a mode W super-tile. Held weights are used by a mode W super-tile in merged
order of a layer other than depthwise when ``64 * W * K <= 4096``, and such a layer is said to hold its
weights. The first tile of such a super-tile sends its weight words once and the other tiles send none, so
MONITOR_ZEROS_WGT and the weight counts hold the words of one array tile instead of ``64/E_a``. That factor is
a power of two, so MONITOR_ESTIMATE_W does not change. The activation counts and ``c`` do not change.

For an operand with ``n`` words and ``z`` zero slices, let ``d = 32n`` and ``s = max(0, L - 16)``, where
``L`` is the bit length of ``d``. The nonzero fraction is ``q = floor(256 * floor((d - z) / 2^s) /
floor(d / 2^s))``, and the estimate is ``2 * floor(c * q / 512)``. Here ``c`` is the dense cycle count of the
super-tile, ``32 * T * B * K`` for convolution and matrix multiply and ``T * K * 32/E`` for depthwise layers,
with ``T = ceil(C/G)`` array tiles for the ``C`` output channels of the super-tile and ``K = KERNEL_H *
KERNEL_W`` taps. MONITOR_ESTIMATE_A uses the activation counts and MONITOR_ESTIMATE_W the weight counts.

A super-tile is reported once both operands have passed its last word and both estimates are done, some 55
cycles later. The report updates the five MONITOR_* registers together. Every super-tile of a layer is
reported, in order, unless the next layer starts before its estimates are done.

The monitor also chooses the skip mode and slice order of every super-tile. A depthwise layer always runs
in mode A and merged order. In other layers the descriptor fields apply as follows:

* SKIP_MODE 1 gives mode A and 2 gives mode W for every super-tile.
* SLICE_ORDER 1 gives merged order. SLICE_ORDER 2 gives high-first order whenever the streamed operand
  (the activations in mode A, the weights in mode W) is INT8 or INT16. An INT4 streamed operand has a single
  slice position, so it always runs in merged order.
* SLICE_ORDER 0 gives merged order when SPEC_EN is 0.

The remaining fields are automatic. Super-tile 0 of a layer runs in mode A where SKIP_MODE is 0, and in
merged order where SLICE_ORDER is 0. Super-tile ``t+1`` is then chosen from the report of super-tile ``t``,
with ``E_A`` and ``E_W`` its two estimates (MONITOR_ESTIMATE_A and _W), ``c`` its dense cycle count and
MARGIN and THRESHOLD the MONITOR_MARGIN and MONITOR_THRESHOLD registers:

* Skip mode, when SKIP_MODE is 0. Mode W is compared at ``F_W``, its estimate raised to the cycles that
  its fetches take. In a layer that does not hold its weights, and where SLICE_ORDER 2 would run mode W in
  high-first order, ``F_W = 2c`` (saturating at 2^32-1), because every array tile fetches the weight
  words of 64 channels at one word a cycle. In a layer that
  holds its weights ``F_W = max(E_W, floor(c * max(E_a, E_w) / 32))`` when super-tile ``t`` ran in mode
  W, which covers the activation words on the row port. When it ran in mode A, ``F_W = E_W - floor(E_W *
  E_a / 64) + max(floor(E_W * E_a / 64), floor(c * E_a / 32) - floor(c * E_w / 64))`` (saturating at
  2^32-1, and with a negative difference taken as 0). A super-tile that changes to mode W fetches its
  weights (``c * E_a / 32`` cycles at one word a cycle) while the last mode A tile runs (``c * E_w / 64``
  cycles), and its first tile waits for the rest. If super-tile ``t`` ran in mode A, mode W
  is taken when ``F_W < E_A`` and ``E_A - F_W >= THRESHOLD``. If it ran in mode W, mode A is taken when
  ``E_A < F_W`` and ``F_W - E_A >= THRESHOLD``. Otherwise the mode of super-tile ``t`` is kept.
* Slice order, when SLICE_ORDER is 0 and SPEC_EN is 1. With ``E`` the estimate of the mode just chosen,
  high-first order is taken when that mode is mode A, the activations are INT8 or INT16 and ``floor(c/2) <=
  E + floor(E * MARGIN / 64)``. Otherwise the order is merged. The term ``floor(c/2)`` is the cost of
  passing every ring row once per slice position at two rows a cycle, which bounds high-first order from
  below. Mode W is never given high-first order by this rule, because a layer that does not hold its
  weights fetches them again for every pass, which costs at least ``2c``.

When a field is automatic, the choice for super-tile ``t+1`` is offered about 20 cycles after super-tile
``t`` is reported, and the sequencer waits for it at the super-tile edge. Otherwise it is offered when the
sequencer ends super-tile ``t``. MARGIN and THRESHOLD are read when the decision is made.

The rule is checked by the monitor unit tests (``make test T="monitor_choice monitor_auto monitor_flush"``)
and, from the counters of every job, by the top-level tests.

Errors and recovery
-------------------

The first error of a job is recorded in ERR_CODE and ERR_ADDR. Later errors of the job only increment
ERR_CODE.LATER. Every detection counts, also while the job drains: each further failing R beat of a transfer
or B response, each failing beat of the reported descriptor entry, each uncorrectable word read by a client
or the scrubber, and each accumulator or residue error. Failing beats of other descriptor fetches and
accumulator reads dropped by the flush are not counted, and the watchdog stops at the first error.
When several scratchpad banks find an uncorrectable word in the same cycle, the word whose bank is lowest
is the one reported and the others count in LATER. The bank of word address ``w`` is the XOR of the four
nibbles of ``w``. The syndrome registers are written when the job ends, in the cycle STATE becomes FAILED, so
they read 0 while the job drains.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - ERR_ADDR
   * - 1
     - DESC_INVALID
     - a validation rule fails
     - descriptor address
   * - 2
     - AXI_READ
     - SLVERR or DECERR on a read beat
     - ARADDR of the burst
   * - 3
     - AXI_WRITE
     - SLVERR or DECERR on a write response
     - AWADDR of the burst
   * - 4
     - SPAD_DED
     - a double-bit error or poisoned word read from the scratchpad, by any client or the scrubber
     - scratchpad byte address of the word
   * - 5
     - ACC_DED
     - a double-bit error in the accumulator SRAM
     - ``bank*2048 + row`` of the accumulator word
   * - 6
     - RESIDUE
     - the residue check of a finished tile fails
     - scratchpad byte address of the output word that holds the tile's first output, computed with the
       unpooled output layout
   * - 7
     - WATCHDOG
     - WATCHDOG is not 0 and that many cycles passed since the job started (including the wait for
       INIT_DONE) or a layer last finished
     - address of the oldest validated descriptor of the job whose layer has not finished, or, when there
       is none, of the entry after the last one validated (the job's first entry before any is validated)
   * - 8
     - ABORTED
     - software abort
     - as for WATCHDOG

A layer's finish restarts the WATCHDOG count at most 11 cycles after its last B response is taken, and 4
cycles after it when no completion of another transfer is reported in those cycles.

After the first error the block stops issuing work and drains. An AXI error is detected in the cycle after
its failing R beat or B response is taken.

* From the cycle after the detection no new AR or AW is offered.
* Every outstanding R beat and B response is accepted.
* The W beats of every burst whose AW was already issued are sent, and every beat first offered from the
  second cycle after the detection has WSTRB all zero, so every burst completes exactly once and no byte is
  written after STATE reads FAILED.
* Compute is flushed, and partially computed tiles are dropped.

When no AXI transaction is outstanding and every unit is idle, RING_HEAD becomes the job's tail, STATE becomes
FAILED and IRQ_STATUS.FAILED is set. The block then accepts the next doorbell without a reset. With a memory
whose latency is at most L cycles, that accepts addresses and W beats without stalling and that returns the
beats of a read burst one a cycle, STATE reads FAILED at most ``L + 786`` cycles after the error was
detected, and an abort ends the job within the same time after the write to ABORT. At the 300 cycles of the performance target this is 1,086 cycles, within the target of
2,000. A memory that never answers cannot be drained, and only a reset recovers.

Fault. Every detection of a double-bit error (scratchpad or accumulator) or a residue mismatch sets its flag
in FAULT_STATUS, at any time, whether a job runs or not and whatever error the job recorded first. ``fault``
is the OR of FAULT_STATUS and stays high until software clears the flags. Every detection also sets
IRQ_STATUS.FAULT, even when its flag is already set.

Single-bit errors in the scratchpad or the accumulator SRAM are corrected on every read and counted in
SPAD_CE_COUNT and ACC_CE_COUNT. They never end a job. An accumulator SRAM read checks only the words that
hold outputs of its tile, so a word that no tile wrote, such as that of a channel at or above OUT_C in mode
W, is neither reported nor counted.

Bank wait. A request on any of the ten scratchpad client ports is accepted at most 32 cycles after it was
issued, however busy the other ports and the scrubber keep its bank. The order in which requests that meet
on one bank are accepted is otherwise free.

Scrubber. When SCRUB_CONTROL.ENABLE is 1 and INIT_DONE is 1, the scrubber reads one scratchpad word every
SCRUB_INTERVAL cycles, walking every word in turn, at the lowest priority. A scrub read that has waited 15
cycles for its bank goes ahead of every client, so it is accepted at most 18 cycles after it was issued,
however busy the clients keep the bank. Scrub reads are issued at most ``max(SCRUB_INTERVAL, 19)`` cycles
apart, so every word is read at least once in any ``32768 * max(SCRUB_INTERVAL, 19) + 18`` cycles while
the scrubber runs. The interval is counted from the last scrub read, so a read is issued at once when
SCRUB_INTERVAL is lowered below the cycles that have already passed. A single-bit error is corrected in
the memory and counted. A double-bit error is reported once (FAULT_STATUS.SPAD_DED, and SPAD_DED for a
running job) and the word is written back poisoned. A poisoned word is not reported again by the scrubber.
A client read of a poisoned word fails its job with SPAD_DED, and a full-word write clears the poison.

AXI4 manager behaviour
----------------------

* Bursts are INCR, 32 bytes a beat (``axsize`` 5), 1 to 16 beats, and never cross a 4 KiB boundary.
  ``axcache`` is 0b0010 and ``axprot`` is 0.
* Read bursts use IDs 0 to 23 and at most 24 are outstanding; an ID is not reused until its last beat has
  arrived. Read bursts free their IDs in issue order, so a burst that returns late stops new reads once the
  23 bursts after it have been issued. Write bursts use IDs 0 to 15 and at most 16 are outstanding; an ID is
  not reused until its B response has arrived. Read data of different IDs may return in any order and
  interleaved.
* A descriptor fetch is one 8-beat read of the 256-byte entry.
* Loads read only the 32-byte beats that hold bytes of their rows, so they may read up to 31 bytes before
  and after each row. Stores write only the bytes of their rows, marked by WSTRB.
* The manager sends W beats in AW order. The first W beat of a burst may be offered from the cycle its
  AWVALID rises, before AWREADY, so a subordinate may wait for WVALID before it raises AWREADY. No W beat
  is offered before its burst's AWVALID.
* A read or write of a layer's transfers may be outstanding while other phases run; a layer's store phase
  finishes when its last B response has arrived.

Shared resources and ordering
-----------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - hardware sets a W1C bit in the cycle software clears it
     - the bit stays 1
   * - an RC counter written in the cycle it increments
     - the counter holds that cycle's increment
   * - a doorbell written in the cycle a job ends
     - STATE is still BUSY, so the doorbell is ignored and DOORBELL_IGNORED is set
   * - an abort written in the cycle a job ends
     - ignored; the job ends with its own outcome
   * - an abort after an error was recorded
     - ignored; the first error stays
   * - an error detected in the cycle the last store of the job finishes
     - the job fails with that error
   * - two bytes written by the loads of one layer
     - the later transfer slot, and within a transfer the later row, wins
   * - two bytes written by the stores of one layer
     - the order is free
   * - scratchpad bytes touched by phases of different layers
     - ordered by the phase rules and fences above; without a fence the outcome is undefined
   * - the layer's output region overlapping its own input, weight or table region
     - undefined
   * - a scrub write-back and a client write to the same word
     - the client write wins, and the scrub write-back is dropped
   * - memory bytes stored by one layer and loaded by a later one
     - ordered only by FENCE_LOAD_AFTER_STORE
   * - two instances on one memory
     - independent; each has its own ring and buffers

Performance targets
-------------------

These are the specification's targets. ``make test`` measures each one and reports the figure beside its
target.

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
   * - MAC utilization of at least 85% of 512 per cycle
     - dense INT8 3x3 conv, 56x56x64 to 64 channels, stride 1, padding 1, data resident in the scratchpad
   * - at most 65% of the dense cycle count
     - the same layer with activations whose recoded slices are 50% zero
   * - at least 10 GB/s sustained read (0.78 beats a cycle at 400 MHz)
     - contiguous load from a memory with a fixed 300-cycle latency
   * - at most 2,000 cycles from any detected error to STATE FAILED
     - memory latency of 300 cycles

Dense operands have no zero slice. In the second target every activation slice is zero with probability one
half, and the dense cycle count is the MAC-bound 225,792 cycles.
