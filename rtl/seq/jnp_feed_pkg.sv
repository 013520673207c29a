// Layer plan and word tags shared by the sequencer, the monitor and the distribution network.
package jnp_feed_pkg;
  import jnp_pkg::*;

  // PATCH BUFFER
  localparam int PATCH_BANKS = 8;
  localparam int PATCH_BANK_W = 3;
  localparam int PATCH_WORDS = 512;  // one half, in words
  localparam int PATCH_ADDR_W = 9;
  localparam int PATCH_DIM_W = 8;  // rows or columns of one stride plane

  // WEIGHT BUFFER
  localparam int WEIGHT_BANKS = 8;  // one per lane of a queue fill group
  localparam int WEIGHT_ROWS = 512;  // rows of eight words
  localparam int WEIGHT_ROW_W = 9;

  // FETCH
  localparam int FETCH_DEPTH = 8;  // reserved slots per fetch port, covers SPAD_RD_LATENCY
  localparam int FETCH_COUNT_W = 4;

  // EARLY TILE END
  localparam int SPEC_ID_W = 6;  // high-first tiles between issue and decision, wraps
  localparam int UNIT_W = DIM_W + 2;  // pass and block of a walk, in walk order

  // WORD TAGS
  localparam int TAG_SUPER_LSB = 4;  // [7:4] super-tile number, wraps
  localparam int TAG_NEW_BLOCK = 3;  // activation words: the tile starts a new pixel block
  localparam int TAG_FIRST_GROUP = 3;  // weight words: first group of the tile
  localparam int TAG_TILE_END = 2;  // last patch or last group of the tile
  localparam int TAG_PART_W = 2;  // [1:0] broadcast words: block within a shared word
  localparam int TAG_CHANNEL = 0;  // streamed weight words: the PE holds a channel of the layer
  localparam int TAG_HOLD_WEIGHTS = 1;  // streamed weight words: they serve every tile of the super-tile
  localparam int TAG_HOLD = 0;  // activation words: the patch serves every tile of the super-tile
  localparam int TAG_LAST_CHUNK = 1;  // activation words: the super-tile holds the last channels

  // The two halves of a split weight group are merged order words, whose position is
  // otherwise always 0, so a nonzero position marks the half.
  localparam logic [1:0] POSITION_UPPER = 2'd1;  // word port
  localparam logic [1:0] POSITION_LOWER = 2'd2;  // row port

  typedef struct packed {
    logic depthwise;
    prec_e act_prec;  // as recoded, after any widening
    prec_e wgt_prec;
    logic [1:0] act_widen;  // log2 of recoded words per stored word
    logic [1:0] wgt_widen;
    logic [2:0] act_elems_log2;  // elements of a recoded word
    logic [2:0] wgt_elems_log2;
    logic [1:0] subgroups_log2;  // weight groups per block and tap
    logic [1:0] split_log2;  // blocks that share one weight word
    logic [DIM_W-1:0] blocks;  // input-channel blocks of the reduction
    logic [DIM_W-1:0] act_words;  // stored words per pixel
    logic [DIM_W-1:0] wgt_words;  // stored words per weight tap
    logic [DIM_W-1:0] channels;  // output channels of the layer
    logic [5:0] taps;
    logic [2:0] width_log2;
    logic stride2;
    logic [PATCH_DIM_W-1:0] rows_even;  // patch rows of plane 0 and 1
    logic [PATCH_DIM_W-1:0] rows_odd;  // patch rows of plane 2 and 3
    logic [PATCH_DIM_W-1:0] cols_even;
    logic [PATCH_DIM_W-1:0] cols_odd;
    logic [PATCH_DIM_W-1:0] pitch;  // patch buffer words per plane row
    logic [3:0][PATCH_ADDR_W-1:0] plane_base;
    logic [7:0][PATCH_ADDR_W-1:0] lane_offset;  // lane of a queue fill group to its word
    logic [7:0][PATCH_ADDR_W-1:0] group_offset;  // first pixel of a group to its word
    logic [2:0] pixel_rows_log2;  // mode W tile rows
    logic [2:0] pixel_cols_log2;  // mode W tile columns
    logic hold;  // the patches of all blocks fit one half
    logic [PATCH_ADDR_W-1:0] block_words;  // patch buffer words of one block
    logic hold_weights;  // a mode W super-tile fits the weight buffer
    logic hold_passes;  // and so does a high-first tile
    logic [WEIGHT_ROW_W:0] weight_rows;  // weight buffer rows of a mode W tile
    logic split_weights;  // mode A weight groups are fetched on both ports
  } feed_plan_t;

  // tile record from the planner to the address generators
  typedef struct packed {
    logic                 mode_w;
    logic                 high_first;
    logic [DIM_W-1:0]     y0;           // first pixel of the tile
    logic [DIM_W-1:0]     x0;
    logic [DIM_W-1:0]     c0;
    logic [3:0]           super_id;
    logic                 new_block;    // first tile of its pixel block
    logic                 super_first;  // first tile of its super-tile
    logic                 super_last;   // last tile of its super-tile
    logic                 final_super;  // the super-tile is the last of the layer
    logic [1:0]           order;        // issue count, wraps
    logic [SPEC_ID_W-1:0] spec_id;      // high-first tiles issued before this one, wraps
    logic                 hold_lower;   // predicted to drop, lower passes wait for the decision
  } tile_rec_t;

  // word request from a walker to a fetch port
  typedef struct packed {
    logic                    fetch;  // 0: a zero word without a fetch
    logic [SPAD_WADDR_W-1:0] addr;
    prec_e                   prec;   // as stored
    logic [1:0]              widen;  // log2 of recoded words per stored word
    logic [1:0]              part;   // which of them
    word_meta_t              meta;
  } feed_item_t;

  // Next stride plane that holds words, or 0 when the patch ends. A patch one row high or
  // one column wide has no odd rows or columns.
  function automatic logic [1:0] following_plane(
      input logic stride2, input logic [PATCH_DIM_W-1:0] rows_odd,
      input logic [PATCH_DIM_W-1:0] cols_odd, input logic [1:0] plane);
    logic [1:0] next;
    next = stride2 ? plane + 2'd1 : 2'd0;
    if (next == 2'd1 && cols_odd == '0) next = 2'd2;
    if (next[1] && rows_odd == '0) next = 2'd0;
    if (next == 2'd3 && cols_odd == '0) next = 2'd0;
    return next;
  endfunction

  // A depthwise patch of two rows or more is fetched on both ports, the even rows of every
  // plane on the word port and the odd rows on the row port.
  function automatic logic split_patch(input logic depthwise,
                                       input logic [PATCH_DIM_W-1:0] rows_even);
    return depthwise && rows_even > PATCH_DIM_W'(1);
  endfunction

  // A mode A tile of a layer with split weights fetches its weight groups on both ports. The
  // last tile of a super-tile stays whole to leave the word port free for the next patch,
  // except in the last super-tile of the layer.
  // verilator lint_off UNUSEDSIGNAL
  // The rule reads a few fields of the whole plan and tile record.
  function automatic logic split_groups(input feed_plan_t plan, input tile_rec_t tile);
    // verilator lint_on UNUSEDSIGNAL
    return plan.split_weights && !tile.mode_w && (!tile.super_last || tile.final_super);
  endfunction

  // highest slice position of the streamed operand, the first pass of a high-first tile
  function automatic logic [1:0] top_position(input logic [2:0] streamed_elems_log2);
    return 2'((3'd1 << (3'd5 - streamed_elems_log2)) - 3'd1);
  endfunction

  // Passes run from the top position down, so the inverted pass leads the key.
  function automatic logic [UNIT_W-1:0] unit_key(input logic [1:0] pass,
                                                 input logic [DIM_W-1:0] block);
    return {~pass, block};
  endfunction

  function automatic logic [2:0] elems_log2(input prec_e prec);
    case (prec)
      PREC_INT4: return 3'd5;
      PREC_INT8: return 3'd4;
      default:   return 3'd3;
    endcase
  endfunction

  // ceiling of log2, saturated at 6
  function automatic logic [2:0] span_log2(input logic [DIM_W-1:0] value);
    for (int i = 0; i < 6; i++) begin
      if (value <= (DIM_W'(1) << i)) return 3'(i);
    end
    return 3'd6;
  endfunction

  // PIXELS OF A TILE
  function automatic logic [NUM_PE-1:0] pixel_mask(
      input logic [2:0] width_log2, input logic [6:0] rows_left, input logic [6:0] cols_left);
    logic [NUM_PE-1:0] mask;
    for (int i = 0; i < NUM_PE; i++) begin
      logic [6:0] row;
      logic [6:0] col;
      row = 7'(i >> width_log2);
      col = 7'(i) & ((7'd1 << width_log2) - 7'd1);
      mask[i] = row < rows_left && col < cols_left;
    end
    return mask;
  endfunction

  function automatic logic [6:0] clip_left(input logic [DIM_W-1:0] size,
                                           input logic [DIM_W-1:0] first);
    logic [DIM_W-1:0] left;
    left = size - first;
    return left > DIM_W'(NUM_PE) ? 7'(NUM_PE) : 7'(left);
  endfunction

endpackage
