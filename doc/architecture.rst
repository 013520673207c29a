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
             +---------+ status, error +----+----+               | 2 load ports, 2 store ports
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

Each PE has a ring of 64 rows in two 1R1W banks (even and odd entries), a head word register and a queue of
four waiting words. The distribution network sends up to two rows a cycle, the same rows to every PE, and only
while every ring has room, so the slowest PE sets the pace and a fast one runs at most 62 rows ahead. Queue
words are filled at up to eight a cycle across the array, one to each column of PEs, against a credit count
per PE. A word returns its credit from a flop in the cycle after it enters the head register, so the four
credits cover only the waiting words.

The PEs form an 8 by 8 grid, PE ``p`` in column ``p mod 8`` and row ``p / 8``. Queue lane ``l`` carries only
words for the PEs of column ``l``, so ``q_pe mod 8`` equals the lane number on every valid lane. The array
registers the rows, ``row_valid`` and the queue lanes at its input before they fan out, and each lane reaches
only the eight PEs of its column, which compare the row of ``q_pe`` with their own.

``ring_ok`` is a flop of the AND of the 64 ``ring_room`` flags, and a PE forms its room from its ring count
alone, high while at least 8 of its 64 rows are free. Rows sent on a room pass the input stage and are written
two cycles after the room was seen, and the rows written in that cycle and the next were sent on earlier rooms
and are not in the count either. At two rows a cycle at most six rows are outside the count, so two rows stay
spare.

A PE moves through at most two ring rows a cycle, which lets a PE with one slice per element pass zero entries
faster than one a cycle. The rows of the next tile are sent while the current tile computes, so a tile edge
costs no bubble. PEs meet at output-group boundaries: a PE that finishes its group swaps to its second
accumulator bank and drains the first one to the accumulator unit.

Feed paths
~~~~~~~~~~

The sequencer has a walker per operand and a fetch port per role. The row port carries the broadcast operand
into the transposer and the word port carries the streamed operand towards the queues, so in mode W the
weights take the word port and the activations the row port. Each port serves tiles in issue order. A walker
is connected to a port only when its current tile is the next tile of that port, which a 2-bit issue count
in every tile record decides. The operand bit of a word tells the distribution network which mode it
belongs to.

A depthwise tile must fetch its whole patch (100 words for an 8x8 tile of a 3x3 kernel) within the 72
cycles of its queue fill, which one port cannot do, so a patch of two rows or more is fetched on both
ports. The activation walker then has a second cursor. The first one walks the even rows of every
stride plane onto the word port, and the second walks the odd rows onto the row port, which it shares with
the weight walker of the same tile. A weight word goes first, but an odd-row word that the item queue of the port
did not take at once keeps its place until it is taken, which breaks the tie in its favour for that word. The row
port ends the tile, and marks ``super_end``, with the last word of whichever walker finishes there second.
In the distribution network the activation words of a depthwise layer leave the row port for a second
write path of the patch buffer, which keeps its own plane, row and column counters and its own half. Both
paths count with the same walker (``jnp_dist_walker``). The odd-row one counts the even row above each odd
row, so its test for the last row of a plane looks one row further ahead. A half is full once both paths
have written their last word. The second path gives way when the word port writes the same bank in that
cycle, because the ready of the word port comes from flops alone.

An INT4 x INT4 mode A tile needs one weight word per ring row, and with half its activation slices zero
the PEs take two rows a cycle, twice what the row port fetches. Such a tile therefore splits every weight
group over both ports. A second weight walker fetches the upper 16 words of each group (output channels 16
to 31 of the tile) on the word port, while the first one fetches the lower 16 on the row port, so a group
of 32 rows takes 17 cycles on each port instead of 33 on one. The halves are marked by the ``position``
field, which is otherwise 0 in merged order. In the distribution network the upper words leave the word
port for a second write path of the transposer, which writes a buffer only after its lower half has
started, so the groups of both ports stay in order. A buffer is full once both halves are written. Each
path sums the magnitudes of its own 16 channels, and the lower path waits at the tile's last word until the
upper sums are complete.

On the word port the upper words of a tile follow all of its activation words, and a mode W tile or the
next tile's activation words wait until they have been sent. A weight word that waits for ring room can
then never hold back a patch word of its own tile, and the words of one super-tile on that port stay ahead
of the next one's, as the monitor's counts need. A mode A super-tile of INT4 weights has at most two tiles.
Only the first one is split, so the word port fetches the held patch of the next super-tile while the
second tile runs from the row port alone, except in the last super-tile of a layer, where both tiles are
split. With a held patch the upper words of the first tile end the super-tile on the word port, because the
second tile sends no activation words.

All activation words of a split tile must find room in the patch buffer before any upper word is sent,
because a PE queue takes only four words of a block and the rest wait for weights that need the upper
lanes. A patch that is not held takes one half a block, so a layer splits its weight groups only when its
patch is held or it has at most two input-channel blocks. A 3x3 stride 2 layer of 96 input channels
(three blocks of 306 words) hung before this rule, with its third block waiting for the first half
(``top_modes_int4_blocks``), and now runs from the row port alone.

In mode W a tile is ``E_a`` pixels (32 at INT4, 16 at INT8, 8 at INT16 activations) by the 64 channels of
its super-tile, and PE ``p`` holds channel ``c0+p``. We cut the 64-pixel block of the super-tile into
``64/E_a`` tiles in pixel order, so a tile is a run of whole rows of the block when ``E_a`` is at least the
block width, and part of one row otherwise. The descriptor keeps the block's ``width_log2`` and names the
tile's own first pixel, so output ``j`` of every PE is the pixel at ``(y0 + j >> width_log2, x0 + j mod
width)``.

.. list-table::
   :header-rows: 1

   * - ``tile_t`` field
     - Mode A
     - Mode W
   * - ``y0``, ``x0``
     - first pixel of the 64-pixel block
     - first pixel of the tile
   * - ``pixels``
     - 64
     - ``E_a``
   * - ``c0``
     - first channel of the group
     - first channel of the super-tile
   * - ``channels``
     - ``E_w``
     - 64
   * - ``pe_active``
     - pixel ``p`` lies inside the output
     - channel ``c0+p`` is below OUT_C

Every tile of a block is issued, even one that lies wholly outside the output, whose rows are then zero.

* Streamed weights. For every weight block (the ``E_w`` channels of one weight word) and tap, each PE gets
  the word of its own channel. The 64 words come one a cycle from the word port and go straight to their
  queue, past the patch buffer. Channels at or above OUT_C get zero words without a fetch.
* Broadcast activations. For every weight block, tap and activation word of the block, the row port sends
  one word per pixel of the tile, and the transposer turns them into rows of one channel across the pixels.
  A weight block wider than an activation word takes ``E_w/E_a`` words per tap, and a narrower one takes
  the rows of its channels out of one word, as mode A does with shared weight words.
* Zero words. Padded input positions, pixels outside the output and activation words past IN_C become zero
  words without a fetch.

A super-tile can switch mode at its first tile without draining the array. The rows of the new mode follow
the old ones into the rings, and a mode W queue word waits only until every word of the earlier mode A tiles
has left the patch buffer, which keeps each queue in tile order. The magnitude sums follow the broadcast
operand, one per channel of the super-tile in mode A and one per pixel of the block in mode W.

The sequencer waits for the monitor's choice at the first tile of every super-tile. Depthwise layers run in
mode A and merged order whatever is offered. In ``make test T=feed_perf`` a choice that waits for the report
of the previous super-tile costs 0.1% on the dense 3x3 layer (43,611 against 43,582 cycles).

In high-first order the sequencer walks a tile once per slice position of its streamed operand, highest
first. The broadcast operand is fetched again for every pass, and so is the streamed operand unless it is
held: mode W weights that fit the weight buffer (below), and in mode A the activations of a layer that
holds its patch (below). There the top pass of every tile fills one half of the patch buffer with the
patches of all blocks, and for every later unit of its walk (one pass and one block) the activation walker
sends a marker, a single word without a fetch that carries the position and ``TAG_TILE_END``. The patch
buffer queues up to 32 markers, issues the block of each again from the half, and releases the half after
the marker that ends the tile. A tile sends at most 24 markers (three lower passes of eight blocks), so the
next tile's top pass is fetched while the lower passes of the current one are issued. The patch buffer and
the direct path repack each streamed word for the pass at position ``p``: slice ``i`` holds digit ``p`` of
element ``i``, and the slices past the last element are marked zero, so the word spans the same rows as in
merged order. The last row of every pass carries ``pass_last``, and the last row of the last pass also
``group_last``. Magnitude sums are taken on the first pass only, and the monitor counts only the top pass,
so a held top pass gives the counts of a fetched one. An INT4 streamed operand has one position, so its
super-tile runs merged.

A wait for the decision stops the activation walker after the top pass, before any marker, and a dropped
waiting tile sends only the marker of the last block of pass 0. The late cut needs both walkers on the
tile, and the activation walker passes the markers of a held tile in a few cycles, so a decision that
does not find its tile waiting practically never cuts a held tile.

Because the broadcast words are fetched once per pass, the row port carries ``k`` times the merged traffic
for a streamed operand of ``k`` slices. A tile whose weights already take more than ``1/k`` of the port's
cycles in merged order, for example INT16 activations against INT8 weights, is bound by the port in
high-first order. On the word port a layer that holds its patch fetches it once per tile in high-first
order against once per super-tile of ``T = 64/E_w`` tiles in merged order, and any other layer fetches it
once per pass against once per tile. For INT16 activations against INT8 weights ``T`` is 4, which equals
``k``, so neither port fetches more than ``k`` times its merged words, and each pass does no more slices of
work than the merged tile.

Word counts alone do not bound the cycles. The activation walker leaves the word port idle for two cycles
at every stride plane of a block (``ACT_PLANE`` and ``ACT_LIMITS``), which a pass repeats as a merged tile
does, and for five more at a tile edge, which comes once a tile in either order. The word port also loses
its bank whenever the row port, which has fixed priority, reads the same bank, and for the write-back slot
of every write and scrub read, which keeps a bank for two cycles. A group of 16 weight words is fetched when
the slowest PE frees its ring rows, so the place in the word port's walk where the group falls follows the
data. Merged tiles, at 4 to 32 PE cycles a block, spread that place, while high-first passes, at 4 to 8,
hold it still. Where the activation words of a pixel are a power of two, the two ports then meet on a bank
more often, and a pass can lose more reads than a quarter of a merged tile. The merged run takes at least
its words and plane gaps, and the high-first run at most four times those plus the reads it loses, so the
specification allows one cycle for every broadcast word that high-first order streams and two for every
access of the other clients. In a layer that holds its patch the walker also spends three cycles on each
marker of a lower pass, fewer than the weight words of that pass and block, so the same allowance covers
the markers. The matrix multiply of 8x8 pixels from 2,048 to 64 channels with 4/5 of its
activations zero in ``top_modes_high_first_port`` takes 4.022 times merged order (279,306 against 69,446
cycles, of 346,016 allowed).

