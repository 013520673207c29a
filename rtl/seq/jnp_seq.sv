// Loop sequencer: plans the tiles of a layer and streams their operand words.
module jnp_seq
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          jnp_ctl_if.seq     ctl,
          jnp_stats_if.seq   stats,
          jnp_choice_if.seq  choice,
    // verilator lint_off VARHIDDEN
    // The port keeps the name of the top level although jnp_pkg has a function of that name.
          jnp_spad_if.client spad_row,
    // verilator lint_on VARHIDDEN
          jnp_spad_if.client spad_word,
          jnp_word_if.src    row_out,
          jnp_word_if.src    word_out,
          jnp_tile_if.seq    tile,
          jnp_spec_if.seq    spec
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_PLAN,
    SEQ_TILES
  } seq_state_e;

  seq_state_e state;
  feed_plan_t plan;
  logic       plan_ready;
  logic       flush;

  assign flush = ctl.flush;

  jnp_seq_plan u_plan (
      .clk  (clk),
      .rst_n(rst_n),
      .start(ctl.start),
      .cfg  (ctl.cfg),
      .ready(plan_ready),
      .plan (plan)
  );

  // TILE LOOPS
  logic [    DIM_W-1:0] y0;
  logic [    DIM_W-1:0] x0;
  logic [    DIM_W-1:0] chunk;  // first channel of the super-tile
  logic [    DIM_W-1:0] c0;
  logic [          3:0] super_id;
  logic                 chunk_open;  // the choice for this super-tile was taken
  logic                 chunk_mode_w;
  logic                 chunk_high_first;
  logic [          5:0] pixel_tile;  // mode W tile within the pixel block
  logic [    DIM_W-1:0] pixel_y;  // its offset from the block origin
  logic [    DIM_W-1:0] pixel_x;
  logic [          1:0] order;
  logic [SPEC_ID_W-1:0] spec_issued;
  logic [SPEC_ID_W-1:0] spec_decided;

  logic [    DIM_W-1:0] group;
  logic [    DIM_W-1:0] tile_height;
  logic [    DIM_W-1:0] tile_width;
  logic                 last_in_chunk;
  logic                 last_chunk;
  logic                 last_col;
  logic                 last_row;
  logic                 act_full;
  logic                 wgt_full;
  logic                 upper_full;
  logic                 emit;
  logic                 mode_w;
  logic                 high_first;
  logic                 last_pixel_tile;
  logic [    DIM_W-1:0] pixel_rows;
  logic [    DIM_W-1:0] pixel_cols;

  assign group = DIM_W'(1) << plan.wgt_elems_log2;
  assign pixel_rows = DIM_W'(1) << plan.pixel_rows_log2;
  assign pixel_cols = DIM_W'(1) << plan.pixel_cols_log2;
  assign last_pixel_tile = pixel_tile == 6'((NUM_PE >> plan.act_elems_log2) - 1);
  assign tile_height = DIM_W'(NUM_PE) >> plan.width_log2;
  assign tile_width = DIM_W'(1) << plan.width_log2;
  assign last_chunk = chunk + DIM_W'(NUM_PE) >= plan.channels;
  assign last_in_chunk = mode_w ? last_pixel_tile
      : c0 + group >= plan.channels || c0 + group == chunk + DIM_W'(NUM_PE);
  assign last_col = x0 + tile_width >= ctl.cfg.out_w;
  assign last_row = y0 + tile_height >= ctl.cfg.out_h;

  // The choice is taken at the first tile of every super-tile. Depthwise layers always run
  // in mode A and merged order, and a streamed operand of one slice has a single pass.
  logic offered_sliced;

  assign mode_w = chunk_open ? chunk_mode_w : choice.mode_w && !plan.depthwise;
  assign offered_sliced = top_position(
      choice.mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
  ) != '0;
  assign high_first = chunk_open ? chunk_high_first
      : choice.high_first && !plan.depthwise && offered_sliced;

  // SUPER-TILE PACE
  // The monitor estimates a super-tile in about 52 cycles and queues four, so a super-tile
  // starts at most every SUPER_MIN_CYCLES. Only a split depthwise patch of one tile a
  // super-tile streams faster than that.
  localparam int SUPER_MIN_CYCLES = 64;
  localparam int AGE_W = $clog2(SUPER_MIN_CYCLES + 1);

  logic [AGE_W-1:0] super_age;
  logic             paced;

  assign paced = chunk_open || super_age == AGE_W'(SUPER_MIN_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == SEQ_PLAN) super_age <= AGE_W'(SUPER_MIN_CYCLES);
    else if (emit && !chunk_open) super_age <= '0;
    else if (super_age != AGE_W'(SUPER_MIN_CYCLES)) super_age <= super_age + 1'b1;
  end

  assign emit = state == SEQ_TILES && !act_full && !wgt_full && !upper_full
      && (!tile.valid || tile.ready)
      && (chunk_open || choice.valid) && paced && !flush;
  assign choice.ready = state == SEQ_TILES && !chunk_open && choice.valid && emit;
  assign choice.super_tile_end = emit && last_in_chunk;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= SEQ_IDLE;
      chunk_open <= 1'b0;
      chunk_mode_w <= 1'b0;
      chunk_high_first <= 1'b0;
    end else begin
      case (state)
        SEQ_IDLE: begin
          if (ctl.start && ctl.cfg.layer_type != LAYER_ELTWISE) state <= SEQ_PLAN;
        end
        SEQ_PLAN: if (plan_ready) state <= SEQ_TILES;
        SEQ_TILES: begin
          if (emit) begin
            chunk_open <= !last_in_chunk;
            chunk_mode_w <= mode_w;
            chunk_high_first <= high_first;
            if (last_in_chunk && last_chunk && last_col && last_row) state <= SEQ_IDLE;
          end
        end
        default:  state <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == SEQ_PLAN) begin
      y0 <= '0;
      x0 <= '0;
      chunk <= '0;
      c0 <= '0;
      super_id <= '0;
      pixel_tile <= '0;
      pixel_y <= '0;
      pixel_x <= '0;
      order <= '0;
    end else if (emit) begin
      order <= order + 1'b1;
      if (!last_in_chunk) begin
        if (!mode_w) begin
          c0 <= c0 + group;
        end else begin
          pixel_tile <= pixel_tile + 1'b1;
          if (pixel_x + pixel_cols == tile_width) begin
            pixel_x <= '0;
            pixel_y <= pixel_y + pixel_rows;
          end else begin
            pixel_x <= pixel_x + pixel_cols;
          end
        end
      end else begin
        super_id <= super_id + 1'b1;
        pixel_tile <= '0;
        pixel_y <= '0;
        pixel_x <= '0;
        if (!last_chunk) begin
          chunk <= chunk + DIM_W'(NUM_PE);
          c0 <= chunk + DIM_W'(NUM_PE);
        end else begin
          chunk <= '0;
          c0 <= '0;
          if (!last_col) begin
            x0 <= x0 + tile_width;
          end else begin
            x0 <= '0;
            y0 <= y0 + tile_height;
          end
        end
      end
    end
  end

  // DROP PREDICTION
  // A high-first tile of a layer that allows speculation is predicted to drop when the
  // latest decision of the layer dropped its tile. Before the first decision of a layer only
  // tiles with long lower passes are, because a wrong wait costs about as much as a short
  // one saves. The prediction is taken at issue, so both walkers see the same one.
  logic spec_allowed;
  logic layer_decided;
  logic latest_dropped;
  logic predict_drop;
  logic predict_tile;
  logic eager;  // a tile of the layer would hold before any decision

  assign spec_allowed = (ctl.cfg.layer_type == LAYER_CONV || ctl.cfg.layer_type == LAYER_MATMUL)
      && ctl.cfg.spec_en && !ctl.cfg.table_en
      && (ctl.cfg.relu_en || ctl.cfg.pool_mode == POOL_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == SEQ_PLAN) layer_decided <= 1'b0;
    else if (spec.drop_valid) layer_decided <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (spec.drop_valid) latest_dropped <= spec.tile_dropped;
  end

  assign predict_drop = layer_decided ? latest_dropped : eager;

  // A mode A tile takes the latest decision on a mode A tile of the same channel slot
  // (c0 mod 64 in steps of 8) instead, once there is one, because the channels' biases decide
  // most drops. The latest decision of the layer is about two tiles old at issue, which never
  // matches a layer whose drops repeat with the four tiles of a super-tile. The slot of every
  // undecided tile is kept by its issue count, and the decision count reads it back.
  localparam int SLOTS = NUM_PE / 8;
  localparam int SLOT_W = $clog2(SLOTS);

  logic [SLOT_W-1:0] issue_slot;
  logic [SLOT_W-1:0] tile_slot    [2**SPEC_ID_W];
  logic              tile_keyed   [2**SPEC_ID_W];  // a mode A tile
  logic [ SLOTS-1:0] slot_decided;
  logic [ SLOTS-1:0] slot_dropped;

  assign issue_slot = c0[SLOT_W+2:3];
  assign predict_tile = !mode_w && slot_decided[issue_slot] ? slot_dropped[issue_slot]
      : predict_drop;

  always_ff @(posedge clk) begin
    if (emit && high_first) begin
      tile_slot[spec_issued]  <= issue_slot;
      tile_keyed[spec_issued] <= !mode_w;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == SEQ_PLAN) slot_decided <= '0;
    else if (spec.drop_valid && tile_keyed[spec_decided])
      slot_decided[tile_slot[spec_decided]] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (spec.drop_valid && tile_keyed[spec_decided]) begin
      slot_dropped[tile_slot[spec_decided]] <= spec.tile_dropped;
    end
  end

  // A held tile idles the array for the drain of its top round and the decision, about 110
  // cycles, and a dropped one still sends the last block of its final pass. So only tiles
  // whose other lower-pass units take at least HOLD_MIN_CYCLES dense cycles hold, and before
  // the first decision at least HOLD_EAGER_CYCLES. A unit (a block in mode A, a weight word in
  // mode W) takes 32 / N dense cycles a tap, and a tile of U units a pass has U (N - 1) - 1 of
  // them, so that count times the taps is compared with thresholds per slice count. Every
  // threshold is below 128, so the counts saturate at 127 and the multiply is 7 by 6 bits.
  // The plan fields settle in its first state, and the three stages here are done well before
  // it is ready.
  localparam int HOLD_MIN_CYCLES = 128;
  localparam int HOLD_EAGER_CYCLES = 512;
  localparam int HOLD_FACTOR_W = 7;
  localparam int HOLD_PRODUCT_W = HOLD_FACTOR_W + 6;

  logic [ HOLD_FACTOR_W-1:0] skipped_a;  // units a dropped tile leaves out
  logic [ HOLD_FACTOR_W-1:0] skipped_w;
  logic [HOLD_PRODUCT_W-1:0] skipped_taps_a;
  logic [HOLD_PRODUCT_W-1:0] skipped_taps_w;
  logic                      worth_a;
  logic                      worth_w;
  logic                      eager_a;
  logic                      eager_w;

  function automatic logic [HOLD_FACTOR_W-1:0] skipped_units(input logic [DIM_W-1:0] unit_count,
                                                             input logic [2:0] streamed_elems_log2);
    logic [DIM_W+1:0] count;
    count = top_position(streamed_elems_log2) == 2'd3 ?
        3 * (DIM_W + 2)'(unit_count) - 1'b1 : (DIM_W + 2)'(unit_count) - 1'b1;
    return count > (DIM_W + 2)'(2 ** HOLD_FACTOR_W - 1) ? '1 : HOLD_FACTOR_W'(count);
  endfunction

  // Dense cycles are 8 a step with four slice positions and 16 with two.
  function automatic logic skipped_at_least(input logic [HOLD_PRODUCT_W-1:0] skipped_taps,
                                            input logic [2:0] streamed_elems_log2,
                                            input int cycles);
    logic [HOLD_PRODUCT_W-1:0] threshold;
    threshold = top_position(streamed_elems_log2) == 2'd3 ? HOLD_PRODUCT_W'((cycles + 7) / 8) :
        HOLD_PRODUCT_W'((cycles + 15) / 16);
    return skipped_taps >= threshold;
  endfunction

  always_ff @(posedge clk) begin
    skipped_a <= skipped_units(plan.blocks, plan.act_elems_log2);
    skipped_w <= skipped_units(plan.wgt_words, plan.wgt_elems_log2);
    skipped_taps_a <= skipped_a * plan.taps;
    skipped_taps_w <= skipped_w * plan.taps;
    worth_a <= skipped_at_least(skipped_taps_a, plan.act_elems_log2, HOLD_MIN_CYCLES);
    worth_w <= skipped_at_least(skipped_taps_w, plan.wgt_elems_log2, HOLD_MIN_CYCLES);
    eager_a <= skipped_at_least(skipped_taps_a, plan.act_elems_log2, HOLD_EAGER_CYCLES);
    eager_w <= skipped_at_least(skipped_taps_w, plan.wgt_elems_log2, HOLD_EAGER_CYCLES);
  end

  assign eager = mode_w ? eager_w : eager_a;

  // TILE RECORDS
  tile_rec_t record;
  logic      act_valid;
  logic      act_pop;
  tile_rec_t act_tile;
  logic      wgt_valid;
  logic      wgt_pop;
  tile_rec_t wgt_tile;
  logic      upper_valid;
  logic      upper_pop;
  tile_rec_t upper_tile;

  always_comb begin
    record.mode_w = mode_w;
    record.high_first = high_first;
    record.y0 = mode_w ? y0 + pixel_y : y0;
    record.x0 = mode_w ? x0 + pixel_x : x0;
    record.c0 = c0;
    record.super_id = super_id;
    record.new_block = c0 == '0 && pixel_tile == '0;
    record.super_first = mode_w ? pixel_tile == '0 : c0 == chunk;
    record.super_last = last_in_chunk;
    record.final_super = last_chunk && last_col && last_row;
    record.order = order;
    record.spec_id = spec_issued;
    record.hold_lower = spec_allowed && high_first && predict_tile &&
        (mode_w ? worth_w && !plan.hold_passes : worth_a);
  end

  jnp_seq_queue u_act_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .push    (emit),
      .push_rec(record),
      .full    (act_full),
      .valid   (act_valid),
      .pop     (act_pop),
      .head    (act_tile)
  );

  jnp_seq_queue u_wgt_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .push    (emit),
      .push_rec(record),
      .full    (wgt_full),
      .valid   (wgt_valid),
      .pop     (wgt_pop),
      .head    (wgt_tile)
  );

  jnp_seq_queue u_upper_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .push    (emit),
      .push_rec(record),
      .full    (upper_full),
      .valid   (upper_valid),
      .pop     (upper_pop),
      .head    (upper_tile)
  );

  // EARLY TILE END
  // The decisions arrive once per high-first tile in issue order, so counting them names the
  // tile. A dropped tile is cut only while both walkers are still on it, and never when the
  // weight buffer replays its lower passes, because a replay sends every pass. Reset and flush
  // clear both counts, and they are equal at every job start because every tile is decided.
  logic              act_on_tile;
  logic              wgt_on_tile;
  logic              cut_match;
  logic              cut_start;
  logic              act_cut;
  logic              wgt_cut;
  logic [UNIT_W-1:0] act_unit;
  logic [UNIT_W-1:0] wgt_unit;
  logic [UNIT_W-1:0] cut_unit;
  logic [UNIT_W-1:0] cut_target;
  logic              act_walk_idle;
  logic              wgt_walk_idle;
  logic              act_decided;
  logic              wgt_decided;
  logic              act_waiting;
  logic              wgt_waiting;

  assign act_on_tile = act_valid && !act_walk_idle && act_tile.high_first
      && act_tile.spec_id == spec_decided;
  assign wgt_on_tile = wgt_valid && !wgt_walk_idle && wgt_tile.high_first
      && wgt_tile.spec_id == spec_decided;
  assign cut_match = spec.drop_valid && spec.tile_dropped && act_on_tile && wgt_on_tile
      && !act_pop && !wgt_pop && !act_tile.hold_lower && !(act_tile.mode_w && plan.hold_passes);

  // A tile that holds its lower passes is ended by the walkers themselves at its top pass
  // end. An earlier tile that did not hold may still be undecided when a walker gets there,
  // so the walker waits until the count has passed exactly its own tile. No later tile can
  // finish its top pass while either walker waits, so the latest decision is then its own.
  assign act_decided = spec_decided == act_tile.spec_id + 1'b1;
  assign wgt_decided = spec_decided == wgt_tile.spec_id + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      spec_issued  <= '0;
      spec_decided <= '0;
      cut_start    <= 1'b0;
      act_cut      <= 1'b0;
      wgt_cut      <= 1'b0;
    end else begin
      if (emit && high_first) spec_issued <= spec_issued + 1'b1;
      if (spec.drop_valid) spec_decided <= spec_decided + 1'b1;
      cut_start <= cut_match;
      if (cut_match) act_cut <= 1'b1;
      else if (act_pop) act_cut <= 1'b0;
      if (cut_match) wgt_cut <= 1'b1;
      else if (wgt_pop) wgt_cut <= 1'b0;
    end
  end

  // The walker that is further on sets the target in the cycle after the decision, and the
  // other one catches up to it.
  always_ff @(posedge clk) begin
    if (cut_start) cut_unit <= cut_target;
  end

  assign cut_target = !cut_start ? cut_unit : act_unit > wgt_unit ? act_unit : wgt_unit;

  // TILE DESCRIPTORS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) tile.valid <= 1'b0;
    else if (emit) tile.valid <= 1'b1;
    else if (tile.ready) tile.valid <= 1'b0;
  end

  // A mode W tile gives PE p output channel c0 + p, and its active bits mark the channels
  // of the layer. The channels left from c0 are subtracted once and decoded as a thermometer,
  // which keeps 64 adds and compares off the path from c0.
  localparam int PE_COUNT_W = $clog2(NUM_PE + 1);

  logic [     DIM_W-1:0] channels_left;
  logic [PE_COUNT_W-1:0] active_channels;
  logic [    NUM_PE-1:0] channel_mask;

  assign channels_left = c0 < plan.channels ? plan.channels - c0 : '0;
  assign active_channels = channels_left > DIM_W'(NUM_PE) ? PE_COUNT_W'(NUM_PE) :
      PE_COUNT_W'(channels_left);

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) channel_mask[p] = PE_COUNT_W'(p) < active_channels;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tile.tile.mode_w <= mode_w;
      tile.tile.high_first <= high_first;
      tile.tile.layer_last <= last_in_chunk && last_chunk && last_col && last_row;
      tile.tile.y0 <= record.y0;
      tile.tile.x0 <= record.x0;
      tile.tile.width_log2 <= plan.width_log2;
      tile.tile.pixels <= mode_w ? 7'(1 << plan.act_elems_log2) : 7'(NUM_PE);
      tile.tile.c0 <= c0;
      tile.tile.channels <= mode_w ? 7'(NUM_PE) : 7'(group);
      tile.tile.pe_active <= mode_w ? channel_mask : pixel_mask(
          plan.width_log2, clip_left(ctl.cfg.out_h, y0), clip_left(ctl.cfg.out_w, x0)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats.tile_mode_a <= 1'b0;
      stats.tile_mode_w <= 1'b0;
      stats.tile_merged <= 1'b0;
      stats.tile_high_first <= 1'b0;
    end else begin
      stats.tile_mode_a <= emit && !mode_w;
      stats.tile_mode_w <= emit && mode_w;
      stats.tile_merged <= emit && !high_first;
      stats.tile_high_first <= emit && high_first;
    end
  end

  // WALKERS
  logic       act_item_valid;
  logic       act_item_ready;
  feed_item_t act_item;
  logic       act_odd_valid;
  logic       act_odd_ready;
  feed_item_t act_odd;
  logic       wgt_item_valid;
  logic       wgt_item_ready;
  feed_item_t wgt_item;
  logic       upper_item_valid;
  logic       upper_item_ready;
  feed_item_t upper_item;
  logic       upper_walk_idle;

  jnp_seq_act u_act (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cfg       (ctl.cfg),
      .plan      (plan),
      .tile_valid(act_valid),
      .tile_pop  (act_pop),
      .tile      (act_tile),
      .item_valid(act_item_valid),
      .item_ready(act_item_ready),
      .item      (act_item),
      .odd_valid (act_odd_valid),
      .odd_ready (act_odd_ready),
      .odd       (act_odd),
      .cut       (act_cut),
      .cut_target(cut_target),
      .unit      (act_unit),
      .decided   (act_decided),
      .dropped   (latest_dropped),
      .waiting   (act_waiting),
      .idle      (act_walk_idle)
  );

  jnp_seq_wgt u_wgt (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cfg       (ctl.cfg),
      .plan      (plan),
      .tile_valid(wgt_valid),
      .tile_pop  (wgt_pop),
      .tile      (wgt_tile),
      .item_valid(wgt_item_valid),
      .item_ready(wgt_item_ready),
      .item      (wgt_item),
      .cut       (wgt_cut),
      .cut_target(cut_target),
      .unit      (wgt_unit),
      .decided   (wgt_decided),
      .dropped   (latest_dropped),
      .waiting   (wgt_waiting),
      .idle      (wgt_walk_idle)
  );

  jnp_seq_wgt #(
      .UPPER(1'b1)
  ) u_wgt_upper (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .cfg       (ctl.cfg),
      .plan      (plan),
      .tile_valid(upper_valid),
      .tile_pop  (upper_pop),
      .tile      (upper_tile),
      .item_valid(upper_item_valid),
      .item_ready(upper_item_ready),
      .item      (upper_item),
      .cut       (1'b0),
      .cut_target('0),
      .unit      (),
      .decided   (1'b0),
      .dropped   (1'b0),
      .waiting   (),
      .idle      (upper_walk_idle)
  );

  // PATH SELECT
  // The broadcast path (row port) carries the weights of a mode A tile and the activations
  // of a mode W tile, the streamed path (word port) the other operand. Each path serves
  // tiles in issue order, so a walker is connected only when its tile is the next one of
  // that path.
  logic [1:0] row_next;
  logic [1:0] word_next;
  logic       row_from_act;
  logic       row_from_wgt;
  logic       row_from_odd;
  logic       word_from_act;
  logic       word_from_wgt;
  logic       word_from_upper;
  logic       upper_owed;  // the activation words of a split tile have been sent
  logic       act_split;
  logic       upper_split;
  logic       row_item_ready;
  logic       word_item_ready;
  logic       split;

  assign split = split_patch(plan.depthwise, plan.rows_even);
  assign row_from_act = act_valid && act_tile.mode_w && act_tile.order == row_next;
  assign row_from_wgt = wgt_valid && !wgt_tile.mode_w && wgt_tile.order == row_next;
  assign row_from_odd = act_valid && !act_tile.mode_w && split && act_tile.order == row_next;
  // SPLIT WEIGHT GROUPS
  // The upper lanes of a split tile's weight groups follow its activation words on the word
  // port, so no weight word that waits for ring room can hold back a patch word of its own
  // tile, and the port's words of one super-tile stay ahead of the next one's. The word
  // port's super-tile then ends with the weights when the patch is held.
  assign act_split = split_groups(plan, act_tile);
  assign upper_split = split_groups(plan, upper_tile);
  assign word_from_upper = upper_valid && upper_split && upper_owed;
  assign word_from_act = act_valid && !act_tile.mode_w && act_tile.order == word_next
      && !upper_owed;
  assign word_from_wgt = wgt_valid && wgt_tile.mode_w && wgt_tile.order == word_next && !upper_owed;

  // SHARED ROW PORT
  // In a split depthwise tile the odd patch rows take the row port whenever no weight word
  // asks for it, and an odd word that is not taken at once keeps the port until it is, so
  // the weight walker cannot slip in ahead of a word already offered. The port closes the tile, and
  // marks super_end, with whichever of the two walkers sends its last word there second.
  logic       row_pick_odd;
  logic       row_odd_waits;
  logic       row_odd_done;
  logic       row_weights_done;
  logic       row_odd_last;
  logic       row_weights_last;
  word_meta_t row_odd_meta;
  word_meta_t row_wgt_meta;

  assign row_pick_odd = row_from_odd && act_odd_valid
      && (row_odd_waits || !(row_from_wgt && wgt_item_valid));
  assign row_odd_last = row_pick_odd && row_item_ready && act_odd.meta.last;
  assign row_weights_last = row_from_wgt && wgt_pop;

  always_comb begin
    row_odd_meta = act_odd.meta;
    row_odd_meta.super_end = act_odd.meta.super_end && row_weights_done;
    row_wgt_meta = wgt_item.meta;
    if (split) row_wgt_meta.super_end = wgt_item.meta.super_end && row_odd_done;
  end

  assign act_item_ready = row_from_act && row_item_ready || word_from_act && word_item_ready;
  assign act_odd_ready = row_pick_odd && row_item_ready;
  assign wgt_item_ready = row_from_wgt && row_item_ready && !row_pick_odd
      || word_from_wgt && word_item_ready;
  assign upper_item_ready = word_from_upper && word_item_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == SEQ_PLAN) begin
      row_next <= '0;
      word_next <= '0;
      row_odd_done <= 1'b0;
      row_weights_done <= 1'b0;
      row_odd_waits <= 1'b0;
      upper_owed <= 1'b0;
    end else begin
      row_odd_waits <= row_pick_odd && !row_item_ready;
      if (row_from_act && act_pop || row_weights_last && (!split || row_odd_done)
          || row_odd_last && row_weights_done) begin
        row_next <= row_next + 1'b1;
        row_odd_done <= 1'b0;
        row_weights_done <= 1'b0;
      end else begin
        if (row_odd_last) row_odd_done <= 1'b1;
        if (row_weights_last && split) row_weights_done <= 1'b1;
      end
      if (word_from_act && act_pop || word_from_wgt && wgt_pop) word_next <= word_next + 1'b1;
      if (word_from_act && act_pop && act_split) upper_owed <= 1'b1;
      else if (word_from_upper && upper_pop) upper_owed <= 1'b0;
    end
  end

  // FETCH REQUESTS
  // Each path passes its items through a two-entry queue, so the scratchpad sees requests from
  // flops and its grant reaches neither the path select nor the walkers.
  feed_item_t word_act_item;
  feed_item_t odd_item;
  feed_item_t row_wgt_item;
  feed_item_t row_item;
  feed_item_t word_item;
  logic       row_item_valid;
  logic       word_item_valid;
  logic       row_fetch_ready;
  logic       word_fetch_ready;

  always_comb begin
    word_act_item = act_item;
    if (act_split) word_act_item.meta.super_end = 1'b0;
    odd_item = act_odd;
    odd_item.meta = row_odd_meta;
    row_wgt_item = wgt_item;
    row_wgt_item.meta = row_wgt_meta;
  end

  jnp_fifo #(
      .WIDTH($bits(feed_item_t)),
      .DEPTH(2)
  ) u_row_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (row_from_act ? act_item_valid : row_from_wgt && wgt_item_valid || row_pick_odd),
      .in_ready (row_item_ready),
      .in_data  (row_from_act ? act_item : row_pick_odd ? odd_item : row_wgt_item),
      .out_valid(row_item_valid),
      .out_ready(row_fetch_ready),
      .out_data (row_item),
      .count    ()
  );

  jnp_fifo #(
      .WIDTH($bits(feed_item_t)),
      .DEPTH(2)
  ) u_word_items (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid (word_from_wgt ? wgt_item_valid
          : word_from_upper ? upper_item_valid : word_from_act && act_item_valid),
      .in_ready(word_item_ready),
      .in_data(word_from_wgt ? wgt_item : word_from_upper ? upper_item : word_act_item),
      .out_valid(word_item_valid),
      .out_ready(word_fetch_ready),
      .out_data(word_item),
      .count()
  );

  // BROADCAST STREAM
  logic row_fetch_idle;

  jnp_seq_fetch u_row_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .item_valid(row_item_valid),
      .item_ready(row_fetch_ready),
      .item      (row_item),
      .spad      (spad_row),
      .out       (row_out),
      .idle      (row_fetch_idle)
  );

  // STREAMED STREAM
  logic word_fetch_idle;

  jnp_seq_fetch u_word_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .item_valid(word_item_valid),
      .item_ready(word_fetch_ready),
      .item      (word_item),
      .spad      (spad_word),
      .out       (word_out),
      .idle      (word_fetch_idle)
  );

  // IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) ctl.seq_idle <= 1'b1;
    else
      ctl.seq_idle <= state == SEQ_IDLE && !act_valid && !wgt_valid && !upper_valid
        && act_walk_idle && wgt_walk_idle && upper_walk_idle && !row_item_valid && !word_item_valid && row_fetch_idle
        && word_fetch_idle && !tile.valid && !ctl.start;
  end

endmodule
