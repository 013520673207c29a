// Speculation decisions: lower-pass bounds and the ReLU drop rule per PE output group.
module jnp_acc_spec
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
(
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

    // BIAS FORWARD
    input logic                    fwd_valid,
    input logic        [DIM_W-1:0] fwd_channel,
    input logic signed [     31:0] fwd_bias,
    input logic                    fwd_mult_positive,

    // DRAINED BEATS
    input  logic                       beat_take,   // beat accepted by the unit this cycle
    // verilator lint_off UNUSEDSIGNAL
    // Residues and pixel positions belong to the other stages of the unit.
    input  drain_beat_t                beat,
    input  tile_t                      tile,        // tile of that beat
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [PIXELS_W-1:0] pixel_mask,  // mode W: pixels inside the output
    output logic                       beat_hold,   // the tile's magnitude sums are not all in

    // DECISIONS
    output logic              drop_valid,
    output logic [NUM_PE-1:0] drop,
    output logic [       6:0] dropped
);

  localparam int SUM_TILES = 4;  // tiles whose sums may arrive ahead of their drain
  localparam int SUM_PTR_W = $clog2(SUM_TILES);
  localparam int SUMS = 2 * DRAIN_LANES;  // outputs of a PE group at most
  localparam int SUM_IDX_W = $clog2(SUMS);
  localparam int BOUND_W = 48;  // P + b + R and M + |b| without overflow
  localparam int CHANNEL_SLOTS = 64;
  localparam int SLOT_W = $clog2(CHANNEL_SLOTS);
  localparam int TAG_W = DIM_W - SLOT_W;
  localparam logic [BOUND_W-1:0] WRAP_LIMIT = BOUND_W'(64'h8000_0000);

  typedef struct packed {
    logic [DIM_W-1:0]   channel;
    logic signed [31:0] bias;
    logic               mult_positive;
  } channel_entry_t;

  // LAYER RULE
  // Only the ReLU rule is decided here. The max-pooling rule needs the partials of whole windows.
  logic layer_spec;

  assign layer_spec = (cfg.layer_type == LAYER_CONV || cfg.layer_type == LAYER_MATMUL) &&
      cfg.spec_en && !cfg.table_en && cfg.relu_en;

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
  assign sums_pop  = beat_take && beat.tile_last && (!tile.high_first || !beat.top_pass);
  assign beat_hold = !sums_complete[sums_read];

  // CHANNEL TABLE
  channel_entry_t [CHANNEL_SLOTS-1:0] channels;
  logic           [CHANNEL_SLOTS-1:0] channel_known;  // forwarded in this layer

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) channel_known <= '0;
    else if (fwd_valid) channel_known[fwd_channel[SLOT_W-1:0]] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (fwd_valid) begin
      channels[fwd_channel[SLOT_W-1:0]] <= '{
          channel: fwd_channel,
          bias: fwd_bias,
          mult_positive: fwd_mult_positive
      };
    end
  end

  // STAGE 0: BEAT
  // The beat is registered before the channel table is read, because the take decision and the
  // lane channels arrive late.
  logic                                s0_valid;
  logic                                s0_spec;
  logic                                s0_int16;
  logic  [   PE_IDX_W-1:0]             s0_pe;
  logic                                s0_active;
  logic                                s0_pe_last;
  logic                                s0_tile_last;
  logic  [DRAIN_LANES-1:0]             s0_lane_valid;
  logic  [DRAIN_LANES-1:0][SLOT_W-1:0] s0_slot;
  logic  [DRAIN_LANES-1:0][ TAG_W-1:0] s0_tag;
  logic  [DRAIN_LANES-1:0][      31:0] s0_partial;
  logic  [DRAIN_LANES-1:0][      31:0] s0_sum;

  prec_e                               streamed_prec;
  logic  [DRAIN_LANES-1:0]             lane_valid;
  logic  [DRAIN_LANES-1:0][ DIM_W-1:0] lane_channel;

  assign streamed_prec = tile.mode_w ? cfg.wgt_prec : cfg.act_prec;

  always_comb begin
    for (int j = 0; j < DRAIN_LANES; j++) begin
      logic [6:0] position;
      position = {beat.upper, 6'(j)};
      if (tile.mode_w) begin
        lane_channel[j] = tile.c0 + DIM_W'(beat.pe);
        lane_valid[j]   = position < tile.pixels && pixel_mask[position[4:0]];
      end else begin
        lane_channel[j] = tile.c0 + DIM_W'(position);
        lane_valid[j]   = position < tile.channels && lane_channel[j] < cfg.out_c;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s0_valid <= 1'b0;
    else s0_valid <= beat_take && beat.top_pass && tile.high_first;
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      s0_spec <= layer_spec && streamed_prec != PREC_INT4;
      s0_int16 <= streamed_prec == PREC_INT16;
      s0_pe <= beat.pe;
      s0_active <= tile.pe_active[beat.pe];
      s0_pe_last <= beat.pe_last;
      s0_tile_last <= beat.tile_last;
      s0_lane_valid <= lane_valid;
      for (int j = 0; j < DRAIN_LANES; j++) begin
        s0_slot[j] <= lane_channel[j][SLOT_W-1:0];
        s0_tag[j] <= lane_channel[j][DIM_W-1:SLOT_W];
        s0_partial[j] <= beat.values[j];
        s0_sum[j] <= sums[sums_read][{beat.upper, 4'(j)}];
      end
    end
  end

  // STAGE 1: OPERANDS
  logic                              s1_valid;
  logic                              s1_spec;
  logic                              s1_int16;
  logic [   PE_IDX_W-1:0]            s1_pe;
  logic                              s1_active;
  logic                              s1_pe_last;
  logic                              s1_tile_last;
  logic [DRAIN_LANES-1:0]            s1_lane_valid;
  logic [DRAIN_LANES-1:0]            s1_usable;  // forwarded with a positive multiplier
  logic [DRAIN_LANES-1:0][TAG_W-1:0] s1_entry_tag;
  logic [DRAIN_LANES-1:0][TAG_W-1:0] s1_lane_tag;
  logic [DRAIN_LANES-1:0][     31:0] s1_partial;
  logic [DRAIN_LANES-1:0][     31:0] s1_bias;
  logic [DRAIN_LANES-1:0][     31:0] s1_sum;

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
      s1_lane_valid <= s0_lane_valid;
      s1_partial <= s0_partial;
      s1_sum <= s0_sum;
      s1_lane_tag <= s0_tag;
      for (int j = 0; j < DRAIN_LANES; j++) begin
        channel_entry_t entry;
        entry = channels[s0_slot[j]];
        s1_bias[j] <= cfg.bias_en ? entry.bias : '0;
        s1_usable[j] <= channel_known[s0_slot[j]] && entry.mult_positive;
        s1_entry_tag[j] <= entry.channel[DIM_W-1:SLOT_W];
      end
    end
  end

  // STAGE 2: BOUNDS
  // R = 8 * (16^m - 1) / 15 * S is 8 S for one remaining position and 2184 S for three, and
  // M = 2^(B-1) * S bounds every partial sum of the output.
  logic                                s2_valid;
  logic                                s2_spec;
  logic [   PE_IDX_W-1:0]              s2_pe;
  logic                                s2_active;
  logic                                s2_pe_last;
  logic                                s2_tile_last;
  logic [DRAIN_LANES-1:0]              s2_lane_valid;
  logic [DRAIN_LANES-1:0]              s2_usable;
  logic [DRAIN_LANES-1:0][BOUND_W-1:0] s2_shifted;  // P + b
  logic [DRAIN_LANES-1:0][BOUND_W-1:0] s2_remaining;  // R
  logic [DRAIN_LANES-1:0][BOUND_W-1:0] s2_worst;  // M + |b|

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
      s2_lane_valid <= s1_lane_valid;
      for (int j = 0; j < DRAIN_LANES; j++) begin
        logic [BOUND_W-1:0] sum;
        logic [BOUND_W-1:0] bias_size;
        // The slot is the low bits of the channel, and the rest tells this channel's entry from one
        // of another window.
        s2_usable[j] <= s1_usable[j] && s1_entry_tag[j] == s1_lane_tag[j];
        sum = BOUND_W'(s1_sum[j]);
        bias_size = s1_bias[j][31] ? BOUND_W'(-$signed({1'b1, s1_bias[j]})) : BOUND_W'(s1_bias[j]);
        s2_shifted[j] <= BOUND_W'($signed(s1_partial[j])) + BOUND_W'($signed(s1_bias[j]));
        if (s1_int16) begin
          s2_remaining[j] <= (sum << 11) + (sum << 7) + (sum << 3);
          s2_worst[j] <= (sum << 15) + bias_size;
        end else begin
          s2_remaining[j] <= sum << 3;
          s2_worst[j] <= (sum << 7) + bias_size;
        end
      end
    end
  end

  // STAGE 3: LANE RULE
  logic                s3_valid;
  logic                s3_drop_ok;  // every valid output of the beat is irrelevant
  logic                s3_holds;  // the beat holds a valid output
  logic [PE_IDX_W-1:0] s3_pe;
  logic                s3_active;
  logic                s3_pe_last;
  logic                s3_tile_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      logic [DRAIN_LANES-1:0] lane_ok;
      for (int j = 0; j < DRAIN_LANES; j++) begin
        logic qualified;
        logic signed [BOUND_W-1:0] upper;
        qualified = s2_usable[j] && s2_worst[j] < WRAP_LIMIT;
        upper = $signed(s2_shifted[j]) + $signed(s2_remaining[j]);
        lane_ok[j] = !s2_lane_valid[j] || (qualified && upper <= 0);
      end
      s3_drop_ok <= s2_spec && &lane_ok;
      s3_holds <= |s2_lane_valid;
      s3_pe <= s2_pe;
      s3_active <= s2_active;
      s3_pe_last <= s2_pe_last;
      s3_tile_last <= s2_tile_last;
    end
  end

  // STAGE 4: GROUPS
  logic [NUM_PE-1:0] group_ok;  // beats of the PE so far allow a drop
  logic [NUM_PE-1:0] group_holds;
  logic [NUM_PE-1:0] group_drop;
  logic [NUM_PE-1:0] final_drop;

  always_comb begin
    final_drop = group_drop;
    if (s3_pe_last) begin
      final_drop[s3_pe] = group_ok[s3_pe] && s3_drop_ok && s3_active &&
          (group_holds[s3_pe] || s3_holds);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      group_ok <= '1;
      group_holds <= '0;
      group_drop <= '0;
    end else if (s3_valid) begin
      if (s3_tile_last) begin
        group_ok <= '1;
        group_holds <= '0;
        group_drop <= '0;
      end else begin
        group_ok[s3_pe] <= s3_pe_last || (group_ok[s3_pe] && s3_drop_ok);
        group_holds[s3_pe] <= !s3_pe_last && (group_holds[s3_pe] || s3_holds);
        group_drop <= final_drop;
      end
    end
  end

  // DECISION
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drop_valid <= 1'b0;
      dropped <= '0;
    end else begin
      drop_valid <= s3_valid && s3_tile_last;
      dropped <= s3_valid && s3_tile_last ? 7'($countones(final_drop)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && s3_tile_last) drop <= final_drop;
  end

endmodule