The walkers of a tile that waits for its decision stop at the end of its top pass, while the PEs still work
through the top-pass words in the feed path. The array then idles from the last of those words until the
first lower-pass word arrives, for the drain of the top round (64 beats for INT16 x INT8) and 40 cycles of
pipeline, 104 cycles in all, and at most 136 when the restart fetch meets the longest bank wait of the
scratchpad. The top round drains only after the last round of the tile before it, so a post-processor that
holds off those beats lengthens the wait by as many cycles, and the specification counts them apart. Only a
tile predicted to drop waits, so the waits cost most on layers of short tiles whose decisions alternate
between dropping and keeping whole tiles.

The drain takes two rounds where merged order takes one, and each leaves the PE array at a beat a cycle,
because the top round only feeds the decision and the residue check and the lower round is routed like a
merged tile. A mode A layer bound by the drain therefore takes about twice its merged cycles, and a mode W
layer less, because the SRAM transposes only the lower round. The drain-bound 1x1 layer of 16 input channels
in ``top_modes_high_first_bound`` takes 1.63 times merged order, and the 32x32-pixel matrix multiply of two
input channels in ``top_modes_high_first_drain`` 2.13 times. In mode W a layer that holds its weights
fetches them once per super-tile in merged order but once per tile in high-first order, which is ``2c``
cycles a super-tile at one word a cycle. For INT16 activations the row port keeps merged order at ``c/2`` or
more, so the ratio stays within 4 there too.

``make test T=feed_high_first_perf`` measures the ratio of high-first to merged cycles for INT16 activations
and INT8 weights (4 passes in mode A, 2 in mode W). The 3x3 convolution of 8x8x32 to 32 channels gives:

.. list-table::
   :header-rows: 1

   * - Zero activations
     - Mode A merged
     - Mode A high-first
     - Mode A ratio
     - Mode W ratio
   * - none (dense)
     - 2,450
     - 5,072
     - 2.07
     - 1.94
   * - 50%
     - 1,383
     - 5,072
     - 3.67
     - 2.29
   * - 80%
     - 1,336
     - 5,052
     - 3.78
     - 2.65
   * - 100%
     - 1,327
     - 5,070
     - 3.82
     - 2.65

The 1x1 layers of 8x8 pixels and 64 output channels give the ratios below. All but the one of 256 input
channels hold their patch, and that one is bound by the word port in both orders.

.. list-table::
   :header-rows: 1

   * - Layer
     - Mode A, dense
     - Mode A, 100% zero activations
     - Mode W, dense
     - Mode W, 100% zero activations
   * - Matrix multiply, K 64
     - 2.00
     - 3.04
     - 1.97
     - 2.52
   * - 1x1 convolution, 64 input channels
     - 2.01
     - 3.05
     - 1.98
     - 2.57
   * - 1x1 convolution, 16 input channels
     - 2.13
     - 2.52
     - 2.28
     - 2.41
   * - 1x1 convolution, 256 input channels
     - 3.97
     - 3.97
     - 1.95
     - 2.66

The test checks each layer against the specification's bound, with ``V`` taken as the reads of the row
port in the high-first run and ``A`` as the reads that its scratchpad model holds back at random for other
clients. The small 1x1 layers of 16 input channels in mode W vary most with those held-back reads: over
simulator seeds 1 to 7 their high-first runs took 707 to 1,444 cycles against 291 to 357 merged, up to
4.25 times, within the bound on every seed, and under Verilator 4.28 times.

We have not brought high-first order closer to merged order, which would need the broadcast words of a
tile kept across its passes instead of fetched again. The monitor's MONITOR_MARGIN rule compares slice
counts only and does not model the port limit, so it can choose high-first order for a tile that runs up
to ``k`` times slower.

Every stream marks the last word of each super-tile with ``super_end``, which lets the monitor close its
counts in any mode and order without counting tiles.

When the patches of all blocks of a tile fit one half of the patch buffer, the first tile of a mode A
super-tile in merged order fetches them once, one block after the other, and the other tiles of the super-tile
send no activation words. The read side issues the held half once per tile and releases it after the last. It
starts on the first tile while the half still fills, one block behind the write side, so the first tile does
not wait for the patches of all blocks. With 8x8 tiles this covers 1x1 convolution and matrix multiply up to
128 input channels at INT8, and the 3x3 layer of the budget. The held patch closes its super-tile on the
activation port at the end of the first tile, and the monitor counts its words once. Without it the 1x1
layer below reached 46.2%. The figures below were printed by ``make test T=feed_perf`` as MAC utilization
(24x24 layers, 64 to 64 channels, INT8, dense). The bench writes a mode or order that it forces into the
descriptor, so the monitor paces the choices as it does at the top, and a layer with both fields automatic
waits for the report of every super-tile.

.. list-table::
   :header-rows: 1

   * - Layer
     - MAC utilization
   * - 1x1 convolution, automatic choice
     - 88.3%
   * - 3x3 convolution, automatic choice (two of nine super-tiles move to mode W, see below)
     - 95.2%
   * - 3x3 convolution, high-first order
     - 90.1%
   * - 3x3 convolution, mode W
     - 100.9%

The mode W row can pass 100% because these weights have zero digits, which mode W skips.

With SKIP_MODE 0 the sequencer waits at every super-tile edge for the monitor's choice, which follows the
report of the previous super-tile. That report needs the weights of its last tile, so the held patch of
the next super-tile (256 words at one word a cycle for the 1x1 layer) is fetched only after those weights
have passed the monitor. Broadcast words therefore wait in a 32-word buffer ahead of the transposer, so
they pass the monitor while the ring still holds the tile before them. Without the buffer the 1x1 layer
reached 83.0% when each choice waited for the report. In ``jnp_top`` the 1x1 layer of ``make test
T=top_perf_feed`` reaches 90.0% and the matrix multiply 90.4%.

The automatic order rule gives high-first order only to mode A super-tiles. A layer whose slice order is
automatic allows speculation, so in mode W its high-first passes would fetch the weights again for every
pass, at least ``2c`` cycles a super-tile, which the choice of mode W does not see.

Mode W would be bound by fetch if every tile fetched its weights. For every weight block and tap, a mode W
tile reads one weight word for each of its 64 PEs and one activation word for each of its ``E_a`` pixels.
At INT8 that is 64 weight words and up to 16 activation words (padded positions need no fetch), against 32
PE cycles when the weights are dense and 16 when half their slices are zero. The two fetch ports deliver at
most two words a cycle, so the 80 words of a group would take at least 40 cycles, about 80% of the MAC rate
when dense and about 125% of the dense mode A cycle count at any weight sparsity. The four tiles of a
super-tile use the same weights, 2,304 words for the 3x3 layer with 64 input channels, which is more than
the whole patch buffer (1,024 words).

We therefore hold the weights of a mode W super-tile in a weight buffer in the distribution network
(``jnp_dist_weights``). It has eight banks of 512 rows, one per lane of a queue fill group, and word ``k``
of a group is placed in bank ``k mod 8``. The first tile of a super-tile in merged order fetches the weight
words once, and the buffer replays them for every tile of the super-tile, one row of eight PEs a cycle. The
last tile releases the rows as it reads them, so the weights of the next super-tile are fetched while the
current one is replayed. The buffer issues only while no mode A word is on its way, and the patch waits for
the buffer to drain, so every queue keeps tile order. It costs 160 register file macros (about 44,000 um2).

A layer holds its weights when a super-tile's weight words fit the buffer (``64 * W * K <= 4096``), which
covers 3x3 layers up to 112 input channels at INT8. In such a layer a high-first tile sends its weights on
the top pass only, and the buffer replays them for each lower pass, repacked to the digits of that pass. A
flag per set of held weights tells the buffer whether to replay the set for the tiles of a super-tile or
for the passes of one tile. A replay cannot leave out the lower-pass words of a dropped tile, so where
speculation is allowed the sequencer never cuts or holds such a tile, and its dropped groups are zeroed at
the drain as in a tile decided too late to be cut. Streaming the weights on every pass instead took 4.9
times the merged cycles in ``top_modes_high_first_spec_w``, above four times merged order. The figures below were printed by ``make test T=feed_mode_w_perf``.

.. list-table::
   :header-rows: 1

   * - 3x3 convolution, INT8
     - Cycles
     - Result
     - Target
   * - 24x24x64 to 64, mode A, dense
     - 41,615
     - 99.7% of the MAC rate
     - none
   * - same layer, mode W, dense weights
     - 42,787
     - 96.9% of the MAC rate
     - at least 85%
   * - same layer, mode W, half the weight slices zero
     - 33,517
     - 80.5% of mode A dense
     - below 100%
   * - same layer, automatic choice, half the weight slices zero
     - 39,646
     - 95.3% of mode A dense
     - below 100%
   * - 8x16x128 to 64 (weights not held), half the weight slices zero, mode A
     - 18,578
     - reported only
     - none
   * - same layer, mode W
     - 38,548
     - reported only
     - none
   * - same layer, automatic choice
     - 18,578
     - every tile in mode A
     - mode A cycles plus THRESHOLD per super-tile

The first tile of a layer fetches its weights at one word a cycle, about 1,150 cycles above the compute
time of the 24x24 layer, which is why dense mode W stays below mode A. ``make test T=top_perf_conv_mode_w``
runs the 56x56x64 to 64 layer of the budget in forced mode W at 99.3% of the MAC rate.

