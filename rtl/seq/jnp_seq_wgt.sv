// Requests the weight words of every tile in reduction order, as broadcast or streamed words.
module jnp_seq_wgt
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter bit UPPER = 1'b0  // walks the upper lanes of split groups only
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    // verilator lint_off UNUSEDSIGNAL
    // The plan and the layer serve every walker, and each reads its own fields.
    input layer_t     cfg,
    input feed_plan_t plan,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      tile_valid,
    output logic      tile_pop,
    // verilator lint_off UNUSEDSIGNAL
    // Weights depend on the channels of a tile and its place in the super-tile only.
    input  tile_rec_t tile,
    // verilator lint_on UNUSEDSIGNAL

    output logic       item_valid,
    input  logic       item_ready,
    output feed_item_t item,

    // EARLY TILE END
    input  logic              cut,         // the tile was dropped while walked
    input  logic [UNIT_W-1:0] cut_target,  // last unit walked before the closing one
    output logic [UNIT_W-1:0] unit,        // pass and block being walked
    input  logic              decided,     // the decision on the tile has arrived
    input  logic              dropped,     // and it dropped the tile
    output logic              waiting,

    output logic idle
);

  localparam int CALC_W = 24;

  typedef enum logic [2:0] {
    WGT_IDLE,
    WGT_TILE,
    WGT_BASE,
    WGT_GROUP,
    WGT_WORDS,
    WGT_WAIT
  } wgt_state_e;

  wgt_state_e              state;
  logic       [      15:0] channel_stride;  // words from one output channel to the next
  logic       [CALC_W-1:0] channel_offset;
  logic       [CALC_W-1:0] tile_base;
  logic       [CALC_W-1:0] tap_base;
  logic       [CALC_W-1:0] addr;
  logic       [ DIM_W-1:0] block;
  logic       [       5:0] tap;
  logic       [       1:0] subgroup;
  logic       [       5:0] lane;  // output channel within the group
  logic       [ DIM_W-1:0] channel;
  logic       [       1:0] pass;  // slice position of a high-first pass, 0 in merged order
  logic       [       1:0] first_pass;

  // LAYER CONSTANTS
  always_ff @(posedge clk) begin
    channel_stride <= 16'(plan.taps * plan.wgt_words);
  end

  // SPLIT GROUPS
  // The row port takes the lower half of the lanes of a split group and the word port the
  // upper half, so both fetch one word a cycle for the same group.
  localparam logic [5:0] HALF_LANES = 6'(LANES / 2);

  logic             split;
  logic [      5:0] first_lane;
  logic [DIM_W-1:0] first_channel;

  assign split = split_groups(plan, tile);
  assign first_lane = UPPER && split ? HALF_LANES : '0;
  assign first_channel = tile.c0 | DIM_W'(first_lane);

  // GROUP POSITION
  logic [      5:0] group_size;
  logic             last_lane;
  logic             last_subgroup;
  logic             last_tap;
  logic             last_block;
  logic             last_group;
  logic [DIM_W-1:0] channel_block;
  logic [DIM_W-1:0] stored_word;
  logic [      1:0] part;
  logic [      1:0] shared_part;

  // In mode W every PE streams the weights of its own channel, one word per weight block
  // and tap, so a group spans the 64 channels of the tile.
  assign group_size = plan.depthwise ? 6'd1 : 6'd1 << plan.wgt_elems_log2;
  assign last_lane = tile.mode_w ? lane == 6'(NUM_PE - 1)
      : split ? lane == first_lane + HALF_LANES - 1'b1 : lane == group_size - 1'b1;
  assign last_subgroup = tile.mode_w || subgroup == (2'd1 << plan.subgroups_log2) - 2'd1;
  assign last_tap = tap == plan.taps - 1'b1;
  assign last_block = plan.depthwise
      || block == (tile.mode_w ? plan.wgt_words : plan.blocks) - 1'b1;
  assign last_group = last_subgroup && last_tap && last_block;

  // CLOSING UNIT
  logic             jump;
  logic [DIM_W-1:0] final_block;

  assign unit = unit_key(pass, block);
  assign final_block = (tile.mode_w ? plan.wgt_words : plan.blocks) - 1'b1;
  assign jump = cut && unit >= cut_target && !(pass == '0 && last_block);

  // A conv block narrower than a weight word reads the word once per block, and a
  // depthwise group may take half or a quarter of a word when the weights are widened.
  always_comb begin
    channel_block = tile.c0 >> plan.wgt_elems_log2;
    part = '0;
    shared_part = 2'(block) & ((2'd1 << plan.split_log2) - 2'd1);
    if (plan.depthwise) begin
      stored_word = channel_block >> plan.wgt_widen;
      part = 2'(channel_block) & ((2'd1 << plan.wgt_widen) - 2'd1);
    end else if (tile.mode_w) begin
      stored_word = block;
    end else if (plan.split_log2 != '0) begin
      stored_word = block >> plan.split_log2;
    end else begin
      stored_word = (block << plan.subgroups_log2) | DIM_W'(subgroup);
    end
  end

  // HELD WEIGHTS
  // When the weights of a mode W super-tile in merged order fit the weight buffer of the
  // distribution network, its first tile sends them once and the other tiles send nothing.
  // A held high-first tile sends its top pass, and the buffer replays it for the others.
  logic hold;
  logic reuse;
  logic passes_held;
  logic walk_end;  // the last pass this walk sends
  logic skip;  // the tile is popped without a walk

  assign hold = tile.mode_w && (tile.high_first ? plan.hold_passes : plan.hold_weights);
  assign reuse = hold && !tile.high_first && !tile.super_first;
  assign passes_held = hold && tile.high_first;
  assign walk_end = pass == '0 || passes_held;
  assign skip = UPPER ? !split : reuse;

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= WGT_IDLE;
    end else begin
      case (state)
        WGT_IDLE:  if (tile_valid && !skip) state <= WGT_TILE;
        WGT_TILE:  state <= WGT_BASE;
        WGT_BASE:  state <= WGT_GROUP;
        WGT_GROUP: state <= WGT_WORDS;
        WGT_WORDS: begin
          if (item_ready && last_lane) begin
            if (last_group && walk_end) state <= WGT_IDLE;
            else if (last_group && pass == first_pass && tile.hold_lower) state <= WGT_WAIT;
            else state <= WGT_GROUP;
          end
        end
        WGT_WAIT:  if (decided) state <= WGT_GROUP;
        default:   state <= WGT_IDLE;
      endcase
    end
  end

  assign tile_pop = state == WGT_WORDS && item_ready && last_lane && last_group && walk_end
      || state == WGT_IDLE && tile_valid && reuse && item_ready
      || state == WGT_IDLE && tile_valid && UPPER && !split;

  always_ff @(posedge clk) begin
    case (state)
      WGT_TILE: begin
        channel_offset <= plan.depthwise ? '0 : CALC_W'(first_channel * channel_stride);
        block <= '0;
        tap <= '0;
        subgroup <= '0;
        pass <= tile.high_first ? top_position(
            tile.mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
        ) : '0;
        first_pass <= tile.high_first ? top_position(
            tile.mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
        ) : '0;
      end
      WGT_BASE: begin
        tile_base <= channel_offset + CALC_W'(cfg.wgt_base >> 4);
        tap_base  <= channel_offset + CALC_W'(cfg.wgt_base >> 4);
      end
      WGT_GROUP: begin
        addr <= tap_base + CALC_W'(stored_word);
        lane <= first_lane;
        channel <= first_channel;
      end
      WGT_WORDS: begin
        if (item_ready) begin
          lane <= lane + 1'b1;
          channel <= channel + 1'b1;
          addr <= addr + CALC_W'(channel_stride);
          if (last_lane) begin
            if (!last_subgroup) begin
              subgroup <= subgroup + 1'b1;
            end else if (!last_tap) begin
              subgroup <= '0;
              tap <= tap + 1'b1;
              tap_base <= tap_base + CALC_W'(plan.wgt_words);
            end else begin
              subgroup <= '0;
              tap <= '0;
              tap_base <= tile_base;
              block <= last_block ? '0 : block + 1'b1;
              if (last_block) pass <= pass - 1'b1;
              if (jump) begin
                block <= final_block;
                pass  <= '0;
              end
            end
          end
        end
      end
      WGT_WAIT: begin
        if (decided && dropped) begin
          block <= final_block;
          pass  <= '0;
        end
      end
      default: ;
    endcase
  end

  // WORD REQUEST
  assign item_valid = state == WGT_WORDS;

  always_comb begin
    item = '0;
    // A reused tile pops with the fetch ready but requests nothing, so the fetch flag must not
    // keep the channel of the last walk, which would make the pop wait for a scratchpad grant.
    item.fetch = state == WGT_WORDS && channel < plan.channels && stored_word < plan.wgt_words;
    item.addr = SPAD_WADDR_W'(addr);
    item.prec = cfg.wgt_prec;
    item.widen = plan.wgt_widen;
    item.part = part;

    item.meta.operand = 1'b1;
    item.meta.first = lane == first_lane;
    item.meta.last = last_lane;
    item.meta.tag[7:TAG_SUPER_LSB] = tile.super_id;
    item.meta.high_first = tile.high_first;
    item.meta.position = !split ? pass : UPPER ? POSITION_UPPER : POSITION_LOWER;
    item.meta.pass_end = last_group;
    item.meta.tag[TAG_FIRST_GROUP] = block == '0 && tap == '0 && subgroup == '0
        && pass == first_pass;
    item.meta.tag[TAG_TILE_END] = last_group && walk_end;
    item.meta.super_end = (tile.super_last || hold && !tile.high_first) && last_group && walk_end
        && last_lane;

    // A mode A super-tile of INT4 weights has at most two tiles. With a held patch the last
    // tile sends no activation words, so the upper lanes of the first tile end the super-tile
    // on the word port unless the last tile is split too.
    if (UPPER) begin
      item.meta.super_end = (tile.super_last || plan.hold && !tile.final_super) && last_group
          && last_lane;
    end
    item.meta.tag[TAG_PART_W-1:0] = shared_part;
    if (tile.mode_w) begin
      item.meta.tag[TAG_NEW_BLOCK] = tile.new_block && block == '0 && tap == '0
          && pass == first_pass;
      item.meta.tag[TAG_PART_W-1:0] = '0;
      item.meta.tag[TAG_CHANNEL] = channel < plan.channels;
      item.meta.tag[TAG_HOLD_WEIGHTS] = hold;
    end
  end

  assign idle = state == WGT_IDLE;
  assign waiting = state == WGT_WAIT;

endmodule
