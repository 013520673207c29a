// Requests the activation words of every tile, by patch in mode A and by tap in mode W.
module jnp_seq_act
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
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
    // The issue count of a record serves the path select only.
    input  tile_rec_t tile,
    // verilator lint_on UNUSEDSIGNAL

    output logic       item_valid,
    input  logic       item_ready,
    output feed_item_t item,

    // ODD PATCH ROWS, on the row port
    output logic       odd_valid,
    input  logic       odd_ready,
    output feed_item_t odd,

    // EARLY TILE END
    input  logic              cut,         // the tile was dropped while walked
    input  logic [UNIT_W-1:0] cut_target,  // last unit walked before the closing one
    output logic [UNIT_W-1:0] unit,        // pass and block being walked
    input  logic              decided,     // the decision on the tile has arrived
    input  logic              dropped,     // and it dropped the tile
    output logic              waiting,

    output logic idle
);

  localparam int CALC_W = 24;  // signed word addresses and positions around padding
  localparam int POS_W = 18;  // signed input rows and columns

  typedef enum logic [3:0] {
    ACT_IDLE,
    ACT_ORIGIN,
    ACT_PRODUCT,
    ACT_SUM,
    ACT_BASE,
    ACT_PLANE,
    ACT_LIMITS,
    ACT_WORDS,
    ACT_WAIT
  } act_state_e;

  act_state_e                    state;
  logic        [           15:0] row_pitch;  // words per input row
  logic signed [     CALC_W-1:0] step_x;
  logic signed [     CALC_W-1:0] step_y;
  logic signed [     CALC_W-1:0] step_pair;  // two patch rows
  logic signed [     CALC_W-1:0] step_odd_plane;  // to row 1 of an odd-row plane
  logic signed [      POS_W-1:0] rows_end;  // past the last input row, rounded up to the stride
  logic signed [      POS_W-1:0] cols_end;
  logic signed [      POS_W-1:0] tile_y;  // input row of patch row 0
  logic signed [      POS_W-1:0] tile_x;
  logic signed [     CALC_W-1:0] tile_y_words;
  logic signed [     CALC_W-1:0] tile_x_words;
  logic signed [     CALC_W-1:0] tile_offset;
  logic signed [     CALC_W-1:0] tile_addr;
  logic signed [      POS_W-1:0] plane_y;
  logic signed [      POS_W-1:0] plane_x;
  logic signed [     CALC_W-1:0] plane_row_part;
  logic signed [     CALC_W-1:0] plane_col_part;
  logic signed [     CALC_W-1:0] plane_odd_part;
  logic signed [     CALC_W-1:0] row_addr;
  logic signed [     CALC_W-1:0] addr;
  logic        [      DIM_W-1:0] block;
  logic        [            1:0] plane;
  logic        [PATCH_DIM_W-1:0] col;
  logic        [PATCH_DIM_W-1:0] row;
  logic        [PATCH_DIM_W-1:0] row_first;  // patch rows of the plane that lie inside the image
  logic        [PATCH_DIM_W-1:0] row_stop;
  logic        [PATCH_DIM_W-1:0] col_first;
  logic        [PATCH_DIM_W-1:0] col_stop;

  // ODD ROW CURSOR
  logic signed [     CALC_W-1:0] odd_row_addr;
  logic signed [     CALC_W-1:0] odd_word_addr;
  logic        [PATCH_DIM_W-1:0] odd_row;
  logic        [PATCH_DIM_W-1:0] odd_col;
  logic                          even_done;  // the cursor has sent its rows of the plane
  logic                          odd_done;

  // MODE W GROUPS
  logic        [            3:0] kernel_y;
  logic        [            3:0] kernel_x;
  logic        [            1:0] piece;  // activation word within a weight block
  logic signed [     CALC_W-1:0] tap_row_words;
  logic signed [     CALC_W-1:0] tap_col_words;
  logic        [PATCH_DIM_W-1:0] frame_rows;  // tile rows and columns inside the output
  logic        [PATCH_DIM_W-1:0] frame_cols;
  logic                          word_ok;  // the activation word lies inside the channels

  // HIGH-FIRST PASSES
  // A high-first tile is walked once per slice position of its streamed operand, highest
  // first, and a merged tile once at position 0.
  logic        [            1:0] pass;
  logic        [            1:0] first_pass;
  logic                          pass_done;  // the walk is in the last plane of its pass
  logic                          pass_group;  // the word belongs to the last group of its pass

  // LAYER CONSTANTS
  always_ff @(posedge clk) begin
    row_pitch <= 16'(cfg.in_w * plan.act_words);
    step_x <= CALC_W'(plan.act_words) <<< plan.stride2;
    step_y <= CALC_W'(row_pitch) <<< plan.stride2;
    step_pair <= step_y <<< 1;
    step_odd_plane <= CALC_W'(row_pitch) + step_y;
    rows_end <= POS_W'(cfg.in_h) + POS_W'(plan.stride2);
    cols_end <= POS_W'(cfg.in_w) + POS_W'(plan.stride2);
  end

  // HELD PATCH
  // When the patches of all blocks fit one half of the patch buffer, the first tile of a
  // mode A super-tile in merged order sends them once and the other tiles send nothing.
  // A high-first tile of such a layer sends its top pass, and then a marker for every unit
  // of its lower passes, a single word without a fetch from which the patch buffer issues
  // that block of the held top pass again at the marker's position.
  logic hold;
  logic reuse;
  logic passes_held;
  logic marker;

  assign hold = plan.hold && !tile.mode_w && !tile.high_first;
  assign reuse = hold && tile.c0[5:0] != '0;
  assign passes_held = plan.hold && !tile.mode_w && tile.high_first;
  assign marker = passes_held && pass != first_pass;

  // PLANE AND BLOCK
  logic                   y_odd;
  logic                   x_odd;
  logic [PATCH_DIM_W-1:0] plane_rows;
  logic [PATCH_DIM_W-1:0] plane_cols;
  logic                   last_plane;
  logic [            1:0] next_plane;
  logic                   last_block;
  logic [      DIM_W-1:0] channel_block;
  logic [      DIM_W-1:0] stored_word;
  logic [            1:0] part;

  assign y_odd = plane[1];
  assign x_odd = plane[0];
  assign plane_rows = tile.mode_w ? PATCH_DIM_W'(1) << plan.pixel_rows_log2
      : y_odd ? plan.rows_odd : plan.rows_even;
  assign plane_cols = tile.mode_w ? PATCH_DIM_W'(1) << plan.pixel_cols_log2
      : x_odd ? plan.cols_odd : plan.cols_even;
  assign next_plane = marker ? 2'd0 : following_plane(
      plan.stride2, plan.rows_odd, plan.cols_odd, plane
  );
  assign last_plane = next_plane == 2'd0;
  assign last_block = plan.depthwise || block == plan.blocks - 1'b1;

  // A mode W group is one activation word of every pixel of the tile, for one weight block,
  // tap and piece. A weight block wider than an activation word takes several pieces, and
  // a narrower one takes part of a word.
  logic             last_piece;
  logic             last_tap;
  logic             last_group;
  logic [DIM_W-1:0] pixel_word;
  logic [      1:0] pixel_part;

  assign last_piece = piece == (2'd1 << plan.split_log2) - 2'd1;
  assign last_tap   = kernel_y == cfg.kernel_h - 1'b1 && kernel_x == cfg.kernel_w - 1'b1;
  assign last_group = last_piece && last_tap && block == plan.wgt_words - 1'b1;
  assign pixel_word = (block << plan.split_log2 | DIM_W'(piece)) >> plan.subgroups_log2;
  assign pixel_part = 2'(block) & ((2'd1 << plan.subgroups_log2) - 2'd1);

  assign pass_done  = tile.mode_w ? last_group : last_plane && last_block;
  assign pass_group = tile.mode_w ? last_group : last_block;

  // CLOSING UNIT
  // A cut tile skips from the target unit to the last block of pass 0, which carries the
  // flags that close the tile. Both walkers stop at the same unit, so rows and queue words
  // still pair up.
  logic             jump;
  logic [DIM_W-1:0] final_block;

  assign unit = unit_key(pass, block);
  assign final_block = (tile.mode_w ? plan.wgt_words : plan.blocks) - 1'b1;
  assign jump = cut && unit >= cut_target && !(pass == '0 && block == final_block);

  // A depthwise tile reads the one block of its channel group, possibly half or a quarter
  // of a stored word when the activations are widened.
  assign channel_block = plan.depthwise ? tile.c0 >> plan.wgt_elems_log2 : block;
  assign stored_word = channel_block >> plan.act_widen;
  assign part = 2'(channel_block) & ((2'd1 << plan.act_widen) - 2'd1);

  // LIMITS
  // Patch rows before the image or past it are padding, found once per plane so that
  // a word request only compares counters.
  function automatic logic [PATCH_DIM_W-1:0] clip(input logic signed [POS_W-1:0] count);
    if (count < 0) return '0;
    if (count > POS_W'(255)) return '1;
    return PATCH_DIM_W'(count);
  endfunction

  function automatic logic [PATCH_DIM_W-1:0] limit(input logic [PATCH_DIM_W-1:0] count,
                                                   input logic bounded,
                                                   input logic [PATCH_DIM_W-1:0] bound);
    return bounded && bound < count ? bound : count;
  endfunction

  // WALK
  // A split patch walks the even rows of a plane with the first cursor and the odd rows with
  // the second, and the plane ends once both have sent their rows.
  logic                 split;
  logic                 last_col;
  logic                 last_row;
  logic                 odd_last_col;
  logic                 odd_last_row;
  logic                 odd_last_plane;
  logic                 even_take;
  logic                 odd_take;
  logic                 plane_end;
  logic [PATCH_DIM_W:0] row_step;

  assign split = split_patch(plan.depthwise, plan.rows_even) && !tile.mode_w;
  assign row_step = split ? (PATCH_DIM_W + 1)'(2) : (PATCH_DIM_W + 1)'(1);
  assign last_col = marker || col == plane_cols - 1'b1;
  assign last_row = marker || {1'b0, row} + row_step >= {1'b0, plane_rows};
  assign odd_last_col = odd_col == plane_cols - 1'b1;
  assign odd_last_row = {1'b0, odd_row} + row_step >= {1'b0, plane_rows};

  // Only the planes of odd patch rows can be one row high, and they come last.
  assign odd_last_plane = last_plane || next_plane >= 2'd2 && plan.rows_odd < PATCH_DIM_W'(2);

  assign even_take = item_valid && item_ready;
  assign odd_take = odd_valid && odd_ready;
  assign plane_end = state == ACT_WORDS && (even_done || even_take && last_col && last_row)
      && (odd_done || odd_take && odd_last_col && odd_last_row);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ACT_IDLE;
    end else begin
      case (state)
        ACT_IDLE:    if (tile_valid && !reuse) state <= ACT_ORIGIN;
        ACT_ORIGIN:  state <= ACT_PRODUCT;
        ACT_PRODUCT: state <= ACT_SUM;
        ACT_SUM:     state <= ACT_BASE;
        ACT_BASE:    state <= ACT_PLANE;
        ACT_PLANE:   state <= ACT_LIMITS;
        ACT_LIMITS:  state <= ACT_WORDS;
        ACT_WORDS: begin
          if (plane_end) begin
            if (pass_done && pass == '0) state <= ACT_IDLE;
            else if (pass_done && pass == first_pass && tile.hold_lower) state <= ACT_WAIT;
            else state <= ACT_PLANE;
          end
        end
        ACT_WAIT:    if (decided) state <= ACT_PLANE;
        default:     state <= ACT_IDLE;
      endcase
    end
  end

  assign tile_pop = plane_end && pass_done && pass == '0
      || state == ACT_IDLE && tile_valid && reuse && item_ready;

  always_ff @(posedge clk) begin
    case (state)
      ACT_ORIGIN: begin
        tile_y <= (POS_W'(tile.y0) <<< plan.stride2) - POS_W'(cfg.pad_top);
        tile_x <= (POS_W'(tile.x0) <<< plan.stride2) - POS_W'(cfg.pad_left);
        block <= '0;
        plane <= '0;
        pass <= tile.high_first ? top_position(
            tile.mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
        ) : '0;
        first_pass <= tile.high_first ? top_position(
            tile.mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
        ) : '0;
        kernel_y <= '0;
        kernel_x <= '0;
        piece <= '0;
        tap_row_words <= '0;
        tap_col_words <= '0;
        frame_rows <= clip(POS_W'(cfg.out_h) - POS_W'(tile.y0));
        frame_cols <= clip(POS_W'(cfg.out_w) - POS_W'(tile.x0));
      end
      ACT_PRODUCT: begin
        tile_y_words <= CALC_W'(tile_y * $signed({1'b0, row_pitch}));
        tile_x_words <= CALC_W'(tile_x * $signed({1'b0, plan.act_words}));
      end
      ACT_SUM:  tile_offset <= tile_y_words + tile_x_words;
      ACT_BASE: tile_addr <= tile_offset + CALC_W'(cfg.act_base >> 4);
      ACT_PLANE: begin
        if (tile.mode_w) begin
          plane_y <= tile_y + POS_W'(kernel_y);
          plane_x <= tile_x + POS_W'(kernel_x);
          plane_row_part <= tile_addr + tap_row_words;
          plane_col_part <= tap_col_words + CALC_W'(pixel_word);
          word_ok <= pixel_word < plan.act_words;
        end else begin
          plane_y <= tile_y + POS_W'(y_odd);
          plane_x <= tile_x + POS_W'(x_odd);
          plane_row_part <= tile_addr + (y_odd ? CALC_W'(row_pitch) : '0);
          plane_odd_part <= tile_addr + (y_odd ? step_odd_plane : step_y);
          plane_col_part <= CALC_W'(stored_word) + (x_odd ? CALC_W'(plan.act_words) : '0);
          word_ok <= 1'b1;
        end
      end
      ACT_LIMITS: begin
        row_first <= plane_y < 0 ? clip(
            (~plane_y + POS_W'(plan.stride2) + 1'b1) >>> plan.stride2
        ) : '0;
        row_stop <= limit(clip((rows_end - plane_y) >>> plan.stride2), tile.mode_w, frame_rows);
        col_first <= plane_x < 0 ? clip(
            (~plane_x + POS_W'(plan.stride2) + 1'b1) >>> plan.stride2
        ) : '0;
        col_stop <= limit(clip((cols_end - plane_x) >>> plan.stride2), tile.mode_w, frame_cols);
        row_addr <= plane_row_part + plane_col_part;
        addr <= plane_row_part + plane_col_part;
        row <= '0;
        col <= '0;
        odd_row_addr <= plane_odd_part + plane_col_part;
        odd_word_addr <= plane_odd_part + plane_col_part;
        odd_row <= PATCH_DIM_W'(1);
        odd_col <= '0;
        even_done <= 1'b0;
        odd_done <= !split || plane_rows < PATCH_DIM_W'(2);
      end
      ACT_WORDS: begin
        if (even_take) begin
          if (!last_col) begin
            col  <= col + 1'b1;
            addr <= addr + step_x;
          end else if (!last_row) begin
            col <= '0;
            row <= row + PATCH_DIM_W'(row_step);
            if (split) begin
              row_addr <= row_addr + step_pair;
              addr <= row_addr + step_pair;
            end else begin
              row_addr <= row_addr + step_y;
              addr <= row_addr + step_y;
            end
          end else begin
            even_done <= 1'b1;
          end
        end
        if (odd_take) begin
          if (!odd_last_col) begin
            odd_col <= odd_col + 1'b1;
            odd_word_addr <= odd_word_addr + step_x;
          end else if (!odd_last_row) begin
            odd_col <= '0;
            odd_row <= odd_row + PATCH_DIM_W'(2);
            odd_row_addr <= odd_row_addr + step_pair;
            odd_word_addr <= odd_row_addr + step_pair;
          end else begin
            odd_done <= 1'b1;
          end
        end
        if (plane_end) begin
          if (tile.mode_w) begin
            piece <= last_piece ? '0 : piece + 1'b1;
            if (last_piece) begin
              if (kernel_x != cfg.kernel_w - 1'b1) begin
                kernel_x <= kernel_x + 1'b1;
                tap_col_words <= tap_col_words + CALC_W'(plan.act_words);
              end else if (kernel_y != cfg.kernel_h - 1'b1) begin
                kernel_x <= '0;
                kernel_y <= kernel_y + 1'b1;
                tap_col_words <= '0;
                tap_row_words <= tap_row_words + CALC_W'(row_pitch);
              end else begin
                kernel_x <= '0;
                kernel_y <= '0;
                tap_col_words <= '0;
                tap_row_words <= '0;
                block <= last_group ? '0 : block + 1'b1;
                if (last_group) pass <= pass - 1'b1;
                if (jump) begin
                  block <= final_block;
                  pass  <= '0;
                end
              end
            end
          end else begin
            plane <= next_plane;
            if (last_plane) block <= last_block ? '0 : block + 1'b1;
            if (last_plane && last_block) pass <= pass - 1'b1;
            if (last_plane && jump) begin
              block <= final_block;
              pass  <= '0;
            end
          end
        end
      end
      ACT_WAIT: begin
        if (decided && dropped) begin
          block <= final_block;
          pass  <= '0;
        end
      end
      default:  ;
    endcase
  end

  // WORD REQUEST
  logic first_word;
  logic last_word;

  assign first_word = plane == '0 && row == '0 && col == '0;
  assign last_word  = last_plane && last_row && last_col;

  assign item_valid = state == ACT_WORDS && !even_done;

  always_comb begin
    item = '0;
    item.fetch = row >= row_first && row < row_stop && col >= col_first && col < col_stop
        && word_ok && state == ACT_WORDS && !marker;
    item.addr = SPAD_WADDR_W'(addr);
    item.prec = cfg.act_prec;
    item.widen = plan.act_widen;
    item.part = part;

    item.meta.operand = 1'b0;
    item.meta.first = first_word;
    item.meta.last = last_word;
    item.meta.tag[7:TAG_SUPER_LSB] = tile.super_id;
    item.meta.high_first = tile.high_first;
    item.meta.position = pass;
    item.meta.pass_end = pass_group;
    item.meta.tag[TAG_NEW_BLOCK] = tile.new_block && block == '0 && pass == first_pass;
    item.meta.tag[TAG_TILE_END] = pass_group && pass == '0;
    item.meta.super_end = (tile.super_last || hold) && pass_done && pass == '0 && last_row
        && last_col;
    if (hold) begin
      item.meta.first = first_word && block == '0;
      item.meta.last = last_word && last_block;
      item.meta.tag[TAG_TILE_END] = 1'b1;
      item.meta.tag[TAG_HOLD] = 1'b1;
      item.meta.tag[TAG_LAST_CHUNK] = tile.c0 + DIM_W'(NUM_PE) >= plan.channels;
    end
    if (passes_held) begin
      item.meta.tag[TAG_HOLD] = 1'b1;
      if (!marker) begin
        item.meta.first = first_word && block == '0;
        item.meta.last  = last_word && last_block;
      end
    end
    if (tile.mode_w) begin
      item.meta.first = row == '0 && col == '0;
      item.meta.last = last_row && last_col;
      item.meta.tag[TAG_FIRST_GROUP] = block == '0 && kernel_y == '0 && kernel_x == '0
          && piece == '0 && pass == first_pass;
      item.meta.tag[TAG_PART_W-1:0] = pixel_part;
    end
  end

  // ODD ROW REQUEST
  // The odd rows of a split patch end on their own last word, which is in the last plane
  // that has two rows or more.
  logic odd_last_word;

  assign odd_last_word = odd_last_plane && odd_last_row && odd_last_col;

  assign odd_valid = state == ACT_WORDS && !odd_done;

  always_comb begin
    odd = '0;
    odd.fetch = odd_row >= row_first && odd_row < row_stop && odd_col >= col_first
        && odd_col < col_stop && state == ACT_WORDS;
    odd.addr = SPAD_WADDR_W'(odd_word_addr);
    odd.prec = cfg.act_prec;
    odd.widen = plan.act_widen;
    odd.part = part;

    odd.meta.operand = 1'b0;
    odd.meta.first = plane == '0 && odd_row == PATCH_DIM_W'(1) && odd_col == '0;
    odd.meta.last = odd_last_word;
    odd.meta.tag[7:TAG_SUPER_LSB] = tile.super_id;
    odd.meta.pass_end = pass_group;
    odd.meta.tag[TAG_NEW_BLOCK] = tile.new_block;
    odd.meta.tag[TAG_TILE_END] = 1'b1;
    odd.meta.super_end = tile.super_last && odd_last_word;
  end

  assign idle = state == ACT_IDLE;
  assign waiting = state == ACT_WAIT;

endmodule