The monitor's estimates count slices only, so its automatic choice compares mode W at no less than the
cycles its fetches take (the specification's rule under Sparsity monitor). A layer that does not hold its
weights fetches them for every tile, at twice the dense cycle count, so it never moves to mode W. In a layer
that holds them, the row port carries ``max(E_a, E_w)/32`` activation words per dense cycle. A super-tile
that changes from mode A fetches its weights, ``E_a/32`` of the dense count, while the last mode A tile
runs, and its first tile waits for the rest, because no earlier mode W super-tile fetched them ahead. The
overlap is taken as the dense cycles of one mode A tile, which is a guess. The estimates also leave out the
spread between PEs, and mode W meets more of it than the estimate shows (half-zero weights give 80.5% of
the mode A cycles, not 50%). On the dense layer of ``feed_perf``, whose random weights have zero digits,
the automatic choice moves two of its nine super-tiles to mode W and takes 43,582 cycles against 41,615 in
mode A.

The feed unit bench checks every mode, order and precision pairing against direct convolution, with the
mode and order drawn per super-tile and flushes in mid-layer (``make test T="feed feed_mode_w
feed_high_first"``).

Slice order and speculation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In merged order a PE takes all slices of an entry before the next entry. In high-first order the reduction
is passed once per slice position, highest first, with queue words repacked to 32 slices of one position.
After the top pass the partial sum ``P`` of an output is known and the remaining passes can add at most
``R = 8 (16^m - 1)/15 * S``, where ``m`` is the number of remaining positions and ``S`` the sum of the
broadcast operand's magnitudes over the reduction. With bias ``b``, an output is irrelevant when ReLU is
fused and ``P + b + R <= 0``, or when max pooling is fused and in every window holding it some other output
of the channel satisfies ``P + b + R <= P' + b - R'``. The rule is applied only when the channel's multiplier
is positive, the activation is ReLU or none, the window lies inside the output's PE group, and the worst-case accumulator
magnitude plus ``|b|`` is below 2^31, so neither the accumulator nor the bias add can wrap. Under these
conditions any partial sum between ``P - R`` and ``P + R`` produces the same output bits as the full sum,
so stopping the group at its decision is exact. The exact rule, ties included, is in the specification, and the reference model
counts GROUPS_DROPPED with it (``jnp_spec_groups_dropped``).

The magnitude sums start in the recoder, which adds the magnitudes of every element of a word. The
distribution network sums the broadcast words of a tile per output on the first pass, saturating at
2^32-1, and sends one set of sums a tile, one sum a cycle, as soon as the last broadcast word of that pass
has been taken. A high-first tile therefore delivers its sums at the end of its top pass. A sum is held
while the accumulator unit is not ready. The network keeps one set, and the word that ends the first pass
of the next tile waits while a set is still leaving. In the accumulator unit
``jnp_acc_spec`` keeps the sums of up to four tiles in a queue. The unit takes no drained beat of a tile
before all of the tile's sums have arrived, in every layer, because the queue is popped once per tile.

Biases are fetched in windows of 64 channels (``jnp_bias_if``) into a table of two banks
(``jnp_acc_bias``). Every tile the unit accepts takes one of four tile slots in issue order. A tile may
drop when its layer allows speculation, it runs high-first with an INT8 or INT16 streamed operand, and its
first channel lies below OUT_C. Such a tile claims a bank for its window ``c0 >> 6``. A bank that holds or
awaits the window is shared. Otherwise a bank that no waiting tile uses is retagged and requested, one request at a time. A
bank is released when the last tile that claimed it leaves the unit, so no entry is replaced under an
undecided tile, and a third window waits for that release. The beats of a claiming tile are held until its
window is complete, as they are for the sums, so the decision never depends on when the response came.
Other tiles claim nothing and wait only for their sums. A channel the post-processor does not return (at
or past OUT_C) never qualifies.

Each top-pass beat then passes a seven-stage pipeline over the 32 outputs a group can hold:

* the beat is registered with the sums of its group;
* the bias of each lane is read from the claimed bank (mode A lanes read an eight-aligned run of channels,
  mode W lanes share the PE's channel), and the lane's pixel is placed against the pooling windows;
* ``R`` is formed by shifts and adds (``8 S``, or ``2048 S + 8 * 17 S`` for an INT16 streamed operand,
  with ``17 S`` taken in the stage before), next to ``M + |b|`` and ``P + b``. The scaled ``M`` and the
  complement of a negative bias are also taken in the stage before, so a negative bias adds ``|b| - 1``
  against a limit one lower, and no stage holds more than one add. Only bits 7 to 30 of ``M + |b|`` are
  added, and the bound is below 2^31 when neither the carry of that add nor ``M`` reaches bit 31;
* each lane is qualified, and ``P + b + R``, ``P - R`` and ``P + R`` are formed in 34 bits, which holds
  them for every qualified output. Each is a 32-bit add whose carry is registered and added to the top
  two bits in the next stage;
* the ReLU rule is applied, and every pair of lanes that can share a window in some group shape is
  compared (646 compares). Each lane keeps the verdict of the lane at every row and column offset from -2
  to 2 for the group width of the beat;
* each lane is checked against the windows that hold it, and the beat's result is the AND over its valid
  lanes;
* the result is combined per PE, and the drop vector, its population count and ``tile_dropped`` leave
  with the last beat of the round.

For max pooling a lane has up to nine candidate windows, one for each offset ``(a, b)`` below the pool
size between the window's top left pixel and the lane's pixel. A candidate exists when its top row is a
multiple of the stride and at most ``(OH - 1) * S``, and likewise for its column. It lies inside the group
when all its pixels lie in the group's rectangle, which in mode W is ``E_a >> w`` rows of ``2^w`` columns
and in mode A is a single pixel. In a mode W group the pixel ``du`` rows and ``dv`` columns away from lane
``i`` is lane ``i + du * 2^w + dv``, so the compare stage selects the pair compares by ``w`` and the window
test reads the verdicts by offset alone. The inside tests are formed for every group width and the beat's
own is kept, to keep the shift by ``w`` off that stage. An output that does not qualify is never
irrelevant, even when it lies in no window.

A mode W group of 32 pixels (INT4 activations) drains in two beats, and the drain arbiter may grant other
PEs between them. The first beat's partials are therefore written to a 64 by 512-bit register file
(``jnp_ram_1r1w``, eight 64x64 macros) at the PE's index and read back with the second beat, which then
carries all 32 lanes. The first beat carries none.

``drop_valid`` pulses once for every high-first tile, in issue order, in every layer, with ``drop`` 0 where
the layer does not allow speculation. ``tile_dropped`` is set with it when every group that holds an
output is dropped and at least one is. The count goes to GROUPS_DROPPED and the vector to the PE array.
The PE array holds the lower drain round of a high-first tile until the decision, because the end of the
tile frees the magnitude sums and the bias window that the decision reads. It stops the lower passes of
dropped groups and frees their queue words and ring rows. A dropped group drains the sum it has reached,
the top-pass partial plus the lower-pass words added before the decision came (``pe_spec_*``).

The decisions are checked against a computation in 64-bit integers in the testbench by ``make test
T="acc_spec_fixed acc_spec_random acc_spec_ahead acc_spec_pool_a acc_spec_pool_w acc_spec_bias
acc_spec_no_spec"``. The pooling tests cover both modes, every tile width from 1 to 16 columns, window
sizes 2 and 3 at strides 1 and 2, tied window maxima, windows that cross the group's edge and split
groups whose two beats lie a whole round apart. The bias test
pushes tiles four ahead of their drain with windows that change between tiles and responses up to 300
cycles late, and a layer without speculation must request nothing and hold no beat once its sums are in.
Synthesized alone (``make synth TOP=jnp_acc_spec``), the decision logic and its bias table have a worst
slack of +337 ps at 2,500 ps (+255 ps with the layout estimate) with 26,632 flops, 20,679 um2 and the eight
register-file macros of the first halves. The worst paths start at the unit's inputs. Before the bound adds
were split into 32-bit parts the unit alone gave +186 ps, on the ``M + |b|`` adds. In ``make synth
TOP=jnp_acc`` the unit's worst path went from the group width to the inside tests (-11.1 ps) before those
tests were formed per width, and it is no longer among the ten worst paths of the accumulator unit
(+6.4 ps, in the combine). In the whole ``jnp_top`` the lane rule missed by 214.6 ps from the group width
before the width moved to the compare stage, and the block has not been synthesized again.

When every group of a tile that holds an output is dropped, the decision carries ``tile_dropped`` and the
sequencer ends the tile early. We match decisions to tiles by counting. The sequencer numbers its
high-first tiles as it issues them, and the n-th decision belongs to the n-th tile. Reset and flush clear
both counts. The cut works in units of one pass and one block (an input-channel block in mode A, a weight
word in mode W), because a unit holds whole queue words on the streamed side and whole transposer groups on
the broadcast side.

* A tile is cut only while both walkers are still on it. A decision that comes later changes nothing.
* In the cycle after the decision, the unit of the walker that is further on becomes the target.
* Each walker finishes the target unit and skips to the last block of pass 0, which it walks as usual, so
  that block carries ``pass_end``, ``TAG_TILE_END``, ``super_end`` and ``group_last``.

Both streams skip the same units, so every queue word still spans the ring rows it is paired with. Dropped
PEs free what they receive. A PE whose group holds no output is not dropped, and it computes on the
shortened stream a value that is never written. ``make test T=feed_drop`` drops 60% of the
high-first tiles at random times and checks the closing flags, the row count of every word and every tile
that follows.

The unit is coarse in mode A, because the patch buffer turns one patch into the queue words of every tap.
The walkers run ahead of the PEs by the rings and buffers, and the decision follows the drain of the top
round, so only tiles whose passes hold several blocks are shortened.

The walkers also wait for the decision on some tiles. A high-first tile of a layer that allows speculation
is predicted at issue, and the prediction travels in the tile record. It is predicted to drop when the
latest decision of the layer dropped its tile. A mode A tile follows the latest decision of its channel
slot (``c0`` modulo 64) instead once the slot has one, because the biases of its channels decide most
drops, while the latest decision of the layer is about two tiles old at issue. In a layer whose drops
repeat with the four tiles of a super-tile that older decision belongs to the other half and is wrong for
every tile. The sequencer keeps the slot of every undecided tile in a table of 64 entries addressed by the
issue count, and the decision count reads it back.

A predicted tile waits only when its lower passes without the last block of the final pass take at least
128 dense cycles (``HOLD_MIN_CYCLES`` of ``jnp_seq``), by the rule of the interface specification (section
Speculation), because a wait idles the array for the drain of the top round and the decision pipeline,
about 110 cycles, and a dropped tile still sends that last block. Before the first decision of a layer a
tile is predicted to drop only when those cycles come to 512 (``HOLD_EAGER_CYCLES``), because a wrong wait
costs as much as a short tile saves. The sequencer forms the products of that rule, one for each mode, from
the plan fields, which settle in the plan's first state, three cycles later. Both
walkers stop after the last unit of a waiting tile's top pass. When the decision arrives, a dropped tile
skips straight to the last block of pass 0, and any other tile walks its lower passes. Because both
walkers read the same record, they wait on the same tiles and resume at the same unit, and the late cut
above is never applied to a waiting tile.

A walker leaves the wait when the count of decisions has passed exactly its own tile. An earlier tile that
did not wait may still be undecided when the first walker gets there, and the two walkers reach the wait at
different times. A walker that left the wait as soon as the count differed from its tile would take that
earlier decision for its own, and the two walkers could then act on different decisions, so that their
streams no longer pair up. Once the earlier tiles are decided, the next decision is the waiting tile's
own, because no later tile can finish its top pass while either walker waits.

Nothing the decision needs waits for the held passes:

* the top pass has left the walkers whole, and no buffer between the walkers and the PEs keeps a word back
  until a later word arrives;
* the distribution network sends the magnitude sums when the last broadcast word of the top pass is taken;
* the bias window is requested when the accumulator unit accepts the tile descriptor, which is issued
  ahead of the walkers, and earlier tiles have left the unit by the time the tile's top round drains.

A flush returns both walkers to idle. ``make test T=feed_drop_wait`` runs the wait in
the feed bench with every decision 100 to 300 cycles after the top passes. Where every tile drops, no
dropped group may receive a word of its middle passes (INT16 streamed operands, in both modes). Where 60%
drop, every other tile must get every word. A layer without speculation must not wait, and a flush is
issued while both walkers wait. ``make test T=top_spec_hold`` runs a 1x1 INT16 x INT16 layer in mode A
whose tiles drop and stay in turn, so that waiting tiles follow undecided ones (see the verification notes).

The fetch ports are idle while the walkers wait, so a waiting tile costs the latency of the top round's
drain and of the decision pipeline, and the wait pays off only when the skipped blocks take longer. The
decision arrives about 107 cycles after the walkers finish the top pass: 25 to 33 cycles until the PEs end
it, 63 to 71 for the drain of its 64 beats and 11 for the decision pipeline. In the 8x16x128 layers of
``make test T=top_spec_cycles`` (eight blocks a pass, 1,008 dense cycles a dropped tile leaves out) every
predicted tile waits. The layer takes 14,327 cycles against 19,855 without speculation (27.8% fewer) with 6
tiles dropped and 16,465 against 19,845 (17.0% fewer) with 4. In the second of these its second super-tile
keeps every tile while the channel slots still predict the drops of the first, so four tiles wait in vain
where the latest decision of the layer made two, which costs 227 cycles.

In the 16x16x32 layer of ``make test T=top_spec_cycles_two_blocks`` (two blocks a pass) a dropped tile
leaves out one block, which the walkers take 153 cycles to send, so a correct wait saves about 46 cycles
and a wrong one costs about 107. The layer takes 9,967 to 9,973 cycles against 10,096 to 10,110 without
speculation on its four data sets (129 to 137 fewer), and 131 to 134 fewer on five more data sets of the
upper-zero kind. A tile order that runs the next tile's top pass while a tile waits for its decision would keep the array busy,
and has not been built.

In high-first order a queue word holds the slices of one position for up to 32 entries, one slice per ring
row, and the PE shifts every product by the word's position instead of by the slice index. The PE keeps the
``pass_last`` flag of every ring row in flops beside the ring, because a pass can end on a row whose slices
are all zero, and such a row is freed without being read. When the head word ends the top pass, the PE
copies its accumulator bank, with the residue lane, the wrap count and the fault flag, into its other bank,
which closes and drains. The lower passes go on adding into the first bank, which closes at the group end.
The copy is the write of the last top-pass word into both banks, or of a zero term when that word has
already been added, so it costs write enables and no data path. It needs the other bank free, so a PE whose
other bank still holds an undrained group stops at the end of its top pass until that bank has drained.
Banks drain in the order they closed. The drain arbiter still takes one drain from every PE per round, so a
high-first tile reaches the accumulator unit as two rounds, the top-pass partial sums (``top_pass`` set) and
then the whole sums, each ending with ``tile_last``. PEs keep skipping at their own pace and meet only at
these drains.

The sparsity monitor counts zero slices of both operands per super-tile (64 pixels by 64 channels) and
estimates the merged-order cycles of mode A and mode W from them. Each port counts both operands by the
operand bit of its words, because the row port also carries the odd patch rows of a split depthwise tile,
and the counts of the two ports are added. Each port's counts close at the word marked ``super_end``, so
they hold in both modes. In high-first order only the first pass is counted. The estimates of a super-tile
take about 52 cycles and each port queues four finished super-tiles, so the sequencer starts a super-tile
at most every 64 cycles. Only a split depthwise layer of one tile a super-tile, such as a 1x1 kernel over
8 INT16 channels, streams faster than that. The dense cycle count is
formed from the layer fields and the super-tile's channels, with B x K multiplied once per layer and T
applied per super-tile, a bit a cycle. The counts and estimates of the last
super-tile are readable in the MONITOR registers. For the next super-tile it moves to the other mode when
that saves at least MONITOR_THRESHOLD cycles, and it takes high-first order when speculation is enabled and
high-first costs at most MONITOR_MARGIN/64 more than merged order. The decision is a short serial datapath
(two compares, an 8-step multiply by MARGIN and a compare) that runs once per super-tile. Mode W is
compared at no less than the cycles of its weight and activation fetches, as described under mode W above,
which takes three more steps.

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
   * - descriptor buffer
     - 1 KiB
     - 4 slots x 8 beats x 256 bits
     - ``fakeregfile_*`` chosen by the wrapper

The scratchpad bank is the XOR of the word address's nibbles (``jnp_pkg::spad_bank``), so power-of-two
strides spread over all banks, and the row is the word address divided by 16. Each bank arbitrates per cycle
among ten client ports and the scrubber: the two fetch ports first, the four DMA ports and four VPU ports in
rotation, the scrubber last. Every waiting request ages. Once a client request of a bank has waited 8
cycles, only the aged client requests compete, all ten ports in one rotation. The aged request at the
head of that rotation is granted next. If it needs a RAM read while the write-back slot is taken, the
bank grants nothing until the slot frees, at most three cycles later, and the rotation stays on it.
Skipping it would let aged full writes keep the slot taken and overtake it again. Every client then
stays within the specification's wait limit of 32 cycles (21 cycles at most with all ten ports on one
bank in ``make test T=spad_traffic``). A scrub read ages to urgent after 15 cycles, goes ahead of every client
and, if the write-back slot holds it off, blocks new grants in its bank until it is taken, at most three
cycles later. A read returns exactly five cycles after it is accepted, in order on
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

The intake stores with every tile the number of its channels below OUT_C, so the lane validity of a beat
needs no layer field and the decision to take a beat stays short. The region record of a tile that goes
through the SRAM enters its queue one cycle after the tile's first beat, and the pending record counts as
taken. Synthesized alone by ``make synth TOP=jnp_acc`` with the port budgets of the constraints, the unit
misses by 250.8 ps before buffering on the intake's pixel-word multiply, which already missed by 205.8 to
259.5 ps before the lane masks were added and moves by about 100 ps with the seed of synthesis. Its layout
closes that path (verification notes, section Layout and gate level).

A mode W tile drains by channel (PE ``p`` holds channel ``c0+p``, lane ``j`` pixel ``j``) but must leave by
pixel, so it always goes through the SRAM, which serves as the transpose buffer. We use the SRAM rather than a
separate buffer because a tile of 64 channels by 32 pixels is 64 Kibit, one SRAM region, and the SRAM already
has the ordering, SECDED and readout we need. The value of channel ``p`` and pixel ``i`` is placed in bank
``(i + p) mod 8`` at row ``{region, p, i[4:3]}``:

* A drained half beat (one channel, eight consecutive pixels) writes one row in all eight banks, rotated by
  ``p mod 8``.
* A read half beat (one pixel, eight consecutive channels) reads a different row in each bank, and the
  return is rotated back by ``i mod 8``.

Both directions touch eight banks a cycle, so mode W tiles run at the SRAM rate of about four outputs a
cycle. Mode A tiles keep rotation 0 and one row for all banks. A mode W tile is read pixel by pixel, with up
to four beats of sixteen channels each, and pixels outside the output are skipped. Tiles behind a mode W tile
go through the SRAM as well, which keeps the output order. The residue check works on the drained beats and
is the same in both modes.

A high-first tile drains twice. Its top round goes only to the speculation unit and the residue check,
at a beat a cycle, and is neither written nor sent on. Its lower round holds the whole sums and is routed
like any tile, so in mode A it passes the SRAM at a beat a cycle unless an earlier tile is still there, and
in mode W it is transposed in the SRAM. The residue check compares each round on its own, because the PE
copies its residue lane and wrap count with the top-pass sums and keeps them running through the lower
passes.

When several banks find an uncorrectable word in one read, the lowest bank's address is reported and the
other banks are counted in ``err.extra``.

Post-processor
--------------

The post-processor has sixteen lanes, one per channel of a beat. A lane adds the bias, multiplies by the
channel's multiplier, rounds the shift, applies ReLU and the activation table and saturates to OUT_PREC. Both
multiplies start from products of two bytes (16 for the requantization, 8 for the table slope), which fit in
16 bits each. The next stage adds the two cross terms of each pair of 16-bit halves, the one after forms the
products of the halves, and the rest of the adds follow one per stage, so no stage holds more than one add of
about 32 bits. The slope products of the low half of the value are made a stage before those of the high half,
from a second copy of the slope, so that one slope register drives the products of two value bytes and not
four. A product of 16 by 8 bits in one stage, as we first had it, missed 400 MHz by up to 87 ps at the slow
corner, mostly in the fan-out of its operands. A layer without bias stores zero in place of every bias when
the entries are fetched. A layer without the table runs the same stages with a slope of 1.0 and no offset,
which returns the value exactly, so the value is not carried past the slope products. With the register that
turns the requantization entries to lane order, a beat takes 20 stages.

Beats of the accumulator unit enter through a skid buffer, so the lookup of their entries starts from flops.
The requantization entries of a window of 64 channels are read ahead into one of two slots, and a beat waits
only when the entries of its window are not loaded yet. Beats are taken in any order, so the unit does not
depend on the tile shape.

Packing places the lanes of a beat in one word, or two at INT16, and zeroes the padding after the last
channel of a pixel. The words enter a queue of 16, from which the two write ports take up to two words a
cycle in order, each word on whichever port is free. INT16 outputs therefore leave at one beat a cycle.

A beat that fills only part of a word (16 INT4 outputs, or 8 INT8 outputs of a layer with INT16 weights)
waits in one of four hold entries for the beats that fill the rest, and the full word then leaves as one
write. A partial write is a read-modify-write in its bank, and its write-back takes a RAM cycle from the
fetch ports. A held word also leaves when its entry is needed for another word, and the last beat of a
layer waits until every held word has been queued. Every output byte is written once a layer, so writes to
different words may leave in any order. This halves the writes of INT4 outputs.

An elementwise add reads both operands itself. The two read ports are shared by the parameter reads, which
use port 0 only so that they return in order, and by the words of both operands. Every operand word gets one
of 16 slots of its operand when its address is made, so responses can land in any order and the two ports
serve either operand. A port that would idle behind a stalled operand takes the next word of the other one,
which lets an operand that lost a bank conflict catch up.

.. list-table::
   :header-rows: 1

   * - Port
     - Traffic
   * - ``spad_rd``
     - activation table, requantization entries, bias responses, operand words
   * - ``spad_rd1``
     - operand words
   * - ``spad_wr``, ``spad_wr1``
     - output words

At one beat a cycle the operand reads of an INT8 add use both read ports every cycle, so a read that waits
for its bank is a cycle lost for good. The picks are therefore steered away from conflicts we can see. The
second read of a cycle avoids the bank of the first. A read avoids the bank of a write the post-processor
made two cycles before (that bank gives its RAM cycle to the write-back when the read would start), and
then, where the candidates allow, the banks of the writes it may offer in the same cycle (the port words
held and the two queue words behind them). The write unit forms that mask for each case of accepted
writes and registers all four, and the registered accepts pick one in the next cycle, so a write ready
reaches only a few flops. Each of the two oldest operand words is tried on port 0 with the best
word port 1 can take beside it, and the pair with more reads clear of the writes is taken. A new write
waits a cycle when its bank is read in the same cycle and the write queue is less than three quarters
full. While a beat makes at most one output word, a new write also waits when its bank is among those of
the second and third words past the head of each operand queue, because a write accepted by a bank takes
that bank's RAM cycle three cycles later, where those reads are offered in nearly every cycle. Output
writes of an INT8 add have a spare port and make up such a cycle.

The scratchpad readies leave the bank arbiters late in the cycle, and rst_n arrives late too, with a 40%
input delay. We keep both off long paths:

* the read and write requests carry no reset term, so rst_n reaches the arbiters only through the mask
  the scratchpad puts on its readies in every reset cycle (the requests are quiet from the first reset
  edge on);
* the read picks are made for each of the four combinations of the two port registers being free or held,
  and the readies only select one of them;
* the operand queues store the bank of every address and form their next head and count for zero, one
  and two takes ahead, so that only a mux follows the takes.

The flush is kept off the request valids as well, because it changes early in the cycle and would need a long
chain of hold buffers on its way to the scratchpad. Every read and write request is offered straight from its
register and stays until it is accepted. A flush stops new read picks and new loads of the write ports. A read
registered in the cycle before a flush is therefore still offered in its first cycle, and the clear drops its
response. A write port drops the words it does not offer in the first flush cycle and keeps the offered one
until it is accepted. In that cycle each port may offer a word it had not offered before, and that word is
written. The specification requires only that partially computed tiles are dropped, and such a word holds
finished outputs.

Synthesized alone (``make synth TOP=jnp_vpu``) with the port budgets of the constraints, the
post-processor misses by 15.1 ps before buffering on the path from the scratchpad read ready to the bias
read address, and meets the clock by 1.0 ps with the layout estimate. The pooled output shape is
formed from registered copies of the layer fields over two stages, because the layer fields arrive late
from the command processor.
With products of 16 by 8 bits the lanes had missed by up to 87 ps (266,449 cells, 46,660 um2), so the
faster lanes cost 5% of the unit's area. In the whole block the readies of the post-processor's ports
arrive late from the scratchpad arbiters, so the write ports form their next words, the queue head and
the count ahead for every number of words taken, and the read ports form the request of every
free-or-held case ahead, and the readies only pick among them.

An add of two 32x32x64 INT8 tensors takes 3,071 to 3,075 cycles more than an add of 8x32x64 on six data
sets in ``make test T=top_perf_vpu_add``, 0.999 to 1.000 beats a cycle. The cycles still lost are operand
reads that meet a write-back of the scrubber, which the post-processor cannot see, or of its own outputs
when no other word could be written. With
INT16 outputs the same add uses all four ports every cycle, and ``make test T=top_perf_vpu_int16`` measures
0.958 beats a cycle against the 0.95 it asks for, where it was 0.929 before the reads steered clear of the
writes offered in the same cycle. Reads and writes both use their ports every cycle at one beat a cycle, so
a lost cycle cannot be made up later, and only avoiding the collision helps. In that test a 1x1 convolution with INT16 outputs
holds back the accumulator unit on 2.5% of its beats.

Bias responses
~~~~~~~~~~~~~~

For speculation the accumulator unit asks for the bias and multiplier sign of one window of 64 channels at
a time (``jnp_bias_if``), and the post-processor answers from the requantization table in the scratchpad.
The entries are read on ``spad_rd`` ahead of parameter and operand reads, and each one leaves a cycle after
its word arrives. A response therefore never waits for output beats, which matters because the accumulator
unit may hold its beats until the response is complete. The parameter slots are not used for it, since
they are filled in the order the beats need them.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``fwd.channel``
     - channel of the entry, from ``req_window * 64`` up in order, below OUT_C only
   * - ``fwd.bias``
     - 32-bit bias as stored, whatever BIAS_EN says
   * - ``fwd.mult_positive``
     - the channel's multiplier is above 0
   * - ``last``
     - set on the final entry of the window

A request is accepted only while a layer runs and only after the last entry of the previous response, so
at most one response is open. Entries come at most one a cycle with no backpressure, and gaps appear when
the scratchpad holds a read back. A response costs up to 64 reads of port 0, once per tile, which a
convolution leaves free. A layer does not finish while a response is open, and a flush drops it. The
``vpu`` unit test makes requests at random times during convolution and pooled layers with random
parameter tables, holds back its beats until the response is in on half of them, and checks every entry.

Pooling
~~~~~~~

The pooling stage sits between the lanes and the packing. Beats arrive in tile order, and a window that
crosses a tile edge needs the partial result of an earlier tile. We keep partial windows in a buffer of 640
entries behind ``jnp_ram_1r1w`` (macros, 328 bits an entry). An entry holds one window of one group of 16
channels: a 20-bit running sum or maximum per channel and a pixel count for each half of the group. Halves
have their own counts because a layer with INT16 weights drains beats of 8 channels, which start at channel
0 or 8 of a group. Such a beat is turned by 8 lanes on the way in and back on the way out.

A beat walks every window that holds its pixel, one window a cycle, and the lanes wait meanwhile. A window
update is a read-modify-write with the read three stages ahead of the write. The read misses the three
updates ahead of it, so the merge takes the youngest of those that has the same entry, and matches are
found one stage before the merge. A window whose counts reach ``P*P`` is finished. Its entry is written
back free, and it goes to the output at its pooled position with the meta data of the beat that finished
it, so padding is zeroed and every output word is written as for an unpooled layer.

Averages are rounded to nearest with ties away from zero. The rounding adds 2 or 4 to the magnitude of the
sum. A 2x2 window then shifts by 2, and a 3x3 window multiplies by ``(2^21 + 1)/9`` = 233,017 and shifts
by 21, which is exact for every sum of nine INT16 values (the unit testbench checks each one). The
multiplier is ``1 + 56 * 4161``, so the product is built from shifted adds with one add a stage:
seven times the magnitude, then 65 times that beside the sevenfold plus an eighth of the magnitude, then
their sum. A 2x2 window passes its magnitude through the same stages. The finish takes five stages from
the merge to the packing, one more than with the two partial products it replaced.

The entry of window ``(py, px)`` of channel group ``g`` is ``slot(py) * OW * G + px * G + g``, with ``G =
ceil(OUT_C/16)`` and ``OW`` the pooled width. Windows that start in one band of eight output rows take
slots ``0`` to ``8/S - 1`` by their row within the band. The last few of them reach into the next band,
and those use one of two slot sets by the parity of the band. The open windows of one column then never
share a slot, as long as bands arrive in order. That takes this many slots:

.. list-table::
   :header-rows: 1

   * - Window
     - Stride 1
     - Stride 2
   * - 2x2
     - 9
     - 4
   * - 3x3
     - 10
     - 5

Validation refuses a layer whose ``slots * OW * G`` exceeds 640. The pooled layers of ``top_pool_*``
(23x19 outputs, 37 channels) need at most 510 entries, the pooled layers of ``make model-check`` (23x20
outputs, 37 channels) need 540, and a 56x56x64 layer with 2x2 windows at stride 2 needs 448. Before the
first beat of a pooled layer the stage writes every entry free, which takes 640 cycles and overlaps the first tile, because a flushed layer can leave windows open.

The stage relies on output bands of eight rows arriving in order, and on each pixel of a window arriving
exactly once. The order of beats inside a band does not matter. The PEs of a block drain in the order they
finish, so a block taller than one band would mix its bands, and the sequencer therefore never gives a pooled
layer blocks narrower than 8 columns. Checker assertions catch a window update
outside the pooled output, a beat that starts inside half a group, and a count past ``P*P``, which is how a
slot shared by two open windows would show.

A pooled layer takes one window update a cycle, so the post-processor handles a beat every ``n`` cycles
for a pixel in ``n`` windows. That is 1 for 2x2 windows at stride 2, up to 4 for 2x2 at stride 1 or 3x3
at stride 2, and up to 9 for 3x3 at stride 1. The stage adds 11 cycles of latency.

Mode W tiles leave the accumulator SRAM pixel by pixel in tile order, and the tiles of a block are cut in
pixel order, so every channel group still sees its pixels block by block and row by row within a block.
High-first tiles are committed in order as well. Bands therefore arrive in order in every mode.

``make test T="top_pool_int4 top_pool_int8 top_pool_int16 top_pool_types top_layer_pool"`` checks pooled
layers against the reference model: 2x2 and 3x3 windows at stride 1 and 2, max and average, every output
precision, padding and odd shapes over several tiles, depthwise and matrix multiply layers, a pooled output
read by the next layer, and pooled layers in forced mode W and high-first order.

DMA
---

Reads take one ID per burst from a free list of 24, so the interconnect may return them in any order. Each
burst owns a reorder-buffer slot, and beats drain in issue order through a byte realigner into two
scratchpad write ports, two words a beat. Writes read the scratchpad ahead, one 32-byte chunk a cycle on two
read ports (even words on one, odd words on the other), each with its own request queue, credits and landing
queue. A small queue of chunk records puts the words back in order before the realigner, and the engine
issues up to 16 bursts with WSTRB marking unaligned ends. A burst address is issued only into an empty AR
or AW register, so the AXI readies reach no issue logic. This allows one address every two cycles, which
bursts of two beats or more never notice. On flush the engine issues no new address, accepts every R beat
and B response, and sends the W beats of bursts already addressed with WSTRB zero. A dropped burst whose
beats have all landed leaves the reorder buffer in one cycle, so a drain behind a memory that returns the
oldest burst last ends a few cycles after that burst and not one beat a cycle later.

Descriptor fetch
----------------

The command processor fetches up to four entries ahead of validation into a descriptor buffer, and stops
fetching at the tail or once a LAST descriptor has landed. Validation takes the entries in ring order, one at
a time (about 32 cycles each), while the layers before them run, so layers longer than that follow each
other without a fetch gap. A fetch that returned a failing beat is reported only when validation reaches
it, because entries past the LAST one are fetched speculatively. A job succeeds only once every fetch has
landed, so the next job never sees a stray descriptor beat.

Errors and recovery
-------------------

Every unit reports its errors on its own error port, also while the job drains, and counts further
detections of the same cycle in ``err.extra``. The command processor keeps the first error of the job,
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

The row port fetches one word a cycle and the weight walker spends one more cycle on every group, so a
mode A tile that takes one weight word per ring row is bound there at 33 cycles per 32 rows. This is the
case for INT4 x INT4, whose dense PE work is one cycle per row, so skipped activation slices would gain
nothing. The split groups above bring such a tile to 17 cycles per 32 rows, close to the two rows a cycle
of the rings. An INT4 x INT4 3x3 layer of 16x8 pixels and 64 to 64 channels with half its activation slices
zero takes 2,117 cycles against 2,756 dense (76.8%, ``make test T=top_modes_int4_sparse``). Without the split
it took 2,691 cycles in both cases. The split makes the dense layer slower, because the upper words
of the first tile wait for the whole patch of the super-tile, 200 words, instead of the first block. The
second tile of every super-tile but the last stays at the row port's rate. INT8 activations take two PE
cycles per row when dense, so the row port binds an INT8 x INT8 layer only when about half its activation
slices or more are zero, and such layers are not split.

DMA reads at 10 GB/s are 0.78 beats a cycle. Behind a 300-cycle latency that needs 234 beats in flight, and
24 bursts of 16 hold 384. The rate is ``24L/(300+L)`` beats a cycle for bursts of ``L`` beats, so the target
needs bursts of at least 10.1 beats on average. Rows shorter than 320 bytes are slower (256-byte rows give
about 8 GB/s).

DMA stores read one beat a cycle from the scratchpad (1.0 beats a cycle in ``make test T=dma_bandwidth``).
Behind a 300-cycle write response the 16 write IDs allow ``256/(16+300)`` = 0.81 beats a cycle, and ``make
test T=top_perf_dma_store`` measures 10.3 GB/s.

The bypass and the 16-lane post-processor give 16 outputs a cycle, so full MAC rate needs at least 32 MACs
per output at INT8, 64 at INT8xINT4 and 128 at INT4xINT4. Tiles that pass through the SRAM are capped at
about 4 outputs a cycle.

Depthwise 3x3 has 9 MACs per output and is bounded by queue fill. An 8x8 tile of 16 INT8 channels is 18
PE cycles of work but 576 queue words, which take 72 cycles at eight a cycle, so queue fill allows exactly a
quarter of the INT8 rate. The tile's patch of 100 words would take 100 cycles on one port, so it is split
over both ports (50 words on the word port, 50 and the 9 weight words on the row port). The read side of
the patch buffer also goes from the last issue of one half to the next full half without its two setup
states, and it keeps the pixel masks of the present and the next block ready for that. On the 56x56x64
layer of ``make test T=top_perf_feed`` (196 tiles) these bring the MAC utilization from 16.1% (21,901
cycles) to 24.5% (14,386 cycles). The layer takes 274 cycles more than its 14,112 cycles of queue fill,
so a quarter of the MAC rate stays out of reach unless queue fill itself gets faster.

Pipelining
----------

Apart from the speculation bounds of the accumulator unit, no stage holds more than one 32-bit add. The
combine tree and the accumulate are separate stages, the requantization multiply is split into partial
products reduced over several stages, and the SECDED decode has its own stage. RAM outputs are registered before any logic, but for the PE rings, whose rows the
multipliers take straight from the register-file macros. No divide operator is used on signals.

The 16 by 19-bit multiply of descriptor validation is split into two registered partial products, which are
summed in the next stage. The products whose results feed later ones are issued first, so validation takes as
many cycles as before. The skip map and residue fault of a queue word are decoded in the PE array, once for
each of the eight queue lanes, in front of the lane's input register. The cycle after it holds only the
broadcast of the lane to its column of eight PEs. In the PE, the scheduler reads the head word from a
register, and the two ring rows it may free are tested with slice masks that move with the row count.

The slice products and the pair adds of a PE share one stage, and the quad adds take the next. The accumulate
is split over two stages. The low 16 bits of every accumulator are added in the first and the high 16 bits,
with the carry of the low half, in the second. Each half is written only in its own stage, so back-to-back
adds into one accumulator need no forwarding. Each of the two stages has its own copy of the bank select per
lane, and the copies are kept apart in synthesis. A 32-bit accumulate in one stage met the clock in
``jnp_pe`` alone, but synthesis built it as a ripple chain behind one joined bank select register, and it
missed the clock in the timing of the whole block. A closed bank turns final one cycle after its last add, so
a PE drains at the same latency as before the pair and product stages were joined. With the drain a cycle
earlier, the speculating run of ``top_spec_cycles_two_blocks`` took more cycles than the run without
speculation.

The monitor shifts its partial products and divisor by one place a step instead of by the step number, and it
picks the operand of each estimate a cycle ahead. Its dense count, nonzero count and scaled estimate, and the
gains and margin sum of the mode choice, are added in two halves, with the carry or borrow of the lower half
reaching the upper half a cycle later. This adds two cycles to the estimates of a super-tile and one to each
decision. The sums of the two ports' queue heads are registered, and the load of each estimate selects
between the registered sums. The heads hold from the start of the estimates to their end, so this moves no
cycle.

The zero-slice tally of the monitor adds each counted word to its open counts before the fresh flag picks
between the sum and the first word of a super-tile. With the flag clearing the counts in front of the 32-bit
adds, the path from the flag missed the clock by 21 ps in the timing of the whole block.

The ready of the streamed word port is decoded from flops alone. The patch buffer registers its empty flag and
a credit flag per PE rather than decoding them, and a direct mode W word waits a cycle in a register before it
reaches its queue lane. The word fetch of the sequencer keeps two output words and reads them through a mux,
so the ready from the recoder moves only a pointer and a count. The patch buffer also forms the first word of
a queue group and the lane offset of each bank at the issue, which leaves one add in front of the RAM address.
Each fetch path of the sequencer queues its items in two flops ahead of its fetch port, and the tile queue
presents its head from a register, so the scratchpad sees sequencer requests from flops and no bank grant
runs back into a walker. The magnitude sums of the rows unit rotate by one place on every word, so the adder
reads a fixed register and not a 32-way lane mux, and the magnitude of a word is added before the count
selects the result.

The credit count of each PE is kept in the patch buffer as a four-bit thermometer, in which bit k is set
while more than k credits are left. A spend shifts it down and a returned credit shifts it up, so the credit
flag is the low bit and only a shift select follows the spend. The spend is decided late in the cycle, by the
issue of the patch, the issue of the weight buffer or a direct mode W word. With a binary count an add and a
compare followed it, and the flags missed the clock by up to 147 ps in the timing of the whole block. The
thermometer moves no cycle.

Each of the eight patch banks takes its read enable from its own copy of the issue stage flag, and the copies
are kept apart in synthesis. The one flag drove the read enables of the 32 bank macros, and in the timing of
the whole block it reached the issue logic of the weight buffer and the credit levels more than 1 ns after
the clock edge.

The pixel block of the patch buffer registers its column step, its row step and the first block column
that ends a row, each cycle from the plan and the layer. A block step then holds one compare or one add
instead of a shift, an add and a compare in series, which missed the clock by 29 ps from the plan in a
synthesis of ``jnp_dist``. The plan settles in its shape state, several cycles ahead of its ready and of the
first block step, so the registers hold their values before any step moves the block.

The drain grant of the PE array finds the lowest eligible PE with a prefix OR in six levels, and the index
and the flags of that PE (last beat, upper half, top pass) with a tree of 2:1 steps, instead
of a priority loop and a 64-way mux on the encoded index. The PE in flight takes its beat from the one-hot
take register, so no index is decoded on the way to the PEs. The end of a drain round is found without the
pick, because once 63 PEs have drained only the last one can be eligible. It flips a round bit instead of
clearing 64 done flags, since each PE keeps the parity of the rounds it has drained. In the timing of the
whole block the priority chain from the drain requests to the done flags and the grant registers missed
the clock by 27 ps on 320 endpoints. No cycle moves.

The pick reads registered copies of every PE's drain request and of its last, upper and top flags, so no
path goes from the PEs to the pick and back to the taken PE in one cycle. A beat is therefore taken two
cycles after its PE raises the request rather than one. A PE shows its next beat in the cycle after its take
and the copies show it one cycle later, so the grant masks a PE while it is taken and in the cycle that
follows. Other PEs fill those cycles, and the dense convolution of ``top_perf_conv`` takes 226,094 cycles. The
copies are valid only because a PE lowers its request and changes its flags at a take and nowhere else, which
the array's checker asserts. Reset and flush clear the request flops, and a set request flop keeps ``pe_idle``
low.

The drained beat is selected in two registered steps, so that no path converges from all 64 PEs in one cycle.
In the cycle after the grant each column gives the values, residues and top flag of its taken PE by an AND-OR
with the take register, and one cycle later the column of the taken PE is picked and the beat of a dropped
group is cleared. A beat enters the output queue two cycles after its grant and is offered on ``jnp_drain_if``
in the cycle after. The grant counts the beats of both select stages against the five entries of the queue,
so the queue never refuses a beat. The array's ``pe_idle`` is a flop set when every PE is idle and no row,
queue word or beat is held in the array or offered at its input, so it rises a cycle after the array empties
and is never high while the array holds work.

Each write port of the post-processor holds two words in slots and offers the one that its pointer selects. A
slot is loaded from the word queue only when it was empty at the start of the cycle, so the queue pops, head
and count follow from flops, and a scratchpad ready moves only the pointer, the slot valids and the held and
accepted flags. The layer-end flags are registered for every case of accepts and picked by the accepted flags
in the next cycle, as the bank mask of the read picks is. The readies are formed in the bank arbiters from the
requests of every client in the same cycle. In the timing of the whole block the path from a held read request
of the post-processor through the arbiters and the write ready to the queue count missed the clock by 250 ps.
The spare slot is loaded only while the offered word goes out for the first time, and the spare words count as
queued where a write yields its bank to a read, so ``top_perf_vpu_int16`` keeps its rate (0.958 beats a
cycle). The read unit registers the bank of each held request beside it, and the write unit compares these
banks with those of its own slots. A word still reaches its port a cycle after it leaves the queue.

The combining add of the accumulator unit registers the overflow wrap of each lane, and the residue check
of the next stage sums the wraps over the lanes beside the residues of the sums. Summed in the add stage,
behind the half select and the 32-bit add, they missed the clock by 28 ps in the timing of the whole block.
The check still fails in the same cycle. Each granted read also queues the half of the beat that its return
adds, in a queue of four halves beside the pending beats, so the adds read a register. With the select by
the returning half in front of the adds, the path missed the clock by 163 ps. The speculation stage of the
unit loads the values and sums of the head beat in every cycle, because its next stage reads them only
after a take, and the late take is kept off the enables of 1,536 flops.

The plan of the sequencer decides in its check state whether the patches of all blocks fit one half of
the patch buffer, and the offsets state takes the registered answer for the hold and split flags. The patch
size and the block count saturate just above the half before they are multiplied, so the product is 10 by
10 bits instead of 32. The full product in the offsets state missed the clock by 10 ps in the timing of the
whole block. No state is added.

The second entry of each tile record queue of the sequencer takes every push into a queue of one entry,
also when the head pops in the same cycle and takes the push itself. The pop is decided late by the walkers
from the head record, and as an enable of the second entry it missed the clock by 55 ps in the timing of the
whole block.

The active PEs of a mode W tile are decoded from the channels left above its first channel, which the
sequencer subtracts once and clips to 64, as a thermometer. With an add and a compare for each of the 64 PEs,
the path from the first channel to the tile register missed the clock by 106 ps in the timing of the whole
block.

Each bank arbiter of the scratchpad forms the grant of a requester from the requesters that go before it,
and the rotation and aged pointers decide which those are before the requests arrive. A request then passes
one AND-OR level of the other requests instead of a search for the lowest requester past a pointer, and
each pointer moves past the requester that its order granted. In the timing of the whole block the searches
took about 860 ps of the path from a held request of the sequencer to the read picks of the post-processor,
which missed the clock by 83 ps. The grants are those of the searches, so no cycle moves at the ports.

A fetch port of the sequencer reserves a slot for a word when it first offers the word's read, not when the
scratchpad grants it. A read that is not granted is held and offered again, and the next read waits behind
it, so the scratchpad sees the same reads in the same order. Zero words behind a held read take their
slots while it waits. The grant, formed in the bank arbiters from every request of the cycle, therefore
reaches only the held flag and the count of reads in flight. When it also took the item and enabled the
eight slots, the path from a held request of the row port to the slot enables of the word port missed the
clock by 41.7 ps in the timing of the whole block. The free slot at the write pointer takes the item in
every cycle with room, so its enables come from flops.

The DMA row walkers add their memory strides in the low 32 bits of each address. The carry out is kept in a
flag, and the high byte takes it at the next step and at the row plan, where it is an 8-bit increment beside
the 32-bit add. A 40-bit add there missed the clock in the store walker of the whole block. The
requantization adds the two middle terms of its product in 16-bit halves, and the carry of the low half
joins the low word of the product in the next stage.

The burst splitter of each DMA direction holds its bursts in two slots and offers the one that its
pointer selects. It emits a burst only into a slot that was empty at the start of the cycle, so the splitter
and the row walker behind it advance on flops, and the ready of the AR or AW issue only clears a slot and
moves the pointer. That ready is stopped in the same cycle by a write response error or a flush, and in the
timing of the whole block the path from the registered B response through the issue, the splitter and the
plan handshake into the row walkers missed the clock by up to 90 ps. A burst still reaches the issue logic a
cycle after it is emitted, and the splitter may now run one burst further ahead. The valid of the offered
slot is kept in a flop of its own, formed a cycle ahead from the next slot state, because the slot valid
selected by the pointer ran through the AR issue into the enables of the 24-entry burst order queue and
missed the clock by 4.4 ps.

The burst splitter registers whether its next burst ends the row, and the store reader registers whether its
next chunk ends the row and whether any word is left after it, each with the address it follows. Their
compares in the issue cycle reached the step of the store row walker through the plan handshake, and the
step then fans out to every walker register, which missed the clock by up to 133 ps in the timing of the
whole block. The command processor drives the flush of the DMA engine from a flop of its own, kept apart in
synthesis from the flop that reaches the other units. Behind the shared flop the drain of the DMA engine
missed the clock by 110 ps. No cycle moves.

Each PE registers the element size of its head word when the word is loaded. Decoded from the mode fields of
the head, it selects the operand of every lane, and that path missed the clock by 106 ps in the timing of
the whole block.

The read engine of the DMA forms its credit count for both outcomes of a reorder-buffer read, and the read,
which is decided late from the landed count of the head slot, only picks one. The add behind the read missed
the clock by 4 ps in the timing of the whole block.

The speculation bounds of the accumulator unit still hold wider adds: ``M + |b|`` carries over 40 bits in
its second stage, and ``P + b + R``, ``P - R`` and ``P + R`` are 34-bit adds in its third.

The 64-bit counters of the register file never chain the low add into the high word. JOB_CYCLES takes the carry
from a flag registered one count ahead, and SKIP_ACT and SKIP_WGT keep the carry out of the low word in a
register that the high word adds a cycle later.

The reset input arrives late in the cycle, with a 40% input delay, so it reaches only the register file, the
DMA engine and one reset stage per other unit (``jnp_reset_stage``, a single flop without a reset of its own).
The register file and the DMA engine face the ports, whose readies and valids the specification ties to the
first reset edge, and the register file must answer in the first cycle after reset. Every other unit takes
its reset from its own stage, so the large reset nets start at flops that the layout can place beside their
units and get a whole cycle, and the readies that ``jnp_fifo``, ``jnp_skid`` and the units mask with their
reset start from a flop too. Those units enter and leave reset a cycle after the ports. Between a unit on
``rst_n`` and one on a stage, a transfer can complete only at the first reset edge, after which both sides
are reset. In the other cycles where only one side is in reset, its readies are low and its valids come
from flops that the reset has cleared. The checkers see the reset of their own unit. The stage flop carries
a keep attribute, because in the first synthesis of the whole block all ten stages were joined with the DMA
engine's own registered copy of ``rst_n`` into one flop that drove every reset net. The readies of the FIFOs
inside the DMA engine still take ``rst_n`` from the port. The store reader decides its issue from the counts
of its request and chunk queues rather than from their readies, because a path from ``rst_n`` through those
readies into its address and plan accept missed the layout estimate of the whole block by 5 ps. Outside
reset the two are the same, and in reset the queues still refuse the push.

Inside the units we still keep the reset out of arbitration and accept logic. The scratchpad arbiters see
only the registered initialization flag, and the reset masks the port readies at the output.
The DMA engine looks up whether a read slot belongs to a descriptor fetch as the R beat lands, so the read
error that stops AR issue comes straight from flops.

Each PE registers ``!rst_n || flush`` once at its input, and every clear term of the PE and its
multiplier pipeline reads that flop, which gates the ring and queue write enables rather than the data
selects. The array is laid out as 64 PE blocks in an 8 by 8 grid, 1.1 mm on a side, so reset and flush
reach a PE through a buffer chain of about 1.4 ns. Without the flop the PE's timing model asked for them
about 520 ps before the clock, because they fan out to thousands of flops inside it, and the reset path
missed setup by 519 ps after global routing. Every PE keeps its own flop, which carries a keep attribute
so that a synthesis of the whole array does not join the 64 copies.

The PEs therefore enter and leave reset and flush a cycle after the rest of the array. We rely on three
facts:

* The array's input stage is cleared with the array, and the network leaves reset and flush at the same
  time, so no row or queue word reaches a PE in the cycle in which it still clears.
* A flush lasts at least four cycles and a reset at least two, and the network holds its credit counts
  at their reset value for the whole of either, so the credits that a PE returns in their first two
  cycles are dropped. The array's request flops, take register and output queue are cleared in the
  same way and ignore the late requests.
* A PE holding work is idle from the third cycle of a flush, and the array's registered ``pe_idle`` from
  the fourth, which is the first cycle in which the command processor trusts the idle flags. The drain
  checker allows the PE array three cycles from the rise of flush.

Port budgets
------------

Every unit is laid out alone, so the constraints split the cycle of each signal between two units. The
source unit must drive the signal by its source budget after the clock edge, the wire between the units
takes 100 ps, and the sink unit has what is left of the 2,450 ps that the clock leaves after its setup
uncertainty. The 100 ps assume that units that share an interface are placed next to each other. No
layout of the whole block has checked them.

A unit synthesized alone names its interface ports ``port.signal`` (``dma_wr1.req_ready``), and the
constraints set the budgets by these names. An output gets an output delay of 2,450 ps less its source
budget, and an input an input delay of its source budget plus 100 ps. The recoder's handshake ports share
their names with the output port of the accumulator unit and the input port of the post-processor, so the
recoder is recognized by its ``in.prec`` port. The AXI ports, irq, fault and rst_n keep 40% of the period
and a minimum delay of 5%. The whole block has none of the interface ports, so its own synthesis does not
change.

Minimum delays between units add up. A signal may change from a hold offset after the SoC clock arrival on,
which is -125 ps. The sink unit takes the offset as the input's minimum delay and the source unit takes its
negative as the output's, so the two sum to zero and the wire is taken to add nothing. A source output
must therefore hold until 195 ps after the clock source edge, which includes the 20 ps of hold
uncertainty, and a sink input must take a change from 175 ps on. The scratchpad's request inputs
(``req_*`` but ``req_ready``) use an offset of +50 ps instead, because its clock tree reaches its registers
up to 387 ps after the source at BC and 626 ps at WC, and the hold buffers at its request inputs also lie
on the long paths through its bank arbiters. The clients then hold their requests until 370 ps, which the
DMA engine, whose request flops see the clock at about 135 ps at BC, does with a chain of hold buffers on
every request output. The sequencer's row and word fetches (``fetch_*`` at the scratchpad) use +25 ps,
because the sequencer could not hold its request addresses until 370 ps without losing their setup.

The PE is laid out as a block of the PE array, and its flat ports face registers of the array. The array
registers the rows, the queue lanes, the take of the drain and the speculation decision before they fan
out to the PEs, and the ring room, the idle flag, the drain requests and the drain values of a PE end at
registers of the array (``ring_ok``, the idle register of each column, the request registers of the pick
and the column registers of the drain). An input of the PE is therefore due 50 ps after the clock plus
550 ps to cross the array, which a repeated M7 wire takes at WC for the 1.1 mm from a register in the
middle of the array to the farthest PE. An output is due early enough for the same 550 ps back and the
AND or AND-OR in front of its register. The flush comes from the array's port and the PE registers it at
its pin, and ``q_pop`` runs from a PE register across the array to the network, whose input takes it at
1,100 ps. The layout of the PE array times these paths through the PE's timing model.

A signal that leaves a flop gets 500 ps. A unit that forms an output from an input of the same cycle gets
the input's arrival plus the time of that path, which is why the readies get most. Unit synthesis still
gives rst_n 40% of the period, although inside the block only the register file and the DMA engine take
it from the port, so the readies that a reset masks in the same cycle get at least 300 ps after it. The
PE array and the accumulator unit take rst_n at 600 ps, as the output of their reset stage flops, so the
accumulator unit's drain ready leaves by 900 ps and the array's output queue has time to pop behind it.

.. list-table::
   :header-rows: 1
   :widths: 12 16 20 20 7 6 7 24

   * - Interface
     - Source
     - Sink
     - Signals
     - Source (ps)
     - Wire (ps)
     - Sink (ps)
     - Reason
   * - ``jnp_ctl_if``
     - command processor
     - sequencer, monitor, network, PE array, accumulators, post-processor
     - cfg, start, flush
     - 200
     - 100
     - 2,150
     - flops, fanned out to every pipeline, and several readies are formed from the flush in the same cycle
   * - ``jnp_ctl_if``
     - the same units
     - command processor
     - ``*_idle``, done
     - 900
     - 100
     - 1,450
     - idle is reduced over the 64 PEs or decoded from queue counts
   * - ``jnp_job_if``
     - register file, command processor
     - command processor, register file
     - all
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_csr_if``
     - register file
     - command processor, scratchpad, monitor
     - all but spad_init_done
     - 500
     - 100
     - 1,850
     - register fields
   * - ``jnp_csr_if``
     - scratchpad
     - register file, command processor
     - spad_init_done
     - 1,000
     - 100
     - 1,350
     - a flop behind the scratchpad's clock tree
   * - ``jnp_stats_if``
     - network, sequencer, monitor, accumulators
     - register file
     - all but spad_ce
     - 500
     - 100
     - 1,850
     - flops, registered again at the register file
   * - ``jnp_stats_if``
     - scratchpad
     - register file
     - spad_ce
     - 1,000
     - 100
     - 1,350
     - a flop behind the scratchpad's clock tree
   * - ``jnp_err_if``
     - DMA, accumulators
     - register file, command processor
     - all
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_err_if``
     - scratchpad
     - register file, command processor
     - all
     - 1,000
     - 100
     - 1,350
     - flops behind the scratchpad's clock tree
   * - ``jnp_dma_if``
     - command processor
     - DMA
     - xfer_valid, xfer, xfer_tag, desc_valid, desc_addr
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_dma_if``
     - command processor
     - DMA
     - flush
     - 200
     - 100
     - 2,150
     - the flop of ``ctl.flush``
   * - ``jnp_dma_if``
     - DMA
     - command processor
     - xfer_ready, desc_ready
     - 1,300
     - 100
     - 1,050
     - formed from the flush, the transfer and rst_n in the same cycle
   * - ``jnp_dma_if``
     - DMA
     - command processor
     - xfer_done, xfer_done_tag, ``desc_beat*``, idle
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_spad_if``
     - DMA, sequencer, post-processor
     - scratchpad
     - req_addr, req_write, req_wmask, req_wdata
     - 600
     - 100
     - 1,750
     - FIFO heads and held requests, steered through the bank arbiters
   * - ``jnp_spad_if``
     - DMA, sequencer, post-processor
     - scratchpad
     - req_valid
     - 750
     - 100
     - 1,600
     - the post-processor's write valids wait for its own reads of the cycle
   * - ``jnp_spad_if``
     - scratchpad
     - DMA, sequencer, post-processor
     - req_ready
     - 1,650
     - 100
     - 700
     - bank grants from every request of the cycle, clients only pop or move a pointer
   * - ``jnp_spad_if``
     - scratchpad
     - DMA, sequencer, post-processor
     - rsp_valid, rsp_rdata, rsp_error
     - 1,000
     - 100
     - 1,350
     - response registers behind the scratchpad's clock tree
   * - ``jnp_word_if``
     - sequencer
     - recoders
     - valid
     - 500
     - 100
     - 1,850
     - output counts
   * - ``jnp_word_if``
     - sequencer
     - recoders
     - data, prec, meta
     - 900
     - 100
     - 1,450
     - two output words read through a mux and widened
   * - ``jnp_word_if``
     - recoders
     - sequencer
     - ready
     - 1,850
     - 100
     - 500
     - the slice ready passed through the recoder, which moves a pointer and a count
   * - ``jnp_slice_if``
     - recoders
     - network, monitor
     - valid, word, meta
     - 500
     - 100
     - 1,850
     - output registers
   * - ``jnp_slice_if``
     - network
     - recoders, monitor
     - ready
     - 1,450
     - 100
     - 900
     - decoded from the meta, the flush and rst_n of the cycle
   * - ``jnp_choice_if``
     - monitor
     - sequencer
     - valid, mode_w, high_first
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_choice_if``
     - sequencer
     - monitor
     - ready, super_tile_end
     - 1,800
     - 100
     - 550
     - formed with the tile ready of the cycle, registered by the monitor
   * - ``jnp_tile_if``
     - sequencer
     - accumulators
     - valid, tile
     - 500
     - 100
     - 1,850
     - tile register
   * - ``jnp_tile_if``
     - accumulators
     - sequencer
     - ready
     - 1,350
     - 100
     - 1,000
     - formed from the flush and rst_n of the cycle
   * - ``jnp_ring_if``
     - network
     - PE array
     - row, q_valid, q_pe, q_word
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_ring_if``
     - network
     - PE array
     - row_valid
     - 950
     - 100
     - 1,400
     - gated by ring_ok of the cycle
   * - ``jnp_ring_if``
     - PE array
     - network
     - ring_ok
     - 500
     - 100
     - 1,850
     - flop
   * - ``jnp_ring_if``
     - PE array
     - network
     - q_pop
     - 1,000
     - 100
     - 1,350
     - a flop of each PE, across the array
   * - ``jnp_mag_if``
     - network
     - accumulators
     - valid, mag, last
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_mag_if``
     - network
     - accumulators
     - index
     - 900
     - 100
     - 1,450
     - decoded from a count register
   * - ``jnp_mag_if``
     - accumulators
     - network
     - ready
     - 500
     - 100
     - 1,850
     - flop
   * - ``jnp_drain_if``
     - PE array
     - accumulators
     - valid, beat
     - 1,100
     - 100
     - 1,250
     - FIFO count and head, 400 to 500 um from the array's pins
   * - ``jnp_drain_if``
     - accumulators
     - PE array
     - ready
     - 900
     - 100
     - 1,450
     - formed from the flush, a queue count and rst_n from the unit's reset stage flop
   * - ``jnp_spec_if``
     - accumulators
     - PE array, sequencer
     - all
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_out_if``
     - accumulators
     - post-processor
     - valid, beat
     - 500
     - 100
     - 1,850
     - FIFO count and head
   * - ``jnp_out_if``
     - post-processor
     - accumulators
     - ready
     - 1,350
     - 100
     - 1,000
     - formed from the flush and rst_n of the cycle
   * - ``jnp_bias_if``
     - accumulators
     - post-processor
     - req_valid, req_window
     - 500
     - 100
     - 1,850
     - flops
   * - ``jnp_bias_if``
     - post-processor
     - accumulators
     - req_ready
     - 1,350
     - 100
     - 1,000
     - formed from the flush and rst_n of the cycle
   * - ``jnp_bias_if``
     - post-processor
     - accumulators
     - valid, fwd, last
     - 500
     - 100
     - 1,850
     - entry registers

The registered outputs of the scratchpad get 1,000 ps rather than 500 ps. Its 64 macros spread its
registers over a core 731 um wide, and its routed clock tree reaches them 474 to 626 ps after the clock
source at WC, up to 326 ps past the arrival that the constraints give the registers of the SoC. In its first
layout with 500 ps (a tree of 677 to 720 ps) its response data missed by up to 451 ps after clock tree
synthesis, and in the passing layout the registered outputs keep at least 189.7 ps of the 1,000 ps.

The scratchpad readies take the largest share of the cycle. Each ready is the grant of a bank arbiter
that weighs the valid, address and write mask of every port on its bank in the same cycle. With 40% of the
period at each end only 450 ps were left for that path, and a layout of the scratchpad missed it by up to
227.5 ps. A register on the request side would let the arbiters start from flops, but every response
would then come a cycle later, and the clients, the interface specification, the bound checkers and the
tests all count on the present read latency. We kept the latency and gave the path its time in the
budgets instead, 800 ps from a valid and 950 ps from an address. A netlist of the scratchpad synthesized
for 600 ps and 850 ps took 604 ps and 797 ps on these paths, timed without wires. The clients keep 700 ps
from the ready to their flops, where they pop a FIFO or move a pointer. The flush leaves the command
processor by 200 ps, because several units form readies from it in the same cycle. The post-processor
offers its requests straight from their registers and a flush stops only new ones, so no path runs from
the flush to a request valid, and its write readies select only registered steering masks and layer-end
flags. The scratchpad passes
layout with these budgets once its request and ready ports sit together beside its logic (Jujube-NPU
verification, section Layout and gate level).

Every unit was synthesized alone with these budgets, with the parameters, libraries and options of the
first step of ``make pnr``, and each meets the clock by the layout estimate of synthesis, with 0 to 49 ps
to spare. For the clients of the scratchpad the table gives the worst slack from each ready input, timed by
synthesis with wires estimated by fan-out before any buffering, and the worst path from a ready by the
layout estimate.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ready input
     - Slack before buffering (ps)
     - Slack by the layout estimate (ps)
   * - ``jnp_dma``
     - ``spad_wr0.req_ready``, ``spad_wr1.req_ready``, ``spad_rd.req_ready``, ``spad_rd1.req_ready``
     - 21.3, 228.5, 362.1, 313.5
     - 21.9 (``spad_wr1``), unit met with 8
   * - ``jnp_seq``
     - ``spad_row.req_ready``, ``spad_word.req_ready``
     - 37.6, 61.4
     - 23.8, 23.6, unit met with 0
   * - ``jnp_vpu``
     - ``spad_rd.req_ready``, ``spad_rd1.req_ready``, ``spad_wr.req_ready``, ``spad_wr1.req_ready``
     - 102.0, 115.5, -89.6, -97.9
     - 44.6 (``spad_wr``), unit met with 45

The two negative figures of the post-processor lie on the take of its write ports, which reaches 40 and
55 loads without buffers in that timing. Timed by the router's timer on the same netlist without wire
load, that path has 143.6 ps of slack, and the layout estimate, which buffers it, 44.6 ps.

Area
----

``make synth`` reports the cells, registers, macros and area of every instance of ``jnp_top``, and the
README's table of measured results gives them by unit from the latest run, beside its timing. The PE array
and the scratchpad take about three quarters of the area between them. The array's share is nearly all
flops and adders of the 64 PEs, and the scratchpad's is its 64 ``fakeram7_2048x39`` macros. The reset
stages take one flop each.

A PE holds 5,243 registers (``make synth TOP=jnp_pe``): 2,048 in its two accumulator banks, 1,232 in its
queue of four words, 271 in its head word, 384 in the quad sums, 320 in the pair sums, 256 in the high
halves of the shifted addends and most of the rest in the operand, residue and bank select registers. The
accumulators and the queue are read and written every cycle across all lanes or are four rows deep, so no
register-file macro fits them. The multipliers take the ring row from the macros in the cycle after the
read, so the ring banks keep no copy of the last read word (``READ_HOLD`` of ``jnp_ram_1r1w``), and the
slice products are added in pairs in the stage that makes them. Before these changes a PE held 6,917
registers in 32,059 cells and 5,313 um2, and it now takes 26,852 cells and 4,568 um2, without the queue word
decode that moved to the array. The broadcast word buffer of the distribution network keeps the 260 bits
that the transposer reads in six fakeregfile_32x46 macros, with two head words in flops that reads fill a
cycle ahead. A word that finds the buffer empty goes straight to the head, so it behaves as the 32-word
flop FIFO it replaced, with 7,067 fewer registers. In the post-processor no flop store fits a
macro, because its parameter store is 16 arrays of 8 by 70 bits and its operand slots and write queue take
two words a cycle.
