// Derives the tile shape and patch geometry of a layer.
module jnp_seq_plan
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    // verilator lint_off UNUSEDSIGNAL
    // The plan needs the shape fields of the layer only.
    input  layer_t     cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic       ready,
    output feed_plan_t plan
);

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_LAYER,
    PLAN_SHAPE,
    PLAN_SIZE,
    PLAN_CHECK,
    PLAN_OFFSETS,
    PLAN_READY
  } plan_state_e;

  plan_state_e                   state;
  logic        [            2:0] candidate;
  logic        [PATCH_DIM_W-1:0] patch_rows;
  logic        [           16:0] patch_size;
  logic        [           15:0] even_size;
  logic        [           15:0] odd_size;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PLAN_IDLE;
    end else if (start) begin
      state <= PLAN_LAYER;
    end else begin
      case (state)
        PLAN_LAYER:   state <= PLAN_SHAPE;
        PLAN_SHAPE:   state <= PLAN_SIZE;
        PLAN_SIZE:    state <= PLAN_CHECK;
        PLAN_CHECK:   state <= patch_size <= 17'(PATCH_WORDS) ? PLAN_OFFSETS : PLAN_SHAPE;
        PLAN_OFFSETS: state <= PLAN_READY;
        default:      state <= state;
      endcase
    end
  end

  assign ready = state == PLAN_READY;

  // LAYER FIELDS
  logic       int4_pair;  // both operands INT4 outside depthwise
  logic [2:0] act_stored_log2;
  logic [2:0] wgt_stored_log2;
  logic [2:0] shared_log2;
  logic       depthwise;

  assign act_stored_log2 = elems_log2(cfg.act_prec);
  assign wgt_stored_log2 = elems_log2(cfg.wgt_prec);
  assign shared_log2 = act_stored_log2 < wgt_stored_log2 ? act_stored_log2 : wgt_stored_log2;
  assign depthwise = cfg.layer_type == LAYER_DWCONV;

  always_ff @(posedge clk) begin
    if (state == PLAN_LAYER) begin
      plan.depthwise <= depthwise;
      plan.stride2 <= cfg.stride == 2'd2;
      plan.taps <= 6'(cfg.kernel_h * cfg.kernel_w);
      plan.act_words <= (cfg.in_c + (DIM_W'(1) << act_stored_log2) - 1) >> act_stored_log2;
      plan.wgt_words <= (cfg.in_c + (DIM_W'(1) << wgt_stored_log2) - 1) >> wgt_stored_log2;

      // An INT4 x INT4 mode A tile needs a weight word per PE cycle of dense work, more than
      // the row port alone delivers once activation slices are skipped.
      int4_pair <= !depthwise && act_stored_log2 == 3'd5 && wgt_stored_log2 == 3'd5;

      // Depthwise lanes pair channel c of both operands, so the narrower operand is
      // sign-extended to the wider precision.
      if (depthwise) begin
        plan.act_prec <= cfg.act_prec > cfg.wgt_prec ? cfg.act_prec : cfg.wgt_prec;
        plan.wgt_prec <= cfg.act_prec > cfg.wgt_prec ? cfg.act_prec : cfg.wgt_prec;
        plan.act_widen <= 2'(act_stored_log2 - shared_log2);
        plan.wgt_widen <= 2'(wgt_stored_log2 - shared_log2);
        plan.act_elems_log2 <= shared_log2;
        plan.wgt_elems_log2 <= shared_log2;
        plan.subgroups_log2 <= 2'd0;
        plan.split_log2 <= 2'd0;
        plan.blocks <= DIM_W'(1);  // a depthwise tile walks the one block of its channels
        plan.channels <= cfg.in_c;
      end else begin
        plan.act_prec <= cfg.act_prec;
        plan.wgt_prec <= cfg.wgt_prec;
        plan.act_widen <= 2'd0;
        plan.wgt_widen <= 2'd0;
        plan.act_elems_log2 <= act_stored_log2;
        plan.wgt_elems_log2 <= wgt_stored_log2;
        plan.subgroups_log2 <= act_stored_log2 > wgt_stored_log2 ?
            2'(act_stored_log2 - wgt_stored_log2) : 2'd0;
        plan.split_log2 <= wgt_stored_log2 > act_stored_log2 ?
            2'(wgt_stored_log2 - act_stored_log2) : 2'd0;
        plan.blocks <= (cfg.in_c + (DIM_W'(1) << act_stored_log2) - 1) >> act_stored_log2;
        plan.channels <= cfg.out_c;
      end
    end
  end

  // SHAPE CANDIDATES
  // Start from 8x8, widen for a short output, narrow for a thin one, and step back
  // toward 8x8 while the patch does not fit one half of the buffer.
  logic [2:0] width_span;
  logic [2:0] height_span;
  logic [2:0] preferred;
  logic       pooled;

  assign width_span  = span_log2(cfg.out_w);
  assign height_span = span_log2(cfg.out_h);
  assign pooled      = cfg.pool_mode != POOL_NONE;

  // A pooled layer keeps blocks of 8 rows or fewer, because the pooling stage holds open
  // windows for one band of 8 output rows and the PEs of a taller block drain out of row order.
  always_comb begin
    preferred = 3'd6 - height_span > 3'd3 ? 3'd6 - height_span : 3'd3;
    if (width_span < preferred && !pooled) preferred = width_span;
  end

  always_ff @(posedge clk) begin
    if (state == PLAN_LAYER) candidate <= preferred;
    else if (state == PLAN_CHECK && patch_size > 17'(PATCH_WORDS)) begin
      candidate <= candidate > 3'd3 ? candidate - 3'd1 : candidate + 3'd1;
    end
  end

  // PATCH SIZE OF A CANDIDATE
  logic [PATCH_DIM_W-1:0] tile_rows;
  logic [PATCH_DIM_W-1:0] tile_cols;
  logic [PATCH_DIM_W-1:0] rows;
  logic [PATCH_DIM_W-1:0] cols;
  logic [PATCH_DIM_W-1:0] cols_even;

  assign tile_rows = PATCH_DIM_W'(NUM_PE >> candidate);
  assign tile_cols = PATCH_DIM_W'(1) << candidate;
  assign rows = ((tile_rows - 1'b1) << plan.stride2) + PATCH_DIM_W'(cfg.kernel_h);
  assign cols = ((tile_cols - 1'b1) << plan.stride2) + PATCH_DIM_W'(cfg.kernel_w);
  assign cols_even = plan.stride2 ? (cols + 1'b1) >> 1 : cols;

  always_ff @(posedge clk) begin
    if (state == PLAN_SHAPE) begin
      plan.width_log2 <= candidate;
      patch_rows <= rows;
      plan.rows_even <= plan.stride2 ? (rows + 1'b1) >> 1 : rows;
      plan.rows_odd <= plan.stride2 ? rows >> 1 : '0;
      plan.cols_even <= cols_even;
      plan.cols_odd <= plan.stride2 ? cols >> 1 : '0;
      // Below eight columns a fill group spans several tile rows, and a pitch congruent
      // to the tile width keeps its eight words in eight different banks.
      plan.pitch <= candidate >= 3'd3 ? cols_even
          : cols_even + ((tile_cols - cols_even) & PATCH_DIM_W'(PATCH_BANKS - 1));
    end
    if (state == PLAN_SIZE) begin
      patch_size <= 17'(patch_rows * plan.pitch) << plan.stride2;
      even_size  <= plan.rows_even * plan.pitch;
      odd_size   <= plan.rows_odd * plan.pitch;
    end
  end

  // BLOCKS IN ONE HALF
  // The patches of all blocks fit one half of the buffer. Both factors saturate just above
  // PATCH_WORDS, which leaves a 10 by 10-bit product, and the compare is registered in the check
  // state, so the offsets take it from a flop.
  localparam int FIT_W = $clog2(PATCH_WORDS) + 1;
  localparam logic [FIT_W-1:0] FIT_OVER = FIT_W'(PATCH_WORDS + 1);

  logic [FIT_W-1:0] size_bound;
  logic [FIT_W-1:0] blocks_bound;
  logic             blocks_fit;

  assign size_bound   = patch_size > 17'(PATCH_WORDS) ? FIT_OVER : FIT_W'(patch_size);
  assign blocks_bound = plan.blocks > DIM_W'(PATCH_WORDS) ? FIT_OVER : FIT_W'(plan.blocks);

  always_ff @(posedge clk) begin
    if (state == PLAN_CHECK) begin
      blocks_fit <= (2 * FIT_W)'(size_bound) * (2 * FIT_W)'(blocks_bound) <=
          (2 * FIT_W)'(PATCH_WORDS);
    end
  end

  // OFFSETS OF THE CHOSEN SHAPE
  always_ff @(posedge clk) begin
    if (state == PLAN_OFFSETS) begin
      plan.hold <= !plan.depthwise && blocks_fit;
      plan.block_words <= PATCH_ADDR_W'(patch_size);
      // A split tile sends the upper lanes of its weights after all of its activation words, and
      // a PE takes only a few of those words before the weights come. Every block of the tile must
      // therefore find a place in the patch buffer, which holds a held patch or two blocks.
      plan.split_weights <= int4_pair && (blocks_fit || plan.blocks <= DIM_W'(2));
      plan.hold_weights <= !plan.depthwise
          && 32'(plan.wgt_words) * 32'(plan.taps) * 32'(NUM_PE) <= 32'(WEIGHT_BANKS * WEIGHT_ROWS);
      plan.hold_passes <= !plan.depthwise
          && 32'(plan.wgt_words) * 32'(plan.taps) * 32'(NUM_PE) <= 32'(WEIGHT_BANKS * WEIGHT_ROWS);
      plan.weight_rows <= (WEIGHT_ROW_W + 1)'(32'(plan.wgt_words) * 32'(plan.taps)
          * 32'(NUM_PE / WEIGHT_BANKS));
      plan.pixel_rows_log2 <= plan.act_elems_log2 > plan.width_log2 ?
          plan.act_elems_log2 - plan.width_log2 : 3'd0;
      plan.pixel_cols_log2 <= plan.act_elems_log2 > plan.width_log2 ?
          plan.width_log2 : plan.act_elems_log2;
      plan.plane_base[0] <= '0;
      plan.plane_base[1] <= PATCH_ADDR_W'(even_size);
      plan.plane_base[2] <= PATCH_ADDR_W'(even_size << 1);
      plan.plane_base[3] <= PATCH_ADDR_W'((even_size << 1) + odd_size);
      for (int i = 0; i < PATCH_BANKS; i++) begin
        logic [PATCH_ADDR_W-1:0] lane_row;
        logic [PATCH_ADDR_W-1:0] group_row;
        logic [PATCH_ADDR_W-1:0] column_mask;
        column_mask = (PATCH_ADDR_W'(1) << plan.width_log2) - 1'b1;
        lane_row = PATCH_ADDR_W'(i) >> plan.width_log2;
        group_row = PATCH_ADDR_W'(8 * i) >> plan.width_log2;
        plan.lane_offset[i] <= PATCH_ADDR_W'(lane_row * plan.pitch)
            + (PATCH_ADDR_W'(i) & column_mask);
        plan.group_offset[i] <= PATCH_ADDR_W'(group_row * plan.pitch)
            + (PATCH_ADDR_W'(8 * i) & column_mask);
      end
    end
  end

endmodule
