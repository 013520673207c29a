// Sparsity monitor: zero-slice counts and cycle estimates per super-tile, and the mode choice.
module jnp_monitor
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
  import jnp_monitor_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          jnp_ctl_if.monitor    ctl,
          jnp_csr_if.monitor    csr,
          jnp_slice_if.mon      row_mon,
          jnp_slice_if.mon      word_mon,
          jnp_choice_if.monitor choice,
          jnp_stats_if.monitor  stats
);

  localparam int EST_W = 32;
  localparam int DEN_W = 16;  // divisor width after normalization
  localparam int FRACTION_W = 8;  // density in 1/256
  localparam int SCALE_W = EST_W + FRACTION_W + 1;

  // Long sums are split in two, and the carry of the lower part is added to the upper part a
  // cycle later, to keep each adder short. A final carry is settled in the following state.
  localparam int DENSE_LOW_W = COUNT_W / 2;
  localparam int SCALE_LOW_W = (SCALE_W + 1) / 2;
  localparam int SLICES_W = COUNT_W + 6;
  localparam int SLICES_LOW_W = SLICES_W / 2;

  logic flush;
  logic clear;

  assign flush = ctl.flush;
  assign clear = flush || ctl.start;

  // LAYER FACTORS
  // The dense cycles of a super-tile are 32 x T x B x K, or T x K x 32/E for depthwise layers,
  // with T the array tiles of its channels, B the input-channel blocks and K the taps. B x K is
  // formed once per layer, a bit a cycle, and T is applied per super-tile. W x K, with W the
  // weight words of a channel, tells whether mode W holds its weights.
  localparam int TAPS_W = 8;
  localparam int BASE_W = DIM_W + TAPS_W;  // B x K never needs more

  logic              depthwise;
  logic [       2:0] act_log2;
  logic [       2:0] wgt_log2;
  logic [       2:0] group_log2;  // output channels of an array tile
  logic [       2:0] dense_log2;
  logic [ DIM_W-1:0] blocks;
  logic [TAPS_W-1:0] taps;
  logic [ DIM_W-1:0] weight_words;
  logic [BASE_W-1:0] base;  // B x K
  logic [BASE_W-1:0] base_addend;  // B shifted to the tap bit of this step
  logic [BASE_W-1:0] weight_base;  // W x K
  logic [BASE_W-1:0] weight_addend;
  logic [       3:0] base_step;
  logic              base_done;
  logic [       2:0] layer_group_log2;  // registered factors of the estimates
  logic [       2:0] layer_dense_log2;

  always_comb begin
    depthwise    = ctl.cfg.layer_type == LAYER_DWCONV;
    act_log2     = elems_log2(ctl.cfg.act_prec);
    wgt_log2     = elems_log2(ctl.cfg.wgt_prec);
    group_log2   = wgt_log2;
    dense_log2   = 3'd5;
    blocks       = DIM_W'(({1'b0, ctl.cfg.in_c} + (DIM_W + 1)'((1 << act_log2) - 1)) >> act_log2);
    weight_words = DIM_W'(({1'b0, ctl.cfg.in_c} + (DIM_W + 1)'((1 << wgt_log2) - 1)) >> wgt_log2);
    if (depthwise) begin
      group_log2 = act_log2 < wgt_log2 ? act_log2 : wgt_log2;
      dense_log2 = 3'd5 - group_log2;
      blocks     = DIM_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    taps <= TAPS_W'(ctl.cfg.kernel_h) * TAPS_W'(ctl.cfg.kernel_w);
    layer_group_log2 <= group_log2;
    layer_dense_log2 <= dense_log2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      base        <= '0;
      weight_base <= '0;
      base_step   <= '0;
      base_done   <= 1'b0;
    end else if (!base_done) begin
      if (taps[base_step[2:0]]) base <= base + base_addend;
      if (taps[base_step[2:0]]) weight_base <= weight_base + weight_addend;
      base_step <= base_step + 1'b1;
      base_done <= base_step == 4'(TAPS_W - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      base_addend   <= BASE_W'(blocks);
      weight_addend <= BASE_W'(weight_words);
    end else if (!base_done) begin
      base_addend   <= base_addend << 1;
      weight_addend <= weight_addend << 1;
    end
  end

  // FETCH FLOOR OF MODE W
  // A layer whose 64 x W x K weight words fit the weight buffer fetches them once per
  // super-tile, and its row port then carries max(E_a, E_w)/32 words a dense cycle. Otherwise
  // every tile fetches the weights of 64 channels, which takes twice the dense cycles.
  logic       weights_held;
  logic [1:0] floor_shift;  // log2 of 32/max(E_a, E_w)
  logic [1:0] fetch_shift;  // log2 of 32/E_a
  logic [1:0] tiles_shift;  // log2 of 64/E_a
  logic [1:0] lead_shift;  // log2 of 64/E_w

  always_ff @(posedge clk) begin
    weights_held <= weight_base <= BASE_W'(WEIGHT_BANKS * WEIGHT_ROWS / NUM_PE);
    floor_shift  <= 2'(3'd5 - (act_log2 > wgt_log2 ? act_log2 : wgt_log2));
    fetch_shift  <= 2'(3'd5 - act_log2);
    tiles_shift  <= 2'(3'd6 - act_log2);
    lead_shift   <= 2'(3'd6 - wgt_log2);
  end

  // COUNTS PER SUPER-TILE
  // The word port carries the streamed operand and the row port the broadcast one, and the
  // row port also carries the odd patch rows of a split depthwise tile. Each tally counts
  // both operands, and the two are added. Only the first pass of a high-first super-tile is
  // counted, because the later passes send the same words again.
  tally_t               word_head;
  tally_t               row_head;
  logic   [COUNT_W-1:0] act_words;
  logic   [COUNT_W-1:0] act_zeros;
  logic   [COUNT_W-1:0] wgt_words;
  logic   [COUNT_W-1:0] wgt_zeros;
  logic                 word_head_valid;
  logic                 row_head_valid;
  logic                 heads_pop;
  logic                 word_first_pass;
  logic                 row_first_pass;

  // The streamed operand is the word port's own and the other one on the row port.
  function automatic logic first_pass(
      input logic high_first, input logic [1:0] position, input logic streamed_weights,
      input logic [2:0] act_elems_log2, input logic [2:0] wgt_elems_log2);
    return !high_first ||
        position == top_position(streamed_weights ? wgt_elems_log2 : act_elems_log2);
  endfunction

  assign word_first_pass = first_pass(
      word_mon.meta.high_first, word_mon.meta.position, word_mon.meta.operand, act_log2, wgt_log2
  );
  assign row_first_pass = first_pass(
      row_mon.meta.high_first, row_mon.meta.position, !row_mon.meta.operand, act_log2, wgt_log2
  );

  jnp_monitor_tally u_word_tally (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (word_mon.valid && word_mon.ready),
      .count     (word_first_pass),
      .operand   (word_mon.meta.operand),
      .zero_map  (word_mon.word.zero_map),
      .super_end (word_mon.meta.super_end),
      .head_valid(word_head_valid),
      .head_pop  (heads_pop),
      .head      (word_head)
  );

  jnp_monitor_tally u_row_tally (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (row_mon.valid && row_mon.ready),
      .count     (row_first_pass),
      .operand   (row_mon.meta.operand),
      .zero_map  (row_mon.word.zero_map),
      .super_end (row_mon.meta.super_end),
      .head_valid(row_head_valid),
      .head_pop  (heads_pop),
      .head      (row_head)
  );

  // The sums are registered, so the load and the report take them a cycle after the heads. The
  // heads hold from the start of an estimate to its end, and the first load is seven cycles in.
  always_ff @(posedge clk) begin
    act_words <= word_head.act_words + row_head.act_words;
    act_zeros <= word_head.act_zeros + row_head.act_zeros;
    wgt_words <= word_head.wgt_words + row_head.wgt_words;
    wgt_zeros <= word_head.wgt_zeros + row_head.wgt_zeros;
  end

  // CHANNELS OF THE SUPER-TILE
  // Super-tiles step through 64 channels at a time, innermost, so the range of the one being
  // estimated follows from a count that wraps at OUT_C.
  logic [DIM_W-1:0] chunk;
  logic [  DIM_W:0] chunk_left;
  logic [      6:0] chunk_channels;
  logic [      7:0] chunk_tiles;  // eight bits, so that every step of the multiply reads a bit

  assign chunk_left = {1'b0, ctl.cfg.out_c} - {1'b0, chunk};
  assign chunk_channels = chunk_left >= (DIM_W + 1)'(NUM_PE) ? 7'(NUM_PE) : 7'(chunk_left);
  assign chunk_tiles =
      (8'(chunk_channels) + (8'(1) << layer_group_log2) - 1'b1) >> layer_group_log2;

  // ESTIMATES
  // Each mode's estimate is the dense cycle count scaled by the nonzero fraction of the
  // operand it skips. One divider and one multiplier are shared, a bit a cycle.
  typedef enum logic [2:0] {
    EST_IDLE,
    EST_DENSE,
    EST_LOAD,
    EST_SETTLE,
    EST_NORMALIZE,
    EST_DIVIDE,
    EST_SCALE,
    EST_STORE
  } est_state_e;

  est_state_e                      state;
  logic                            second;  // working on the weight estimate
  logic       [       COUNT_W-1:0] dense;
  logic                            dense_carry;  // owed to the upper half of dense
  logic       [       COUNT_W+5:0] numerator;
  logic       [       COUNT_W+5:0] denominator;
  logic       [DEN_W+FRACTION_W:0] remainder;
  logic       [      FRACTION_W:0] density;
  logic       [               3:0] step;
  logic       [       COUNT_W-1:0] dense_addend;  // dense cycles of one tile, shifted per step
  logic       [               7:0] tile_bits;  // chunk_tiles, shifted per step
  logic                            numerator_borrow;  // owed by the upper half of numerator
  logic       [       COUNT_W-1:0] load_words;  // operand of the next load
  logic       [       COUNT_W-1:0] load_zeros;
  logic       [DEN_W+FRACTION_W:0] divisor;  // denominator shifted to the bit of this step
  logic       [       SCALE_W-1:0] product;
  logic                            product_carry;  // owed to the upper part of product
  logic       [       SCALE_W-1:0] scale_addend;  // dense, shifted to the density bit of this step
  logic       [         EST_W-1:0] estimate_act;  // mode A, merged order
  logic       [         EST_W-1:0] estimate_wgt;  // mode W, merged order
  logic       [         EST_W-1:0] scaled_estimate;
  logic                            estimate_start;
  logic                            estimate_end;

  // Both streams finish super-tiles in issue order, so their queue heads belong together.
  // They stay queued until both estimates are stored.
  logic                            pair_waiting;

  assign pair_waiting = word_head_valid && row_head_valid;
  assign estimate_start = state == EST_IDLE && pair_waiting && base_done;
  assign estimate_end = state == EST_STORE && second;
  assign heads_pop = estimate_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state  <= EST_IDLE;
      second <= 1'b0;
    end else begin
      case (state)
        EST_IDLE: if (estimate_start) state <= EST_DENSE;
        EST_DENSE: if (step == 4'd6) state <= EST_LOAD;
        EST_LOAD: state <= EST_SETTLE;
        EST_SETTLE: state <= EST_NORMALIZE;
        EST_NORMALIZE: if (denominator < (COUNT_W + 6)'(1 << DEN_W)) state <= EST_DIVIDE;
        EST_DIVIDE: if (step == '0) state <= EST_SCALE;
        EST_SCALE: if (step == 4'(FRACTION_W)) state <= EST_STORE;
        EST_STORE: begin
          second <= !second;
          state  <= second ? EST_IDLE : EST_LOAD;
        end
        default: state <= EST_IDLE;
      endcase
    end
  end

  // The operand of each load is picked a cycle ahead, in the last dense step for the activations
  // and in the store of the first estimate for the weights.
  logic [SLICES_W-1:0] load_slices;

  assign load_slices = SLICES_W'(load_words) << 5;

  always_ff @(posedge clk) begin
    load_words <= state == EST_STORE ? wgt_words : act_words;
    load_zeros <= state == EST_STORE ? wgt_zeros : act_zeros;
  end

  always_ff @(posedge clk) begin
    case (state)
      EST_IDLE: begin
        dense        <= '0;
        dense_carry  <= 1'b0;
        step         <= '0;
        dense_addend <= COUNT_W'(base) << layer_dense_log2;
        tile_bits    <= chunk_tiles;
      end
      EST_DENSE: begin
        {dense_carry, dense[DENSE_LOW_W-1:0]} <= {1'b0, dense[DENSE_LOW_W-1:0]}
            + {1'b0, tile_bits[0] ? dense_addend[DENSE_LOW_W-1:0] : '0};
        dense[COUNT_W-1:DENSE_LOW_W] <= dense[COUNT_W-1:DENSE_LOW_W]
            + (tile_bits[0] ? dense_addend[COUNT_W-1:DENSE_LOW_W] : '0)
            + (COUNT_W - DENSE_LOW_W)'(dense_carry);
        dense_addend <= dense_addend << 1;
        tile_bits <= tile_bits >> 1;
        step <= step + 1'b1;
      end
      EST_LOAD: begin
        dense[COUNT_W-1:DENSE_LOW_W] <= dense[COUNT_W-1:DENSE_LOW_W]
            + (COUNT_W - DENSE_LOW_W)'(dense_carry);
        dense_carry <= 1'b0;
        denominator <= load_slices;
        {numerator_borrow, numerator[SLICES_LOW_W-1:0]} <= {1'b0, load_slices[SLICES_LOW_W-1:0]}
            - {1'b0, load_zeros[SLICES_LOW_W-1:0]};
        numerator[SLICES_W-1:SLICES_LOW_W] <= load_slices[SLICES_W-1:SLICES_LOW_W]
            - (SLICES_W - SLICES_LOW_W)'(load_zeros[COUNT_W-1:SLICES_LOW_W]);
      end
      EST_SETTLE: begin
        numerator[SLICES_W-1:SLICES_LOW_W] <= numerator[SLICES_W-1:SLICES_LOW_W]
            - (SLICES_W - SLICES_LOW_W)'(numerator_borrow);
        numerator_borrow <= 1'b0;
      end
      EST_NORMALIZE: begin
        if (denominator >= (COUNT_W + 6)'(1 << DEN_W)) begin
          denominator <= denominator >> 1;
          numerator   <= numerator >> 1;
        end else begin
          remainder <= (DEN_W + FRACTION_W + 1)'(numerator) << FRACTION_W;
          divisor <= (DEN_W + FRACTION_W + 1)'(denominator) << FRACTION_W;
          density <= '0;
          step <= 4'(FRACTION_W);
        end
      end
      EST_DIVIDE: begin
        density <= {density[FRACTION_W-1:0], remainder >= divisor};
        if (remainder >= divisor) remainder <= remainder - divisor;
        divisor <= divisor >> 1;
        step <= step - 1'b1;
        if (step == '0) begin
          product <= '0;
          product_carry <= 1'b0;
          scale_addend <= SCALE_W'(dense);
          step <= '0;
        end
      end
      EST_SCALE: begin
        // dense x density, least significant bit first, and the fraction is dropped at the store
        {product_carry, product[SCALE_LOW_W-1:0]} <= {1'b0, product[SCALE_LOW_W-1:0]}
            + {1'b0, density[0] ? scale_addend[SCALE_LOW_W-1:0] : '0};
        product[SCALE_W-1:SCALE_LOW_W] <= product[SCALE_W-1:SCALE_LOW_W]
            + (density[0] ? scale_addend[SCALE_W-1:SCALE_LOW_W] : '0)
            + (SCALE_W - SCALE_LOW_W)'(product_carry);
        scale_addend <= scale_addend << 1;
        density <= density >> 1;
        step <= step + 1'b1;
      end
      EST_STORE: begin
        if (second) estimate_wgt <= scaled_estimate;
        else estimate_act <= scaled_estimate;
      end
      default: ;
    endcase
  end

  // The estimate is twice dense x density / 512, rounded down before the doubling.
  localparam int KEPT_W = EST_W + FRACTION_W - SCALE_LOW_W;

  logic [KEPT_W-1:0] product_upper;

  assign product_upper   = product[EST_W+FRACTION_W-1:SCALE_LOW_W] + KEPT_W'(product_carry);
  assign scaled_estimate = {product_upper, product[SCALE_LOW_W-1:FRACTION_W+1], 1'b0};

  // NEXT CHANNEL RANGE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) chunk <= '0;
    else if (estimate_end)
      chunk <= chunk_left <= (DIM_W + 1)'(NUM_PE) ? '0 : chunk + DIM_W'(NUM_PE);
  end

  // REPORT
  logic               report;
  logic [INDEX_W-1:0] report_index;
  logic [INDEX_W-1:0] next_index;  // super-tiles of the layer reported so far
  logic [COUNT_W-1:0] report_zeros_act;
  logic [COUNT_W-1:0] report_zeros_wgt;

  always_ff @(posedge clk) begin
    if (!rst_n) report <= 1'b0;
    else report <= estimate_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) next_index <= '0;
    else if (estimate_end) next_index <= next_index + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (estimate_end) begin
      report_index <= next_index;
      report_zeros_act <= act_zeros;
      report_zeros_wgt <= wgt_zeros;
    end
  end

  assign stats.monitor_report = report;
  assign stats.monitor_super_tile = report_index;
  assign stats.monitor_zeros_act = report_zeros_act;
  assign stats.monitor_zeros_wgt = report_zeros_wgt;
  assign stats.monitor_estimate_a = estimate_act;
  assign stats.monitor_estimate_w = estimate_wgt;

  // CHOICE
  logic [COUNT_W-1:0] report_dense;
  logic               choice_busy;

  always_ff @(posedge clk) begin
    if (estimate_end) report_dense <= dense;
  end

  jnp_monitor_choice u_choice (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (ctl.start),
      .depthwise     (depthwise),
      .skip_mode     (ctl.cfg.skip_mode),
      .slice_order   (ctl.cfg.slice_order),
      .spec_en       (ctl.cfg.spec_en),
      .act_prec      (ctl.cfg.act_prec),
      .wgt_prec      (ctl.cfg.wgt_prec),
      .margin        (csr.monitor_margin),
      .threshold     (csr.monitor_threshold),
      .report        (report),
      .estimate_act  (estimate_act),
      .estimate_wgt  (estimate_wgt),
      .dense         (report_dense),
      .weights_held  (weights_held),
      .floor_shift   (floor_shift),
      .fetch_shift   (fetch_shift),
      .tiles_shift   (tiles_shift),
      .lead_shift    (lead_shift),
      .super_tile_end(choice.super_tile_end),
      .ready         (choice.ready),
      .valid         (choice.valid),
      .mode_w        (choice.mode_w),
      .high_first    (choice.high_first),
      .busy          (choice_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) ctl.monitor_idle <= 1'b1;
    else ctl.monitor_idle <= state == EST_IDLE && !pair_waiting && !choice_busy && !ctl.start;
  end

endmodule
