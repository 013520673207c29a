Jujube-NPU microarchitecture
============================

Jujube-NPU computes one layer at a time on an array of 64 processing elements (PEs), each with 32 signed 5x5
multipliers. Operands are recoded into signed radix-16 slices, and the PEs skip zero slices of one operand
while the other operand is broadcast to all of them. The idea of signed slices, of skipping on the sparser
operand and of high-slice-first output speculation comes from Im et al., "Sibia: Signed Bit-slice
Architecture for Dense DNN Acceleration with Slice-level Sparsity Exploitation" (HPCA 2023), abstract and
Section I. We keep the ideas and choose our own sizes, precisions and rules, and our speculation never
changes a result bit.

Everything runs on one clock at 400 MHz with one synchronous reset, so there are no synchronizers.

Units
-----

.. code-block:: text

              AXI4-Lite                                AXI4 256-bit manager
                  |                                          ^   |
             +----v----+  job, abort   +---------+ transfers +-+---v-+
      irq <--+  regs   +-------------->+   cmd   +---------->+  dma  |
    fault <--+         +<--------------+         | descriptors+--+---+
             +---------+ status, error +----+----+               | 2 load ports, 1 store port
                                            | layer config       v
             +---------+  fetch ports  +----v----+  params  +---------+
             |   seq   +-------------->+  spad   +<-------->+   vpu   |
             +----+----+               | 16 banks|  outputs +----^----+
                  | words, tiles       +---------+               | output beats
             +----v----+    counts     +---------+          +----+----+
             | recoder +-------------->+ monitor |          |   acc   |
             +----+----+               +----+----+          +----^----+
                  | slice words             | choice             | drained groups
             +----v----+                    v (to seq)     +-----+-----+
             |  dist   +---- rows, queue words ----------->+ pe_array  |
             +---------+                                   +-----------+

.. list-table::
   :header-rows: 1

   * - Module
     - Unit
     - Contents
   * - ``jnp_regs``
     - registers and interrupts
     - AXI4-Lite subordinate, doorbell, abort, status, syndrome, fault flags, counters
   * - ``jnp_cmd``
     - command processor
     - descriptor fetch and prefetch, validation, layer phases and fences, watchdog, first-error latch,
       flush and drain sequencing
   * - ``jnp_dma``
     - DMA engine
     - 4-D strided unaligned transfers, 24 reads and 16 writes in flight, reorder buffer, realigners,
       error capture and drain
   * - ``jnp_spad``
     - scratchpad
     - 16 banks with (137,128) SECDED, per-bank arbitration, read-modify-write with forwarding,
       initialization after reset, scrubber
   * - ``jnp_seq``
     - loop sequencer
     - tile plan, fetch addresses, padding and stride, tile descriptors
   * - ``jnp_recoder``
     - recoder
     - signed slices, zero maps, residues and magnitude sums of each operand word
   * - ``jnp_monitor``
     - sparsity monitor
     - zero-slice counts per super-tile and the skip-mode and slice-order choice
   * - ``jnp_dist``
     - distribution network
     - transposer, row broadcast into the PE rings, patch buffer, queue-word multicast, credits
   * - ``jnp_pe_array``, ``jnp_pe``
     - PE array
     - queues, rings, zero-slice skipping, multipliers, combine trees, shift-accumulate, residue lanes,
       drain
   * - ``jnp_acc``
     - speculation and accumulators
     - drain collection, residue checker, bypass, accumulator SRAM with (39,32) SECDED, output beats
   * - ``jnp_vpu``
     - vector post-processor
     - bias, requantization, ReLU, activation table, pooling, elementwise add, packing, write-back

Units meet through the interfaces in ``rtl/common`` (one per boundary, with modports) and share the types
of ``jnp_pkg``. RAMs sit behind ``jnp_ram_sp`` and ``jnp_ram_1r1w``, which keep arrays of up to 4,096 bits
in flops and tile larger ones from ASAP7 macros. Handshakes hold their payload while VALID is high and
READY is low, and the checker modules in ``rtl/sva`` assert it.

Compute dataflow
----------------

A word of the scratchpad holds 128 bits, so it always recodes into 32 slices whatever the precision: 32
INT4, 16 INT8 or 8 INT16 elements of one, two or four slices. A PE performs one outer product a cycle: it
takes one nonzero slice of its streamed operand from its queue and multiplies it by the 32 slices of one row
of the broadcast operand from its ring. Products that belong to one output are combined with shifts of 4 bits
per row slice, the sum is shifted by the position of the streamed slice and added into the output's 32-bit
accumulator. Zero slices are never popped, which is the skip.

