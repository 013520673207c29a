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
          jnp_tile_if.seq    tile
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
  logic [DIM_W-1:0] y0;
  logic [DIM_W-1:0] x0;
  logic [DIM_W-1:0] chunk;  // first channel of the super-tile
  logic [DIM_W-1:0] c0;
  logic [      3:0] super_id;
  logic             chunk_open;  // the choice for this super-tile was taken

  logic [DIM_W-1:0] group;
  logic [DIM_W-1:0] tile_height;
  logic [DIM_W-1:0] tile_width;
  logic             last_in_chunk;
  logic             last_chunk;
  logic             last_col;
  logic             last_row;
  logic             act_full;
  logic             wgt_full;
  logic             emit;

  assign group = DIM_W'(1) << plan.wgt_elems_log2;
  assign tile_height = DIM_W'(NUM_PE) >> plan.width_log2;
  assign tile_width = DIM_W'(1) << plan.width_log2;
  assign last_chunk = chunk + DIM_W'(NUM_PE) >= plan.channels;
  assign last_in_chunk = c0 + group >= plan.channels || c0 + group == chunk + DIM_W'(NUM_PE);
  assign last_col = x0 + tile_width >= ctl.cfg.out_w;
  assign last_row = y0 + tile_height >= ctl.cfg.out_h;

  // The choice is taken at the first tile of every super-tile. Only mode A in merged
  // order is built, so the offered mode is not applied.
  assign emit = state == SEQ_TILES && !act_full && !wgt_full && (!tile.valid || tile.ready)
      && (chunk_open || choice.valid) && !flush;
  assign choice.ready = state == SEQ_TILES && !chunk_open && choice.valid && emit;
  assign choice.super_tile_end = emit && last_in_chunk;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= SEQ_IDLE;
      chunk_open <= 1'b0;
    end else begin
      case (state)
        SEQ_IDLE: begin
          if (ctl.start && ctl.cfg.layer_type != LAYER_ELTWISE) state <= SEQ_PLAN;
        end
        SEQ_PLAN: if (plan_ready) state <= SEQ_TILES;
        SEQ_TILES: begin
          if (emit) begin
            chunk_open <= !last_in_chunk;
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
    end else if (emit) begin
      if (!last_in_chunk) begin
        c0 <= c0 + group;
      end else begin
        super_id <= super_id + 1'b1;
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

  // TILE RECORDS
  tile_rec_t record;
  logic      act_valid;
  logic      act_pop;
  tile_rec_t act_tile;
  logic      wgt_valid;
  logic      wgt_pop;
  tile_rec_t wgt_tile;

  always_comb begin
    record.y0 = y0;
    record.x0 = x0;
    record.c0 = c0;
    record.super_id = super_id;
    record.new_block = c0 == '0;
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

  // TILE DESCRIPTORS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) tile.valid <= 1'b0;
    else if (emit) tile.valid <= 1'b1;
    else if (tile.ready) tile.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tile.tile.mode_w <= 1'b0;
      tile.tile.high_first <= 1'b0;
      tile.tile.layer_last <= last_in_chunk && last_chunk && last_col && last_row;
      tile.tile.y0 <= y0;
      tile.tile.x0 <= x0;
      tile.tile.width_log2 <= plan.width_log2;
      tile.tile.pixels <= 7'(NUM_PE);
      tile.tile.c0 <= c0;
      tile.tile.channels <= 7'(group);
      tile.tile.pe_active <= pixel_mask(
          plan.width_log2, clip_left(ctl.cfg.out_h, y0), clip_left(ctl.cfg.out_w, x0)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats.tile_mode_a <= 1'b0;
      stats.tile_merged <= 1'b0;
    end else begin
      stats.tile_mode_a <= emit;
      stats.tile_merged <= emit;
    end
  end

  assign stats.tile_mode_w = 1'b0;
  assign stats.tile_high_first = 1'b0;

  // ACTIVATION STREAM
  logic                          act_item_valid;
  logic                          act_item_ready;
  logic                          act_item_fetch;
  logic       [SPAD_WADDR_W-1:0] act_item_addr;
  prec_e                         act_item_prec;
  logic       [             1:0] act_item_widen;
  logic       [             1:0] act_item_part;
  word_meta_t                    act_item_meta;
  logic                          act_walk_idle;
  logic                          act_fetch_idle;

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
      .item_fetch(act_item_fetch),
      .item_addr (act_item_addr),
      .item_prec (act_item_prec),
      .item_widen(act_item_widen),
      .item_part (act_item_part),
      .item_meta (act_item_meta),
      .idle      (act_walk_idle)
  );

  jnp_seq_fetch u_act_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .item_valid(act_item_valid),
      .item_ready(act_item_ready),
      .item_fetch(act_item_fetch),
      .item_addr (act_item_addr),
      .item_prec (act_item_prec),
      .item_widen(act_item_widen),
      .item_part (act_item_part),
      .item_meta (act_item_meta),
      .spad      (spad_word),
      .out       (word_out),
      .idle      (act_fetch_idle)
  );

  // WEIGHT STREAM
  logic                          wgt_item_valid;
  logic                          wgt_item_ready;
  logic                          wgt_item_fetch;
  logic       [SPAD_WADDR_W-1:0] wgt_item_addr;
  prec_e                         wgt_item_prec;
  logic       [             1:0] wgt_item_widen;
  logic       [             1:0] wgt_item_part;
  word_meta_t                    wgt_item_meta;
  logic                          wgt_walk_idle;
  logic                          wgt_fetch_idle;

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
      .item_fetch(wgt_item_fetch),
      .item_addr (wgt_item_addr),
      .item_prec (wgt_item_prec),
      .item_widen(wgt_item_widen),
      .item_part (wgt_item_part),
      .item_meta (wgt_item_meta),
      .idle      (wgt_walk_idle)
  );

  jnp_seq_fetch u_wgt_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .item_valid(wgt_item_valid),
      .item_ready(wgt_item_ready),
      .item_fetch(wgt_item_fetch),
      .item_addr (wgt_item_addr),
      .item_prec (wgt_item_prec),
      .item_widen(wgt_item_widen),
      .item_part (wgt_item_part),
      .item_meta (wgt_item_meta),
      .spad      (spad_row),
      .out       (row_out),
      .idle      (wgt_fetch_idle)
  );

  // IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) ctl.seq_idle <= 1'b1;
    else
      ctl.seq_idle <= state == SEQ_IDLE && !act_valid && !wgt_valid && act_walk_idle
        && wgt_walk_idle && act_fetch_idle && wgt_fetch_idle && !tile.valid && !ctl.start;
  end

endmodule
