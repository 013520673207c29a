// Speculation decisions per PE output group under the ReLU and max-pooling rules.
module jnp_acc_spec
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
#(
    parameter int TILE_SLOTS = 4
) (
    input logic   clk,
    input logic   rst_n,
    input logic   flush,
    input logic   start,
    // verilator lint_off UNUSEDSIGNAL
    // The layer record serves every unit, and the decision reads its own fields.
    input layer_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // MAGNITUDE SUMS
    input  logic        mag_valid,
    input  logic [31:0] mag_value,
    input  logic        mag_last,
    output logic        mag_ready,

    // TILE INTAKE
    input logic  tile_push,
    // verilator lint_off UNUSEDSIGNAL
    input tile_t push_tile,
    // verilator lint_on UNUSEDSIGNAL

    // BIAS WINDOWS
    output logic                    req_valid,
    input  logic                    req_ready,
    output logic        [DIM_W-7:0] req_window,
    input  logic                    fwd_valid,
    input  logic        [DIM_W-1:0] fwd_channel,
    input  logic signed [     31:0] fwd_bias,
    input  logic                    fwd_mult_positive,
    input  logic                    fwd_last,

    // DRAINED BEATS
    input  logic                       beat_take,   // beat accepted by the unit this cycle
    // verilator lint_off UNUSEDSIGNAL
    // Residues belong to the other stages of the unit.
    input  drain_beat_t                beat,
    input  tile_t                      tile,        // tile of that beat
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [PIXELS_W-1:0] pixel_mask,  // mode W: pixels inside the output
    output logic                       beat_hold,   // sums or bias window of the tile missing

    // DECISIONS
    output logic              drop_valid,
    output logic [NUM_PE-1:0] drop,
    output logic              tile_dropped,
    output logic [       6:0] dropped
);

  localparam int SUM_TILES = 4;  // tiles whose sums may arrive ahead of their drain
  localparam int SUM_PTR_W = $clog2(SUM_TILES);
  localparam int SUMS = 2 * DRAIN_LANES;  // outputs of a PE group at most
  localparam int SUM_IDX_W = $clog2(SUMS);
  localparam int BOUND_W = 48;  // R and M + |b| without overflow
  localparam int EDGE_W = 34;  // P - R and P + R of a qualified output
  localparam int TOP_W = EDGE_W - 32;  // bits of an edge above its 32-bit add
  localparam int COORD_W = DIM_W + 2;
  localparam int OFFSETS = 25;  // row and column offsets of -2 to 2 between lanes

  // LAYER RULE
  logic               layer_spec;
  logic               pool_max;
  logic               streamed_int4;
  logic               push_eligible;
  logic [        1:0] pool_size;
  logic               pool_step2;
  logic [COORD_W-1:0] row_last;  // top row of the last window, negative without windows
  logic [COORD_W-1:0] col_last;

  assign pool_max = cfg.pool_mode == POOL_MAX;
  assign layer_spec = (cfg.layer_type == LAYER_CONV || cfg.layer_type == LAYER_MATMUL) &&
      cfg.spec_en && !cfg.table_en && (cfg.relu_en || pool_max);
  assign streamed_int4 = (tile.mode_w ? cfg.wgt_prec : cfg.act_prec) == PREC_INT4;
  assign push_eligible = layer_spec && push_tile.high_first && push_tile.c0 < cfg.out_c &&
      (push_tile.mode_w ? cfg.wgt_prec : cfg.act_prec) != PREC_INT4;

  // The layer fields hold from start to done, so the window limits are registered from them.
  always_ff @(posedge clk) begin
    logic [COORD_W-1:0] span_h;
    logic [COORD_W-1:0] span_w;
    span_h = COORD_W'(cfg.out_h) - COORD_W'(cfg.pool_size);
    span_w = COORD_W'(cfg.out_w) - COORD_W'(cfg.pool_size);
    pool_size  <= cfg.pool_size;
    pool_step2 <= cfg.pool_stride == 2'd2;
    row_last   <= cfg.pool_stride == 2'd2 && !span_h[COORD_W-1] ? span_h & ~COORD_W'(1) : span_h;
    col_last   <= cfg.pool_stride == 2'd2 && !span_w[COORD_W-1] ? span_w & ~COORD_W'(1) : span_w;
  end

  // MAGNITUDE SUM QUEUE
  logic [SUM_TILES-1:0][SUMS-1:0][31:0] sums;
  logic [SUM_TILES-1:0]                 sums_complete;
  logic [SUM_PTR_W-1:0]                 sums_write;
  logic [SUM_PTR_W-1:0]                 sums_read;
  logic [SUM_IDX_W-1:0]                 sums_count;
  logic                                 sums_pop;
  logic                                 sums_take;

  // A slot is written only once its tile has left, so a tile far ahead holds its sums.
  assign mag_ready = !sums_complete[sums_write];
  assign sums_take = mag_valid && mag_ready;

  always_ff @(posedge clk) begin
    if (sums_take) sums[sums_write][sums_count] <= mag_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sums_complete <= '0;
      sums_write <= '0;
      sums_read <= '0;
      sums_count <= '0;
    end else begin
      if (sums_take) begin
        sums_count <= mag_last ? '0 : sums_count + 1'b1;
        if (mag_last) sums_write <= sums_write + 1'b1;
      end
      if (sums_pop) sums_read <= sums_read + 1'b1;
      for (int t = 0; t < SUM_TILES; t++) begin
        if (sums_take && mag_last && sums_write == SUM_PTR_W'(t)) sums_complete[t] <= 1'b1;
        else if (sums_pop && sums_read == SUM_PTR_W'(t)) sums_complete[t] <= 1'b0;
      end
    end
  end

  // Every tile leaves its sums, the last round of a high-first tile included.
  logic                 tile_end;
  logic [SUM_PTR_W-1:0] sums_owed;  // ended tiles whose sets are still to come

  assign tile_end = beat_take && beat.tile_last && (!tile.high_first || !beat.top_pass);

  // Only a high-first tile reads its sums, so no other tile waits for them. Its set is popped
  // when it arrives, and a high-first tile waits until no set is owed.
  assign sums_pop = sums_owed != '0 && sums_complete[sums_read];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) sums_owed <= '0;
    else sums_owed <= sums_owed + SUM_PTR_W'(tile_end) - SUM_PTR_W'(sums_pop);
  end

  // BIAS WINDOWS
  logic                         bias_wait;
  logic                         head_bank;
  logic                         read_bank;
  logic                         read_single;
  logic [            2:0]       read_group;
  logic [            5:0]       read_slot;
  logic [DRAIN_LANES-1:0][31:0] read_bias;
  logic [DRAIN_LANES-1:0]       read_usable;

  jnp_acc_bias #(
      .TILE_SLOTS(TILE_SLOTS)
  ) u_bias (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .start            (start),
      .tile_push        (tile_push),
      .push_eligible    (push_eligible),
      .push_window      (push_tile.c0[DIM_W-1:6]),
      .tile_end         (tile_end),
      .head_wait        (bias_wait),
      .head_bank        (head_bank),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_window       (req_window),
      .fwd_valid        (fwd_valid),
      .fwd_channel      (fwd_channel),
      .fwd_bias         (fwd_bias),
      .fwd_mult_positive(fwd_mult_positive),
      .fwd_last         (fwd_last),
      .read_bank        (read_bank),
      .read_single      (read_single),
      .read_group       (read_group),
      .read_slot        (read_slot),
      .read_bias        (read_bias),
      .read_usable      (read_usable)
  );

  // A tile that may drop waits for its window as it waits for its sums. The owed sets stop
  // below the queue size, so the counter never wraps.
  assign beat_hold = tile.high_first && (sums_owed != '0 || !sums_complete[sums_read]) ||
      sums_owed == SUM_PTR_W'(SUM_TILES - 1) || bias_wait;

  // FIRST HALVES
  // A mode W group of 32 pixels drains in two beats, and the drain of other PEs may fall between
  // them. The first beat's partials are kept per PE until the second beat comes.
  logic                              split_group;
  logic                              half_write;
  logic                              half_read;
  logic [DRAIN_LANES-1:0][ACC_W-1:0] half_values;

  assign split_group = tile.mode_w && tile.pixels > 7'(DRAIN_LANES);
  assign half_write  = beat_take && beat.top_pass && tile.high_first && split_group && !beat.upper;
  assign half_read   = beat_take && beat.top_pass && tile.high_first && split_group && beat.upper;

  jnp_ram_1r1w #(
      .WIDTH(DRAIN_LANES * ACC_W),
      .DEPTH(NUM_PE)
  ) u_halves (
      .clk  (clk),
      .we   (half_write),
      .waddr(beat.pe),
      .wdata(beat.values),
      .re   (half_read),
      .raddr(beat.pe),
      .rdata(half_values)
  );

  // LANES OF A BEAT
  // A group's outputs take lanes 0 to 31: channels of the PE's pixel in mode A, pixels of the
  // PE's channel in mode W. The first beat of a split group carries no lane, because its
  // outputs are judged with the second. Channels are checked against OUT_C a stage later,
  // because the tile fields arrive late.
  logic [SUMS-1:0] lane_valid;

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      if (tile.mode_w) begin
        lane_valid[k] = 7'(k) < tile.pixels && pixel_mask[k] &&
            (split_group ? beat.upper : k < DRAIN_LANES);
      end else begin
        lane_valid[k] = 7'(k) < tile.channels && beat.upper == (k >= DRAIN_LANES);
      end
    end
  end

  // STAGE 0: BEAT
  // The beat is registered before the table is read, because the take decision arrives late.
  logic                              s0_valid;
  logic                              s0_spec;
  logic                              s0_int16;
  logic                              s0_mode_w;
  logic                              s0_split;
  logic [   PE_IDX_W-1:0]            s0_pe;
  logic                              s0_active;
  logic                              s0_pe_last;
  logic                              s0_tile_last;
  logic [      DIM_W-1:0]            s0_c0;
  logic [            1:0]            s0_y0_near;  // first row, at most 2
  logic [            1:0]            s0_x0_near;
  logic                              s0_y0_odd;
  logic                              s0_x0_odd;
  logic [    COORD_W-1:0]            s0_row_room;  // rows from the first to the last window's top
  logic [    COORD_W-1:0]            s0_col_room;
  logic [            2:0]            s0_width_log2;
  logic [            6:0]            s0_pixels;
  logic [       SUMS-1:0]            s0_lane_valid;
  logic [DRAIN_LANES-1:0][ACC_W-1:0] s0_values;
  logic [       SUMS-1:0][     31:0] s0_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s0_valid <= 1'b0;
    else s0_valid <= beat_take && beat.top_pass && tile.high_first;
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      s0_spec <= layer_spec && !streamed_int4;
      s0_int16 <= (tile.mode_w ? cfg.wgt_prec : cfg.act_prec) == PREC_INT16;
      s0_mode_w <= tile.mode_w;
      s0_split <= split_group;
      s0_pe <= beat.pe;
      s0_active <= tile.pe_active[beat.pe];
      s0_pe_last <= beat.pe_last;
      s0_tile_last <= beat.tile_last;
      s0_c0 <= tile.c0;
      s0_y0_near <= tile.y0 > DIM_W'(2) ? 2'd2 : tile.y0[1:0];
      s0_x0_near <= tile.x0 > DIM_W'(2) ? 2'd2 : tile.x0[1:0];
      s0_y0_odd <= tile.y0[0];
      s0_x0_odd <= tile.x0[0];
      s0_row_room <= row_last - COORD_W'(tile.y0);
      s0_col_room <= col_last - COORD_W'(tile.x0);
      s0_width_log2 <= tile.width_log2;
      s0_pixels <= tile.pixels;
      s0_lane_valid <= lane_valid;
      read_bank <= head_bank;
      read_single <= tile.mode_w;
      read_group <= 3'((tile.c0[5:0] + {beat.upper, 4'd0}) >> 3);
      read_slot <= tile.c0[5:0] + 6'(beat.pe);
    end
  end

  // The wide values and sums load in every cycle, because stage 1 reads them only after a take,
  // and the late take on the enables of all 1,536 flops left no margin in the whole block.
  always_ff @(posedge clk) begin
    s0_values <= beat.values;
    s0_sum <= sums[sums_read];
  end

  // WINDOW GEOMETRY
  // For lane k and offsets a, b below the window size, window (a, b) is the one whose top left
  // pixel lies a rows and b columns before the lane's pixel. It exists when that pixel starts a
  // pooling window, and it lies inside the group when every pixel of it is a lane of the group.
  // The lane's offset in the tile is compared with distances taken once per beat, to keep wide
  // adds off the lanes.
  logic [SUMS-1:0][2:0] row_open;
  logic [SUMS-1:0][2:0] col_open;
  logic [SUMS-1:0][2:0] row_inside;
  logic [SUMS-1:0][2:0] col_inside;

  always_comb begin
    logic [6:0] group_cols;
    group_cols = 7'(1) << s0_width_log2;
    for (int k = 0; k < SUMS; k++) begin
      logic [6:0] index;
      logic [6:0] row;
      logic [6:0] col;
      index = s0_mode_w ? 7'(k) : 7'(s0_pe);
      row   = index >> s0_width_log2;
      col   = index & (group_cols - 1'b1);
      for (int a = 0; a < 3; a++) begin
        row_open[k][a] = 2'(a) < pool_size && row + 7'(s0_y0_near) >= 7'(a) &&
            (!pool_step2 || (row[0] ^ s0_y0_odd) == a[0]) &&
            $signed(COORD_W'(row) - COORD_W'(a)) <= $signed(s0_row_room);
        col_open[k][a] = 2'(a) < pool_size && col + 7'(s0_x0_near) >= 7'(a) &&
            (!pool_step2 || (col[0] ^ s0_x0_odd) == a[0]) &&
            $signed(COORD_W'(col) - COORD_W'(a)) <= $signed(s0_col_room);
      end
    end
  end

  // The inside tests are formed for every group width and the beat's own is kept, because a
  // shift by the width ahead of the compares does not fit the stage.
  always_comb begin
    row_inside = '0;
    col_inside = '0;
    for (int width = 0; width < 8; width++) begin
      logic       selected;
      logic [6:0] group_rows;
      logic [6:0] group_cols;
      selected   = s0_mode_w && s0_width_log2 == 3'(width);
      group_rows = s0_pixels >> width;
      group_cols = 7'(1) << width;
      for (int k = 0; k < SUMS; k++) begin
        logic [6:0] row;
        logic [6:0] col;
        row = 7'(k) >> width;
        col = 7'(k) & (group_cols - 1'b1);
        for (int a = 0; a < 3; a++) begin
          row_inside[k][a] |= selected && row >= 7'(a) && row + 7'(pool_size) <= group_rows + 7'(a);
          col_inside[k][a] |= selected && col >= 7'(a) && col + 7'(pool_size) <= group_cols + 7'(a);
        end
      end
    end
  end

  // STAGE 1: OPERANDS
  logic                      s1_valid;
  logic                      s1_spec;
  logic                      s1_int16;
  logic [PE_IDX_W-1:0]       s1_pe;
  logic                      s1_active;
  logic                      s1_pe_last;
  logic                      s1_tile_last;
  logic [         2:0]       s1_width_log2;
  logic [    SUMS-1:0]       s1_lane_valid;
  logic [    SUMS-1:0]       s1_usable;
  logic [    SUMS-1:0][31:0] s1_partial;
  logic [    SUMS-1:0][31:0] s1_bias;
  logic [    SUMS-1:0][30:0] s1_bias_size;  // |b|, less 1 for a negative bias
  logic [    SUMS-1:0]       s1_bias_negative;
  logic [    SUMS-1:0][31:0] s1_sum;
  logic [    SUMS-1:0][35:0] s1_sum17;  // 17 S, the middle terms of R for INT16
  logic [    SUMS-1:0][39:0] s1_scaled;  // M / 128
  logic [    SUMS-1:0][ 8:0] s1_open;  // window (a, b) at bit 3a + b
  logic [    SUMS-1:0][ 8:0] s1_inside;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s1_valid <= 1'b0;
    else s1_valid <= s0_valid;
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_spec <= s0_spec;
      s1_int16 <= s0_int16;
      s1_pe <= s0_pe;
      s1_active <= s0_active;
      s1_pe_last <= s0_pe_last;
      s1_tile_last <= s0_tile_last;
      s1_width_log2 <= s0_width_log2;
      s1_sum <= s0_sum;
      for (int k = 0; k < SUMS; k++) begin
        s1_sum17[k]  <= 36'(s0_sum[k]) + (36'(s0_sum[k]) << 4);
        s1_scaled[k] <= s0_int16 ? 40'(s0_sum[k]) << 8 : 40'(s0_sum[k]);
      end
      for (int k = 0; k < SUMS; k++) begin
        logic [3:0] j;
        j = 4'(k);
        if (k >= DRAIN_LANES) s1_partial[k] <= s0_values[j];
        else s1_partial[k] <= s0_split ? half_values[j] : s0_values[j];
        s1_bias[k] <= cfg.bias_en ? read_bias[j] : '0;
        s1_bias_size[k] <= cfg.bias_en ? 31'(read_bias[j] ^ {32{read_bias[j][31]}}) : '0;
        s1_bias_negative[k] <= cfg.bias_en && read_bias[j][31];
        s1_usable[k] <= read_usable[j];
        s1_lane_valid[k] <= s0_lane_valid[k] &&
            s0_c0 + (s0_mode_w ? DIM_W'(s0_pe) : DIM_W'(k)) < cfg.out_c;
        for (int a = 0; a < 3; a++) begin
          for (int b = 0; b < 3; b++) begin
            s1_open[k][3*a+b]   <= row_open[k][a] && col_open[k][b];
            s1_inside[k][3*a+b] <= row_inside[k][a] && col_inside[k][b];
          end
        end
      end
    end
  end

  // STAGE 2: BOUNDS
  // R = 8 * (16^m - 1) / 15 * S is 8 S for one remaining position and 2184 S for three, and
  // M = 2^(B-1) * S bounds every partial sum of the output. The INT16 bound is formed as
  // 2048 S + 8 * 17 S from the 17 S of the stage before, to keep each stage to one add. For the
  // same reason M is scaled and the complement of a negative bias is taken a stage early, so a
  // negative bias adds |b| - 1 and its limit is one lower. Only bits 7 to 30 of M + |b| need an
  // add, and the bound is below 2^31 when neither that add's carry nor M reaches bit 31.
  logic                             s2_valid;
  logic                             s2_spec;
  logic [PE_IDX_W-1:0]              s2_pe;
  logic                             s2_active;
  logic                             s2_pe_last;
  logic                             s2_tile_last;
  logic [         2:0]              s2_width_log2;
  logic [    SUMS-1:0]              s2_lane_valid;
  logic [    SUMS-1:0]              s2_usable;
  logic [    SUMS-1:0][       31:0] s2_partial;
  logic [    SUMS-1:0][       31:0] s2_shifted;  // P + b, low word
  logic [    SUMS-1:0]              s2_shifted_carry;
  logic [    SUMS-1:0][  TOP_W-1:0] s2_shifted_top;  // upper bits without the carry
  logic [    SUMS-1:0][BOUND_W-1:0] s2_remaining;  // R
  logic [    SUMS-1:0][       30:0] s2_worst;  // M + |b| below 2^31, less 1 for a negative bias
  logic [    SUMS-1:0]              s2_worst_carry;
  logic [    SUMS-1:0]              s2_worst_high;  // M alone reaches 2^31
  logic [    SUMS-1:0]              s2_bias_negative;
  logic [    SUMS-1:0][        8:0] s2_open;
  logic [    SUMS-1:0][        8:0] s2_inside;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_spec <= s1_spec;
      s2_pe <= s1_pe;
      s2_active <= s1_active;
      s2_pe_last <= s1_pe_last;
      s2_tile_last <= s1_tile_last;
      s2_width_log2 <= s1_width_log2;
      s2_lane_valid <= s1_lane_valid;
      s2_usable <= s1_usable;
      s2_partial <= s1_partial;
      s2_open <= s1_open;
      s2_inside <= s1_inside;
      for (int k = 0; k < SUMS; k++) begin
        logic [BOUND_W-1:0] magnitude;
        logic [       24:0] sum;
        logic [       24:0] bias_size;
        magnitude = BOUND_W'(s1_sum[k]);
        sum = 25'(s1_scaled[k][23:0]);
        bias_size = 25'(s1_bias_size[k][30:7]);
        s2_bias_negative[k] <= s1_bias_negative[k];
        {s2_shifted_carry[k], s2_shifted[k]} <= 33'(s1_partial[k]) + 33'(s1_bias[k]);
        s2_shifted_top[k] <= {TOP_W{s1_partial[k][31]}} + {TOP_W{s1_bias[k][31]}};
        if (s1_int16) s2_remaining[k] <= (magnitude << 11) + (BOUND_W'(s1_sum17[k]) << 3);
        else s2_remaining[k] <= magnitude << 3;
        {s2_worst_carry[k], s2_worst[k][30:7]} <= sum + bias_size;
        s2_worst[k][6:0] <= s1_bias_size[k][6:0];
        s2_worst_high[k] <= s1_scaled[k][39:24] != '0;
      end
    end
  end

  // STAGE 3: LANE BOUNDS
  // A qualified output has |P|, |b| and R below 2^31, so P + b + R, P - R and P + R fit in 34
  // bits. The ReLU test and the window compares use only qualified outputs. Each is a 32-bit
  // add here, and its carry reaches the top two bits in the next stage.
  logic                           s3_valid;
  logic                           s3_spec;
  logic [PE_IDX_W-1:0]            s3_pe;
  logic                           s3_active;
  logic                           s3_pe_last;
  logic                           s3_tile_last;
  logic [         2:0]            s3_width_log2;
  logic [    SUMS-1:0]            s3_lane_valid;
  logic [    SUMS-1:0]            s3_qualified;
  logic [    SUMS-1:0]            s3_relu_qualified;  // ReLU on and the output qualified
  logic [    SUMS-1:0][     31:0] s3_upper;  // P + b + R, low word
  logic [    SUMS-1:0]            s3_upper_carry;
  logic [    SUMS-1:0][TOP_W-1:0] s3_upper_top;
  logic [    SUMS-1:0][     31:0] s3_low;  // P - R
  logic [    SUMS-1:0]            s3_low_borrow;
  logic [    SUMS-1:0][TOP_W-1:0] s3_low_top;
  logic [    SUMS-1:0][     31:0] s3_high;  // P + R
  logic [    SUMS-1:0]            s3_high_carry;
  logic [    SUMS-1:0][TOP_W-1:0] s3_high_top;
  logic [    SUMS-1:0][      8:0] s3_open;
  logic [    SUMS-1:0][      8:0] s3_inside;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_spec <= s2_spec;
      s3_pe <= s2_pe;
      s3_active <= s2_active;
      s3_pe_last <= s2_pe_last;
      s3_tile_last <= s2_tile_last;
      s3_width_log2 <= s2_width_log2;
      s3_lane_valid <= s2_lane_valid;
      s3_open <= s2_open;
      s3_inside <= s2_inside;
      for (int k = 0; k < SUMS; k++) begin
        logic qualified;
        logic [TOP_W-1:0] partial_top;
        logic [TOP_W-1:0] remaining_top;
        qualified = s2_usable[k] && !s2_worst_high[k] && !s2_worst_carry[k] &&
            !(s2_bias_negative[k] && s2_worst[k] == '1);
        partial_top = {TOP_W{s2_partial[k][31]}};
        remaining_top = s2_remaining[k][EDGE_W-1:32];
        s3_qualified[k] <= qualified;
        s3_relu_qualified[k] <= cfg.relu_en && qualified;
        {s3_upper_carry[k], s3_upper[k]} <= 33'(s2_shifted[k]) + 33'(s2_remaining[k][31:0]);
        s3_upper_top[k] <= s2_shifted_top[k] + remaining_top + TOP_W'(s2_shifted_carry[k]);
        {s3_low_borrow[k], s3_low[k]} <= 33'(s2_partial[k]) - 33'(s2_remaining[k][31:0]);
        s3_low_top[k] <= partial_top - remaining_top;
        {s3_high_carry[k], s3_high[k]} <= 33'(s2_partial[k]) + 33'(s2_remaining[k][31:0]);
        s3_high_top[k] <= partial_top + remaining_top;
      end
    end
  end

  // STAGE 4: PAIR COMPARES
  // Lane j dominates lane i when j qualifies and P' - R' >= P + R. Only pairs that can share a
  // window in some group shape are compared. The group width is applied here, so each lane
  // keeps the verdict of the lane at every row and column offset of -2 to 2. A lane of offset
  // du, dv from lane i in a mode W group of 2^w columns is lane i + du * 2^w + dv.
  function automatic logic neighbours(input int i, input int j);
    for (int stride = 2; stride <= 16; stride = stride * 2) begin
      int row_i;
      int row_j;
      int col_i;
      int col_j;
      row_i = i / stride;
      row_j = j / stride;
      col_i = i % stride;
      col_j = j % stride;
      if (i != j && row_j - row_i <= 2 && row_i - row_j <= 2 && col_j - col_i <= 2 &&
          col_i - col_j <= 2) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic s4_valid;
  logic s4_spec;
  logic [PE_IDX_W-1:0] s4_pe;
  logic s4_active;
  logic s4_pe_last;
  logic s4_tile_last;
  logic [SUMS-1:0] s4_lane_valid;
  logic [SUMS-1:0] s4_qualified;
  logic [SUMS-1:0] s4_relu;  // irrelevant by the ReLU rule
  logic [SUMS-1:0][OFFSETS-1:0] s4_beaten;  // [i][5 (du + 2) + dv + 2]: that lane dominates i
  logic [SUMS-1:0][8:0] s4_open;
  logic [SUMS-1:0][8:0] s4_inside;
  logic dominates[SUMS][SUMS];  // [i][j]: lane j dominates lane i
  logic [SUMS-1:0][EDGE_W-1:0] lane_low;
  logic [SUMS-1:0][EDGE_W-1:0] lane_high;

  // Upper bits
  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      lane_low[k]  = {s3_low_top[k] - TOP_W'(s3_low_borrow[k]), s3_low[k]};
      lane_high[k] = {s3_high_top[k] + TOP_W'(s3_high_carry[k]), s3_high[k]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_spec <= s3_spec;
      s4_pe <= s3_pe;
      s4_active <= s3_active;
      s4_pe_last <= s3_pe_last;
      s4_tile_last <= s3_tile_last;
      s4_lane_valid <= s3_lane_valid;
      s4_qualified <= s3_qualified;
      s4_open <= s3_open;
      s4_inside <= s3_inside;
      for (int k = 0; k < SUMS; k++) begin
        logic [TOP_W-1:0] upper_top;
        upper_top = s3_upper_top[k] + TOP_W'(s3_upper_carry[k]);
        s4_relu[k] <= s3_relu_qualified[k] &&
            (upper_top[TOP_W-1] || upper_top == '0 && s3_upper[k] == '0);
      end
    end
  end

  for (genvar i = 0; i < SUMS; i++) begin : g_pair_row
    for (genvar j = 0; j < SUMS; j++) begin : g_pair
      if (neighbours(i, j)) begin : g_compare
        assign dominates[i][j] = s3_qualified[j] && $signed(lane_low[j]) >= $signed(lane_high[i]);
      end else begin : g_none
        assign dominates[i][j] = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < SUMS; i++) begin : g_beaten_lane
    for (genvar row = 0; row < 5; row++) begin : g_row_offset
      for (genvar col = 0; col < 5; col++) begin : g_col_offset
        always_ff @(posedge clk) begin
          if (s3_valid) begin
            logic beaten;
            beaten = 1'b0;
            for (int width = 1; width <= 4; width++) begin
              int j;
              logic [SUM_IDX_W-1:0] index;
              j = i + (row - 2) * (1 << width) + col - 2;
              index = j[SUM_IDX_W-1:0];
              if (s3_width_log2 == 3'(width) && j >= 0 && j < SUMS) beaten |= dominates[i][index];
            end
            s4_beaten[i][5*row+col] <= beaten;
          end
        end
      end
    end
  end

  // STAGE 5: LANE RULE
  // A window inside the group keeps every lane it covers within 0 to 31.
  logic                s5_valid;
  logic                s5_drop_ok;  // every valid output of the beat is irrelevant
  logic                s5_holds;  // the beat holds a valid output
  logic [PE_IDX_W-1:0] s5_pe;
  logic                s5_active;
  logic                s5_pe_last;
  logic                s5_tile_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      logic [SUMS-1:0] lane_ok;
      for (int i = 0; i < SUMS; i++) begin
        logic pooled;
        pooled = pool_max && s4_qualified[i];
        for (int a = 0; a < 3; a++) begin
          for (int b = 0; b < 3; b++) begin
            logic covered;
            covered = 1'b0;
            for (int u = 0; u < 3; u++) begin
              for (int v = 0; v < 3; v++) begin
                if ((u != a || v != b) && 2'(u) < pool_size && 2'(v) < pool_size) begin
                  covered |= s4_beaten[i][5*(u-a+2)+v-b+2];
                end
              end
            end
            if (s4_open[i][3*a+b]) begin
              pooled &= s4_inside[i][3*a+b] && covered;
            end
          end
        end
        lane_ok[i] = !s4_lane_valid[i] || s4_relu[i] || pooled;
      end
      s5_drop_ok <= s4_spec && &lane_ok;
      s5_holds <= |s4_lane_valid;
      s5_pe <= s4_pe;
      s5_active <= s4_active;
      s5_pe_last <= s4_pe_last;
      s5_tile_last <= s4_tile_last;
    end
  end

  // STAGE 6: GROUPS
  logic [NUM_PE-1:0] group_ok;  // beats of the PE so far allow a drop
  logic [NUM_PE-1:0] group_holds;
  logic [NUM_PE-1:0] group_drop;
  logic [NUM_PE-1:0] group_kept;  // groups that hold an output and stay
  logic [NUM_PE-1:0] final_drop;
  logic [NUM_PE-1:0] final_kept;

  always_comb begin
    logic holds;
    final_drop = group_drop;
    final_kept = group_kept;
    holds = s5_active && (group_holds[s5_pe] || s5_holds);
    if (s5_pe_last) begin
      final_drop[s5_pe] = group_ok[s5_pe] && s5_drop_ok && holds;
      final_kept[s5_pe] = holds && !final_drop[s5_pe];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      group_ok <= '1;
      group_holds <= '0;
      group_drop <= '0;
      group_kept <= '0;
    end else if (s5_valid) begin
      if (s5_tile_last) begin
        group_ok <= '1;
        group_holds <= '0;
        group_drop <= '0;
        group_kept <= '0;
      end else begin
        group_ok[s5_pe] <= s5_pe_last || (group_ok[s5_pe] && s5_drop_ok);
        group_holds[s5_pe] <= !s5_pe_last && (group_holds[s5_pe] || s5_holds);
        group_drop <= final_drop;
        group_kept <= final_kept;
      end
    end
  end

  // DECISION
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drop_valid <= 1'b0;
      tile_dropped <= 1'b0;
      dropped <= '0;
    end else begin
      drop_valid <= s5_valid && s5_tile_last;
      tile_dropped <= s5_valid && s5_tile_last && final_drop != '0 && final_kept == '0;
      dropped <= s5_valid && s5_tile_last ? 7'($countones(final_drop)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid && s5_tile_last) drop <= final_drop;
  end

endmodule