Two skip modes exist. In mode A the activations are streamed and skipped, and the weights are broadcast. A PE
holds one output pixel and ``32/k_w`` output channels, where ``k_w`` is the number of slices per weight. An
array tile is 64 pixels (an 8x8 block, or a row of 64 when the output is one row high) by ``32/k_w``
channels. In mode W the roles swap: the weights of one channel are streamed into each PE, and rows of
activations of ``32/k_a`` pixels are broadcast. Both modes use the same tensor layouts. The streamed operand
goes to the queues as it is read, and the broadcast operand passes the transposer, which turns E words of E
elements into E rows.

A reduction entry is one (input channel, kernel tap). Inside a tile the entries are ordered by input-channel
block (the channels of one streamed word), then tap, then channel within the block, so one queue word spans
exactly the rows of one block and tap, and a PE walks its queue and its ring together. The sequencer and the
transposer produce rows and words in this order, and padded input positions become zero words without a
fetch.

Depthwise convolution runs in mode A with diagonal lanes: lane c multiplies channel c's activation slice with
channel c's weight slices, so a step is skipped only when that slice position is zero in every channel.
Matrix multiply is a 1x1 convolution. Elementwise add bypasses the array and runs in the post-processor.

Rings and queues
~~~~~~~~~~~~~~~~

Each PE has a ring of 64 rows in two 1R1W banks (even and odd entries) and a queue of four words. The
distribution network sends up to two rows a cycle, the same rows to every PE, and only while every ring has
room, so the slowest PE sets the pace and a fast one runs at most 64 entries ahead. Queue words are filled at
up to eight a cycle across the array, against a credit count per PE. A PE moves through at most two ring
rows a cycle, which lets a PE with one slice per element pass zero entries faster than one a cycle. The rows
of the next tile are sent while the current tile computes, so a tile edge costs no bubble. PEs meet at
output-group boundaries: a PE that finishes its group swaps to its second accumulator bank and drains the
first one to the accumulator unit.

Slice order and speculation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In merged order a PE takes all slices of an entry before the next entry. In high-first order the reduction
is passed once per slice position, highest first, with queue words repacked to 32 slices of one position.
After the top pass the partial sum ``P`` of an output is known and the remaining passes can add at most
``R = 8 (16^m - 1)/15 * S``, where ``m`` is the number of remaining positions and ``S`` the sum of the
broadcast operand's magnitudes over the reduction. With bias ``b``, an output is irrelevant when ReLU is
fused and ``P + b + R <= 0``, or when max pooling is fused and in every window holding it some other output
of the channel satisfies ``P + b + R <= P' + b - R'``. The rule is applied only when the channel's multiplier
is positive, the activation is ReLU or none, the window lies inside the tile, and the worst-case accumulator
magnitude plus ``|b|`` is below 2^31, so neither the accumulator nor the bias add can wrap. Under these
conditions the stored top-pass partial produces the same output bits as the full sum, so dropping the rest
of the group is exact.

The sparsity monitor counts zero slices of both operands per super-tile (64 pixels by 64 channels) and
estimates the merged-order cycles of mode A and mode W from them. The counts and estimates of the last
super-tile are readable in the MONITOR registers. High-first passes and mode W are not built in this
release, so the monitor always chooses mode A in merged order, and the descriptor's forcing fields run as
that choice.

Residue check
~~~~~~~~~~~~~

Because 16 = 1 (mod 3), the residue of a number equals the sum of its digits mod 3. The recoder computes,
apart from the slices themselves, the residue of every element and of every slice. Each PE's residue lane
adds, for every slice it pops, the slice's residue times the mod-3 sum of the row's element residues. A
zero-marked slice whose residue is not zero is a fault by itself. Every accumulator add that overflows steps
a wrap count, because 2^32 = 1 (mod 3). When a tile is finished, the accumulator unit compares the mod-3 sum
of its outputs plus the wrap counts with the sum of the 64 lanes. A queue word or map bit corrupted after
the recoder therefore shows on one side only. A mismatch ends the job with RESIDUE and sets ``fault``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organization
     - Macros
   * - scratchpad
     - 512 KiB
     - 16 banks x 2,048 words x 137 bits, single port
     - 4 x ``fakeram7_2048x39`` a bank
   * - accumulators
     - 64 KiB
     - 8 banks x 2,048 words x 39 bits, single port
     - 1 x ``fakeram7_2048x39`` a bank
   * - PE ring
     - 64 x 2 x 32 rows x 226 bits
     - two 1R1W banks per PE
     - ``fakeregfile_*`` chosen by the wrapper
   * - DMA reorder buffer
     - 12 KiB
     - 24 slots x 16 beats x 256 bits
     - ``fakeregfile_*`` chosen by the wrapper

