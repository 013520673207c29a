Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases through
it. Each row is a fault they could show, the fix now in the plan, and the tests that cover it. Every test
named here passes in ``make test``, and a row says plainly what is not covered yet.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Depthwise INT8, one tap, activations (1, 1), weights (1, 0): the residue lane multiplied each slice by
       the whole row residue and added cross terms that depthwise never computes, so a correct tile raised
       RESIDUE.
     - high
     - In diagonal lane mode the lane adds, per lane, the slice residue times that lane's element residue.
     - ``pe_depthwise`` and ``pe_fault`` (unit); ``top_layer_depthwise`` (stride 1 and 2, odd padding, INT8,
       with the residue check on) and ``top_modes_monitor`` (depthwise in all nine precision pairings, one output
       pixel)
   * - Matmul with K = 16, N = 64 at INT8: one of the two skip modes had to read 16 words per word without
       a weight transposer.
     - high
     - One layout per tensor; the broadcast operand always passes the transposer and the streamed operand
       goes to the queues as read.
     - ``top_modes_matmul_w`` (K = 16 and N = 64 in mode W, merged and high-first order, bit-exact, with the
       tile counters checked against the reference model)
   * - INT4 x INT4 with 50% zero activation slices ran at the dense cycle count because rings took one row a
       cycle; INT16 activations in high-first order needed 8 queue words a cycle.
     - medium
     - Rings take two rows a cycle in even and odd banks, queue fill of 8 words a cycle, high-first words
       repacked by slice position, and a monitor that compares estimated cycles.
     - ``pe_rate`` (two rows a cycle into the rings), ``top_modes_int4_sparse`` (INT4 x INT4 with half-zero
       activations below the dense cycle count) and ``top_modes_high_first`` (INT16 x INT8 high-first within
       the specification's bound, 2.23 times merged order measured). The INT4 layer
       was still bound by the row port, which a later row covers
   * - 1x1 conv with K = 64 at INT8 and depthwise 3x3 sent every output through the single-port
       accumulator SRAM, capping them at 50% and 7% of the MAC rate.
     - high
     - Merged-order tiles bypass the SRAM when no tile waits; the budgets state the MACs per output needed for
       full rate.
     - ``acc_bypass`` and ``acc_backpressure`` (bypass and SRAM path with the post-processor stalled), and
       ``top_perf_feed`` (1x1 K = 64 at 92.1% and depthwise 3x3 at 16.2% of the MAC rate, the latter bound
       by its patch fetch)
   * - ReLU speculation with P = -4000, R = 3000 and bias +2000: the group was dropped although the full sum
       gives a positive output, because the accumulator unit had no bias.
     - medium
     - The post-processor forwards each channel's bias and multiplier sign before the top pass ends.
     - ``acc_spec_fixed`` (unit, the accumulator unit's decision: no drop, and a drop at the tie with bias
       +1000) and ``top_spec_review`` (the whole block: output 625 kept, and the tie dropped)
   * - A double-bit error in a word no job uses made every job longer than one scrub sweep fail.
     - high
     - The scrubber reports such a word once and writes it back poisoned; poisoned words are not reported
       again, a client read still fails, a full-word write clears the poison.
     - ``spad_scrub`` (unit); ``top_err_scrub_ded`` (double-bit word while idle reported once and not again,
       and during a job) and ``top_err_poison`` (client read of a poisoned word, full-word write clears it)
   * - Reset with reads outstanding and a write burst half sent: old beats aliased onto reused IDs after
       reset.
     - high
     - ``rst_n`` is the reset of both AXI interfaces and is asserted with the interconnect ports.
     - ``top_reset_mid_traffic`` (memory model port reset with the instance, then a clean job),
       ``top_regs_first_cycle``, ``spad_reset``
   * - Watchdog expiry followed one cycle later by an accumulator double-bit error: ``fault`` followed only
       the first reported code and stayed low.
     - medium
     - Every double-bit or residue detection sets its fault flag at any time.
     - ``regs`` (fault flags from every error port at any time, whatever the job state), ``top_err_scrub_ded``
       (scrubber error while idle), ``top_err_acc_ded``, and ``top_err_watchdog_acc`` (a double-bit error
       one cycle after the watchdog drain starts: the job keeps WATCHDOG, FAULT_STATUS.ACC_DED is set and
       ERR_CODE.LATER counts it)
   * - DMA load of 40-byte rows at a 40-byte pitch: the second partial write to a word read it before the
       first had been written back.
     - medium
     - Each bank compares new accesses with its read-modify-writes in flight and forwards or stalls.
     - ``spad_traffic`` (one and two clients, 40-byte rows at a 40-byte pitch), ``dma_pitch40``
   * - 10 GB/s with 24 reorder slots needs bursts of at least 10.1 beats; 256-byte strided rows give 8.0
       GB/s.
     - medium-low
     - The budget states the condition, and the target is measured on a contiguous transfer.
     - ``dma_bandwidth`` and ``top_perf_dma_read`` (contiguous load with the 300-cycle memory; 256-byte rows
       reported)

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Scratchpad check bits are random after power-up, so the first partial write of a job (a 20-byte row)
       reads an uncorrectable word about 73% of the time and fails the job. Zero-initialized RAM models hide
       it.
     - high
     - After reset the scratchpad writes a zero codeword into every word (2,048 cycles, banks in parallel)
       and holds the scrubber and the first descriptor fetch until STATUS.INIT_DONE.
     - ``spad_init`` (random RAM contents before reset, then partial writes)
   * - Speculation's no-wrap condition ignored the bias: with bias -2,147,483,600 the full sum plus bias
       wraps to a large positive value while the dropped partial gives 0.
     - high
     - The worst-case accumulator magnitude plus ``|bias|`` must be below 2^31 before any drop.
     - ``acc_spec_fixed`` (unit, no drop with bias -2,147,483,600 and a drop with -2,147,480,000) and
       ``top_spec_bias_wrap`` (the INT8 1x1 layer at the top, output 127, and a second channel that drops)
   * - The residue lane used the same popped slice as the multipliers, so a corrupted queue slice or zero
       map bit changed both sides and passed the check.
     - medium
     - The recoder computes every slice's residue apart from the slice and carries it beside it; a skipped
       slice with a nonzero residue is a fault.
     - ``pe_fault`` (zero-marked slice with a nonzero residue), ``acc_residue`` (lane mismatch),
       ``top_err_residue`` (a product forced wrong for one cycle in one PE ends the job with RESIDUE and the
       address of the tile's first output)
   * - The ring head after a failed or aborted job was undefined, so the next doorbell could run the rest of
       the failed job.
     - medium
     - Any failure or abort sets RING_HEAD to the job's tail before FAILED is reported; RING_HEAD is
       readable.
     - ``cmd`` (head after success and failure), and the top-level error tests, which check RING_HEAD, the
       interrupt, the idle units and the registers after every failure and run a clean job after it

Faults found in later work
--------------------------

These faults were found by proofs and tests while the shipped configuration was completed, not by a review.
Each is fixed in the design and the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - All ten client ports use one bank. Nine client read-modify-writes and a scrub read turn urgent in the
       same cycle, the RAM takes three of them in every six cycles, and the round robin passes over an urgent
       read while the write-back slot is taken. A partial write waits 33 cycles against the specification's
       32.
     - high
     - Clients turn urgent after 8 cycles. Urgent ports share one round robin, and a head that needs a read
       holds the bank until the write-back slot frees instead of being skipped.
     - ``make formal`` (``jnp_spad_arb.client``, k-induction at depth 36), ``spad_traffic`` and the bound
       checker's ``a_no_starve``
   * - A tile predicted to drop waits at the end of its top pass while an earlier tile that did not wait is
       still undecided. One walker takes that earlier decision as its own and the other the real one, so
       the streams no longer pair up. A 1x1 INT16 x INT16 mode A layer hung, and a 24-channel layer gave
       wrong outputs.
     - high
     - A walker leaves the wait only when the decision count is exactly one past its own tile.
     - ``top_spec_relu_a`` and ``top_spec_hold``. No test is known to reach a waiting tile behind an
       undecided one now (known issue).
   * - A mode W layer in merged order that holds its weights and has a second channel range. A tile that
       reuses the held weights waits for a scratchpad ready while its walker still shows a fetch, and the
       job hangs. The feed bench's scratchpad model gave ready without a request and hid it.
     - high
     - The weight walker raises its fetch flag only while it walks, and the bench's model gives ready only
       with a request.
     - ``top_modes_types_w``, ``top_modes_switch`` and ``top_random_ring_s1`` to ``_s3``
   * - Held weights make merged mode W so fast that forced high-first order in mode W takes 5.1 times merged
       order.
     - medium
     - In layers without speculation the weight buffer replays a high-first tile's weights for every pass.
     - ``feed_high_first_perf`` (1.94 to 2.64 times) and ``top_modes_high_first``
   * - A layer whose weights do not fit the weight buffer fetches every weight word once per array tile, so
       mode W runs at about half the MAC rate there, while its estimate counts only the skipped slices. The
       automatic choice moved such layers to mode W and slowed them.
     - medium
     - The choice compares mode W at its weight fetch cycles (``F_W`` in the Sparsity monitor section of the
       specification).
     - ``feed_mode_w_perf`` (a layer that fetches its weights stays in mode A), ``monitor_*`` and
       ``top_modes_wgt_sparse``
   * - An abort inside a high-first tile while a word fetch of the sequencer waits for its bank. The item
       queue ahead of the fetch port empties on the flush, so the read is withdrawn before the scratchpad
       takes it, against the scratchpad's request rule.
     - medium
     - The fetch unit keeps a waiting read and its address on offer until it is taken, drops its data,
       and reports idle only after that. The sequencer's drain limit grows from 7 to 39 cycles.
     - ``top_modes_high_first_errors`` (the scratchpad checker), ``jnp_drain.seq`` and ``jnp_cmd.bound``

Review of the later changes
---------------------------

The scratchpad arbitration rule, the mode W fetch floor of the automatic choice, the hold of predicted tiles,
the weight buffer and the registered reset stages were reviewed against the specification and the RTL by a
reviewer who had no part in them. No fault was found in the arbitration logic, the hold, the weight buffer or
the reset stages. The review showed these two.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A 3x3 INT8 layer of 64 to 64 channels with ReLU, SPEC_EN 1 and both fields automatic, half the
       weight slices zero. Super-tile 0 gives c = 4,608, E_W = 2,304 and E_A = 4,140, so F_W = 2,880 and
       super-tile 1 takes mode W. The order rule then compares c/2 with E_W and takes high-first order, whose
       passes fetch the weights again because the layer allows speculation (about 18,400 cycles a
       super-tile against 4,140 in mode A), and the floor of mode W never brings the layer back.
     - medium
     - The automatic order rule takes high-first order only in mode A.
     - ``monitor_choice`` and ``monitor_auto`` (the rule against the bench's own model), and the mode
       counters of every automatic layer against the reference model (``top_modes_*_auto``,
       ``top_spec_*_auto``, ``top_random_ring_*``), and ``top_review_high_first_w`` on the same layer with
       32 to 32 channels, which takes the same branch of the rule.
   * - The architecture notes, the formal proof and the bound checker call 32 cycles the specification's
       client wait, but the specification stated only the scrubber's 18 cycles.
     - low
     - The specification states the bound (Errors and recovery, bank wait).
     - ``make formal`` (``jnp_spad_arb.client``) and ``spad_traffic``

Review of the fetch split, the timing and area changes and the error bound
--------------------------------------------------------------------------

The depthwise fetch on both ports, the item queues of the sequencer, the row buffer in register files, the PE
pipeline without ring read hold, the AR and AW issue into empty registers, the hold entries of the
post-processor and the bound from an error to STATE FAILED were reviewed against the requirements, the
architecture notes and the RTL changes by a reviewer who had no part in them. Cases worked through and found
sound include the shared row port at tile boundaries and at a flush, both write paths of the patch buffer on
one bank, the read-ahead of the row buffer across a flush, the PE multipliers after a cycle without a read,
back-to-back adds into one split accumulator, and the hold entries at a layer end, an error and a pooled
layer. The review showed these faults, none of them a data corruption or a hang.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A memory of 300 cycles latency that accepts W beats at once but returns an R beat every fourth
       cycle. The DMA drains up to 384 open read beats, which then take 1,836 cycles, and STATE reads
       FAILED about 2,238 cycles after the detection, against the stated ``L + 786``.
     - medium
     - The specification states that the bound needs a memory that accepts addresses at once and returns
       the beats of a read burst one a cycle. A slower memory is a known issue.
     - None. The tests' memory returns beats back to back in a drain.
   * - The bound checker allowed a flush of 1,997 cycles, which puts STATE FAILED at 2,003 cycles after the
       detection. Its later limit of 1,994 cycles stopped every simulation behind a memory slower than about
       1,200 cycles, although the drain was legal (a read latency of 2,500 cycles ended ABORTED 2,565 cycles
       after the write, within ``L + 786``).
     - low
     - The checker bounds only what the design controls: every flush ends within the largest unit limit or
       within 396 cycles of the AXI port going quiet.
     - Every ``top_err_*`` test with ``jnp_drain_sva`` bound, ``top_axi_long_latency_abort``
   * - A depthwise 3x3 layer with stride 2. An 8x8 tile reads a 17x17 patch of 289 words, 153 on the word
       port and 145 with the weights on the row port, against 72 cycles of queue fill, so the layer runs at
       about 12% of the INT8 MAC rate and not the quarter the notes give.
     - low
     - The known issues state the stride 2 rate.
     - ``top_review_depthwise_stride2`` measured 9.96% on a 48x48x64 input.
   * - The area notes still called the distribution network's row buffer the largest flop memory outside
       the array, and listed the timing failures that the PE and DMA changes removed.
     - low
     - The area notes are written again from the ``make synth`` run of the changed design.
     - ``make synth``
   * - The notes gave "a scratchpad request must not change while it waits" as the reason an odd patch word
       keeps the row port, but the item queue now sits between the port choice and the scratchpad, and the
       rule holds back a weight word that the notes say goes first.
     - low
     - The notes state the rule as a tie rule for a word the item queue did not take at once.
     - ``feed`` and ``top_perf_feed``
   * - An INT4 x INT4 3x3 layer of 16x8 pixels and 64 to 64 channels in mode A and merged order, with half
       its activation slices zero, took 2,691 cycles, the same as dense. The row port fetched one weight
       word per ring row, as many cycles as the dense PE work, and the weight walker spent a cycle on every
       group of 32 words.
     - medium
     - Each weight group of such a tile is fetched on both ports, the upper 16 words on the word port after
       the tile's activation words, and the transposer takes them through a second write path. The last
       tile of a super-tile stays whole, but in the last super-tile of a layer, so that the word port can
       fetch the next patch.
     - ``top_modes_int4_sparse`` (2,117 against 2,756 dense cycles, every output checked), and ``feed``
       (every precision pairing against direct convolution, with flushes)

Review of the RTL before release
--------------------------------

Before release the RTL was read by two reviewers who had not written it, one on the control side (command
processor, DMA engine, scratchpad, register file, and the error, abort and recovery paths) and one on the data
side (sequencer, recoder, monitor, distribution network, PE array, accumulators and post-processor). They
looked for operations that meet on one state, full queues, an error or abort in every phase, resets in
mid-operation and features simplified against the specification, and each stopped at five faults or at the
end of its time. The control side showed five faults and the data side four. A later test of the AXI4
orders that the top-level memory model had not used, and of register writes that meet the end of a job,
found two more, the last rows. Three of the review's faults are a data
corruption or a hang: a pooled layer that stored wrong outputs, an INT4 layer that hung, and store bursts that
hung against a memory that waits for write data before it takes the address. Every fault has a test that
failed before its fix.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A 3x3 INT8 store layer against an AXI4 memory that raises AWREADY only once it sees WVALID, as
       the AXI4 write rules allow a subordinate to do. The DMA queued a burst's length only at its AW
       handshake, so it never raised WVALID first, and the first store burst hung. ``dma_aw_with_w``
       ended at its cycle watchdog (400,001 cycles). This also broke the AXI4 rule that a manager must
       not wait for AWREADY before raising WVALID.
     - high
     - The length is queued when the AW is issued. W beats may go out from AWVALID on, still in AW
       order. The specification's AXI4 rule, the port models, the DMA checker and the formal write
       model follow.
     - ``dma_aw_with_w`` (a memory mode that takes an address only with its first data beat), the
       other ``dma_*`` tests, the ``jnp_dma`` write, drain, abort and read proofs, and the top-level
       store and error tests
   * - WATCHDOG is written to 500 while a layer has already run 1,500 cycles. The watchdog compared its
       count for equality, so it never expired, and the stuck layer ran on to its end (the job
       succeeded). A limit below the elapsed count would fire only after the 32-bit count wraps, about
       10.7 s at 400 MHz.
     - medium
     - The count saturates and expires at or above the limit. The command processor checker states it
       (``a_watchdog_expires``).
     - ``cmd_watchdog_late``, ``cmd``, ``top_err_watchdog``, ``top_err_watchdog_acc``
   * - An accumulator SRAM word with a double-bit error is decoded in the cycle before flush rises
       (for example just before an abort or watchdog drain). Flush cleared the decoded flag and the
       unit's error report, so FAULT_STATUS.ACC_DED and ``fault`` never rose and ERR_CODE.LATER did not
       count it, while the specification says every detection sets its flag at any time.
     - medium
     - Flush drops only the reads in flight. The decoded flags, the correction count and the report
       carry on, and the unit stays busy until the report has gone out. Its drain limit becomes 3 flush
       cycles in ``jnp_drain_sva`` and the bound proof. ``a_ded_reported`` is added.
     - ``acc_ded_flush``, every ``acc_*`` test, ``top_err_acc_ded``, ``top_err_residue``,
       ``top_err_watchdog_acc``, the ``jnp_cmd`` bound and sequence proofs
   * - SCRUB_INTERVAL is lowered from 20,000 to 50 cycles 200 cycles after a scrub read. The scrubber
       counted down from the old interval, so the next read came 19,800 cycles later, while the
       specification puts reads at most max(SCRUB_INTERVAL, 19) cycles apart.
     - low
     - The wait counts up from the last read and is compared with the interval. It starts full, so the
       first read still goes at INIT_DONE. ``a_scrub_interval`` is added, and the specification states
       the rule.
     - ``spad_scrub_lower``, the other ``spad_*`` tests, ``top_err_scrub_ded``, ``top_err_later``
   * - A descriptor fetch of a job entry returns SLVERR on all eight beats. The job failed with AXI_READ
       and LATER 0, while every further failing R beat of a load counts in LATER.
     - low
     - The fetcher counts the failing beats of each entry and adds those beyond the first to LATER, so
       eight failing beats give 7. The specification states the rule.
     - ``cmd_fetch_error_later`` (failing from beats 0, 3 and 7), ``cmd``
   * - A 1x1 INT8 convolution, 16x4x64 to 16 channels, bias, 2x2 max pooling at stride 1, mode A, merged
       order, input rows 12 to 15 all zero. An output 4 columns wide took blocks of 4 by 16 pixels. The
       PEs of the zero rows drained first, so outputs of the second band of 8 rows reached pooling before
       the first band was complete. Two open windows then shared a buffer slot, and 8 of 23 stored beats
       differed from the reference model with no error raised.
     - high
     - The sequencer never gives a pooled layer blocks narrower than 8 columns, so blocks are at most 8
       rows high. A checker asserts it when the plan is ready, and the specification's rule for the
       block width says so.
     - ``top_pool_narrow``, ``top_pool_int8``, ``top_layer_pool``
   * - Forced high-first order in mode W on an INT16 x INT8 3x3 layer, 8x8x32 to 32, ReLU, SPEC_EN 1, half
       the weight slices zero. The layer holds its weights, but because it allows speculation every tile
       fetched its weights again on every pass. It took 19,084 cycles against 3,885 in merged order,
       4.91 times, above four times merged order.
     - medium
     - In a layer that holds its weights, mode W high-first tiles replay their lower passes from the
       weight buffer even where speculation is allowed. The sequencer never cuts them short or holds
       them for their decision, and their dropped groups drain the partial sums they reach. The layer
       takes 9,995 cycles, 2.57 times merged order.
     - ``top_modes_high_first_spec_w``, ``feed_drop``, ``feed_drop_wait``, ``feed_high_first``,
       ``feed_mode_w``, ``top_spec_relu_w``, ``top_spec_pool_w``, ``top_spec_hold``,
       ``top_modes_high_first``, ``top_modes_types_w``
   * - Validation of a convolution with 3x3 max pooling at stride 1, OUT_W 247 (245 pooled columns), OUT_C
       1,700 (107 groups of 16 channels). The layer needs 10 x 26,215 = 262,150 window entries against
       640. The product was formed in 18 bits and wrapped to 6, so the descriptor was accepted instead of
       failing with DESC_INVALID sub-code 8, and the pooling buffer would have been overrun.
     - medium
     - The slot products are formed in 22 bits. A checker recomputes the rule without a width limit.
     - ``cmd_pool_area``, ``cmd``, ``regs``
   * - INT4 x INT4 3x3 convolution, stride 2, padding 1, 16x16x96 to 32 channels, mode A, merged order. The
       job hung with no interrupt. A split tile sends the upper half of its weight groups on the word port
       only after all its activation words, an unheld patch takes one half of the patch buffer a block,
       and a PE queue holds only four words of a block. The third block waited for the first half, while
       the upper weights that would free it waited behind the third block. A random ring (seed 7002) first
       showed it on a 7x1 stride 2 layer of 76 channels.
     - high
     - The weight groups are split only when the patch is held or the layer has at most two input-channel
       blocks. A checker asserts it.
     - ``top_modes_int4_blocks``, ``top_modes_int4_sparse`` (2,117 cycles), ``feed``, ``feed_perf``,
       ``feed_sparse``, ``top_modes_precision_a``, ``top_layer_precision``
   * - An abort with 24 read bursts open behind a 300-cycle memory that returns a read beat every fourth
       cycle and starts the youngest ready burst first, as the AXI4 rules allow. The oldest burst came in
       1,781 cycles after the ABORT write, and the reorder buffer then dropped its 384 beats one a cycle in
       issue order, so STATE read FAILED after 2,139 cycles, past the specification's 2,000.
     - medium
     - A dropped burst whose beats have all landed leaves the reorder buffer in one cycle. The reorder
       buffer checker and the formal read model drop a burst's range of entries.
     - ``top_axi_drain_youngest_first`` (1,808 cycles), ``top_axi_slow_responses``, ``dma_flush``,
       ``dma_errors``, ``make formal`` (``jnp_dma`` tasks)
   * - A job of one 4x4x16 convolution with ABORT written one or two cycles before the last cycle in
       which STATE reads BUSY. The register file passes an abort to the command processor a cycle after
       the write, and the command processor drops an abort that arrives in or after the cycle in which it
       decides the job succeeded, so the job ended DONE. The specification ignores only an abort written
       in the last BUSY cycle.
     - low
     - The register file ends the job FAILED with ABORTED when an abort was written in an earlier BUSY
       cycle and the job succeeded. RING_HEAD takes the job's RING_TAIL, and ERR_ADDR takes the entry the
       job would fetch next, which the command processor records when the job succeeds.
     - ``top_csr_end_race`` (abort at three, two and one cycles before the last BUSY cycle and in it),
       ``regs``
   * - A mode W 3x3 INT8 convolution, 8x8x10 to 12 channels, SKIP_MODE 2, started after reset. The PEs of
       channels 12 to 15 emit nothing, so their rows of the tile's SRAM region are never written, but the
       readout reads eight channels a half beat and the SRAM checked every bank of it. The random check bits
       of the unwritten words ended the job with ACC_DED, raised ``fault`` and counted corrections, for
       every OUT_C that is not a multiple of 8.
     - high
     - Every SRAM read carries the mask of the lanes that hold outputs through the read pipeline, and only
       those lanes are checked and counted. A checker asserts that every granted read checks a lane.
     - ``top_modes_w_partial_group`` (from random flop and memory contents), ``acc_random_sram``,
       ``top_err_acc_ded``
   * - A job of one elementwise add at ring entry h, LAST set, with RING_TAIL at h + 3 and the fetches of
       entries h + 1 and h + 2 answered 1,500 cycles late. An abort 50 cycles after the layer's last B
       response, or a watchdog expiry in the same wait, gave ERR_ADDR of entry h, which had finished.
     - low
     - Taking the LAST descriptor moves the fetch unit's entry to the one after it, and a layer leaves the
       set of unfinished layers in the cycle its store stage empties.
     - ``top_err_addr_after_last``, ``cmd_after_last``, ``top_csr_end_race``
   * - A matrix multiply of 8x8 pixels, 64 to 64 channels, INT16 activations and INT8 weights, on resident
       data, SKIP_MODE 1. Merged order holds the patch of a super-tile, so its first tile fetches the 512
       activation words once and the other three fetch none, but in high-first order every tile fetched
       them again for each of its four passes. The layer took 9,234 cycles against 1,490, 6.2 times, above
       four times merged order. With the fetch fixed, the same layer with 16 input
       channels still took 4.18 times, because each beat of a high-first tile took eight half-beat
       accesses of the accumulator SRAM (top round written, lower round read and written, then read out).
     - medium
     - A high-first tile of a layer that holds its patch sends its top pass once and a marker for every
       unit of its lower passes, and the patch buffer repacks the held words for each marker. The drain is
       fixed as in the row of the 32x32-pixel matrix multiply below. The layer takes 1.98 times, and 1.63
       with 16 input channels.
     - ``top_modes_high_first_bound``, ``feed_high_first_perf``, ``top_modes_high_first``,
       ``acc_high_first``, ``acc_ded_hf``
   * - A random ring, seed 101: a mode A high-first 1x1 convolution with speculation on, 43 output channels
       and only 4 of 64 pixels inside the output. A direct tile sent the sum that ends the layer while beats
       of PEs outside the output still waited, the next layer's start freed both bias banks, and the
       waiting lower round held its beats for a bank for ever. The job hung.
     - high
     - The lower round of a high-first tile is never held for the speculation unit, whose bias window
       served only the top round, so its beats pass after the layer's end as well.
     - ``top_random_ring_s1``, ``acc_sparse_hf``, ``acc_high_first``
   * - A matrix multiply of 32x32 pixels, 2 to 64 channels, INT16 activations and INT8 weights, on
       resident data, SKIP_MODE 1: 4,346 cycles in merged order and 17,575 in high-first order, 4.04
       times, and 4.15 times at 48x48 pixels. Merged order passed the accumulator SRAM at a beat a cycle,
       while a mode A high-first tile wrote its top round into the SRAM and read it back for every beat of
       its lower round, four half-beat accesses a beat, so a drain-bound layer could not stay within four times merged order.
     - medium
     - At the end of its top pass a PE copies its bank into the other bank, which drains the top round,
       and the lower passes go on adding to the same bank, so the lower round holds the whole sums. The
       top round feeds only the decision and the residue check, and the lower round is routed like a merged
       tile. A dropped group drains the partial sum it has reached, which lies within the bound. The layer
       takes 2.13 times, and 2.17 at 48x48 pixels.
     - ``top_modes_high_first_drain``, ``acc_rate_hf``, ``pe_high_first_copy_wait``, ``pe_spec_*``
   * - The layout of ``jnp_pe_array`` with its 64 PEs as blocks of the PE's own layout. Its single-cycle
       paths across the array (``ring_ok`` through ``row_valid`` and ``ring_room``, the idle reduction, the
       queue words, the drain select and the drain pick) missed by 507 to 1,647 ps of setup at WC after
       clock tree synthesis, and global routing overflowed. The whole-block synthesis met them with its
       wire estimate, and the earlier layouts laid out one PE in place of the array.
     - high
     - The array registers the rows (one copy for each column of eight PEs), ``row_valid``, the decoded
       queue lanes and the speculation decision at its input, and each lane reaches only the eight PEs of
       its column. A PE forms ``ring_room`` from its ring count alone and keeps eight rows free, which
       covers the flop of ``ring_ok`` and the input stage, and it registers its reset and flush at its
       pins. The pick reads registered copies of the drain requests and flags and masks a taken PE for two
       cycles, the drained beat is selected per column and then among the columns in two registered steps
       into an output queue of five entries, and ``pe_idle`` comes from a register behind a register per
       column. The drained beats and their ready get port budgets that fit the array's output queue.
     - ``pe_*``, ``top_array_ring_fill``, ``top_array_drain_stall``, ``top_abort_drain``,
       ``top_array_layer_chain``, ``jnp_pe_credit.prove`` (ring room and held drain requests), and
       ``make pnr PNR_UNITS="jnp_pe jnp_pe_array"``, which passes