The scratchpad bank is the XOR of the word address's nibbles (``jnp_pkg::spad_bank``), so power-of-two
strides spread over all banks, and the row is the word address divided by 16. Each bank arbitrates per cycle
among seven client ports and the scrubber: the two fetch ports first, the DMA and VPU ports in rotation with
an aging counter, the scrubber last. A read returns exactly five cycles after it is accepted, in order on
every port. A partial-word write is a read-modify-write inside the bank, and the bank forwards or stalls
against its writes in flight so that back-to-back partial writes to one word both land. After reset every
word is written with a valid zero codeword, because random check bits would make the first partial write
fail. The scrubber corrects single-bit errors in place and poisons words with a double-bit error (check bits
inverted, a syndrome that no one- or two-bit error gives), so each is reported once.

Accumulator path
----------------

The accumulator unit collects drained groups at up to 16 values a cycle and pairs them with the
sequencer's tile descriptors in order. A merged-order tile is final when it drains, so it passes the residue
checker and goes straight to the post-processor whenever no earlier tile waits in the SRAM. Otherwise it is
written to the SRAM, which keeps tiles in order until the post-processor takes them. The SRAM serves eight
accesses a cycle, about four outputs, against sixteen on the bypass. Output beats carry one pixel and up to
sixteen consecutive channels, so the post-processor writes HWC words directly.

DMA
---

Reads take one ID per burst from a free list of 24, so the interconnect may return them in any order. Each
burst owns a reorder-buffer slot, and beats drain in issue order through a byte realigner into two
scratchpad write ports, two words a beat. Writes read the scratchpad ahead, realign, and issue up to 16
bursts with WSTRB marking unaligned ends. On flush the engine issues no new address, accepts every R beat
and B response, and sends the W beats of bursts already addressed with WSTRB zero.

Errors and recovery
-------------------

Every unit reports its errors on its own error port. The command processor keeps the first error of the job,
counts the others, broadcasts flush and waits until every unit reports idle and no AXI transaction is
outstanding, then reports the job failed and moves the ring head to the job's tail. The fault flags are set
by the register file straight from the units' reports, so a double-bit or residue detection sets ``fault``
whatever the job recorded first.

Budgets
-------

The dense target layer (56x56x64 to 64 channels, 3x3, stride 1, padding 1) is 115,605,504 MACs, or 225,792
cycles at 512 MACs a cycle, so 85% utilization allows 265,638 cycles. In mode A it is 196 tiles of 576
entries, 1,152 PE cycles each, so tile overheads must stay below about 200 cycles a tile. It needs 0.5
weight rows, about 0.35 activation words from the scratchpad, 2 queue words and 1.8 accumulator accesses a
cycle. With half the activation slices zero the PE work halves, and the spread between PEs over 576 entries
is absorbed by the 64-row rings.

DMA reads at 10 GB/s are 0.78 beats a cycle. Behind a 300-cycle latency that needs 234 beats in flight, and
24 bursts of 16 hold 384. The rate is ``24L/(300+L)`` beats a cycle for bursts of ``L`` beats, so the target
needs bursts of at least 10.1 beats on average. Rows shorter than 320 bytes are slower (256-byte rows give
about 8 GB/s).

The bypass and the 16-lane post-processor give 16 outputs a cycle, so full MAC rate needs at least 32 MACs
per output at INT8, 64 at INT8xINT4 and 128 at INT4xINT4. Tiles that pass through the SRAM are capped at
about 4 outputs a cycle. Depthwise 3x3 has 9 MACs per output and is bounded by queue fill, about a quarter
of the INT8 rate.

Pipelining
----------

No stage holds more than one 32-bit add. The combine tree and the accumulate are separate stages, the
requantization multiply is split into partial products reduced over several stages, RAM outputs are
registered before any logic, and the SECDED decode has its own stage. No divide operator is used on signals,
and average pooling over nine values uses a constant multiply.
