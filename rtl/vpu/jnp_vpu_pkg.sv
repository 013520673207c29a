// Sizes and types shared by the post-processor modules.
package jnp_vpu_pkg;
  import jnp_pkg::*;

  // LANES AND STAGES
  localparam int LANES_OUT = DRAIN_LANES;  // outputs per beat
  localparam int LANE_STAGES = 20;  // operand register to saturated result
  localparam int OUT_VALUE_W = 16;
  localparam int TABLE_VALUE_W = 40;  // table product over 256 plus offset

  // ACTIVATION TABLE
  localparam int TABLE_SEGMENTS = 16;
  localparam int TABLE_IDX_W = 4;

  // PARAMETER WINDOWS
  localparam int WINDOW_CHANNELS = 64;
  localparam int WINDOW_GROUPS = WINDOW_CHANNELS / LANES_OUT;  // 4
  localparam int WINDOW_SLOTS = 2;
  localparam int WINDOW_IDX_W = DIM_W - 6;  // window number of a channel
  localparam int PARAM_ROWS = WINDOW_SLOTS * WINDOW_GROUPS;  // 8
  localparam int PARAM_ROW_W = $clog2(PARAM_ROWS);

  // OUTPUT WRITES
  localparam int PACK_WORDS = 2;  // a beat touches at most two words
  localparam int PACK_W = PACK_WORDS * SPAD_WORD_W;
  localparam int PACK_NIBBLES = PACK_W / 4;
  localparam int PACK_BYTES = PACK_W / 8;
  localparam int WRITE_PORTS = 2;
  localparam int WORD_QUEUE_DEPTH = 16;
  localparam int HOLD_ENTRIES = 4;  // partial output words waiting for their other bytes

  // ELEMENTWISE OPERANDS
  localparam int READ_PORTS = 2;
  localparam int OPERAND_SLOTS = 16;  // words in flight or buffered, per operand
  localparam int SLOT_IDX_W = $clog2(OPERAND_SLOTS);
  localparam int ADDR_QUEUE_DEPTH = 4;
  localparam int SOON_FIRST = 2;  // first word past the queue head kept clear of writes
  localparam int SOON_WORDS = 2;

  // POOLING
  localparam int POOL_ENTRIES = 640;  // partial windows of 16 channels
  localparam int POOL_ADDR_W = $clog2(POOL_ENTRIES);
  localparam int POOL_SUM_W = 20;  // nine INT16 values
  localparam int POOL_COUNT_W = 4;
  localparam int POOL_HALVES = 2;  // INT16 weights give beats of 8 channels
  localparam int HALF_LANES = LANES_OUT / POOL_HALVES;
  localparam int POOL_MAG_W = POOL_SUM_W - 1;
  localparam int POOL_SLOT_W = 4;  // pooled-row slot, at most 10
  localparam int SEVENFOLD_W = POOL_MAG_W + 3;
  localparam int NINTH_SUM_W = 28;  // upper term of the reciprocal, 65 * 7 * magnitude

  // partial window of one channel group
  typedef struct packed {
    logic [POOL_HALVES-1:0][POOL_COUNT_W-1:0] count;  // pixels seen per half, 0 when free
    logic [LANES_OUT-1:0][POOL_SUM_W-1:0]     sums;   // running sum or maximum
  } pool_entry_t;

  localparam int POOL_ENTRY_W = $bits(pool_entry_t);

  // pixel and first channel of a result beat
  typedef struct packed {
    logic [DIM_W-1:0] y;
    logic [DIM_W-1:0] x;
    logic [DIM_W-1:0] c0;
  } beat_position_t;

  // requantization entry of one channel
  typedef struct packed {
    logic [31:0] bias;
    logic [31:0] multiplier;
    logic [5:0]  shift;
  } quant_param_t;

  localparam int QUANT_PARAM_W = $bits(quant_param_t);

  // placement of one beat in the output words
  typedef struct packed {
    logic [LANES_OUT-1:0]    lane_valid;
    logic                    last;            // last beat of the layer
    logic [4:0]              nibble_shift;    // first element, in nibbles from the word start
    logic                    fill;            // zero the padding after the pixel's last channel
    logic [6:0]              fill_start;      // first nibble to zero
    logic                    fill_to_second;  // padding runs to the end of the second word
    logic [SPAD_WADDR_W-1:0] addr;            // first word
  } pack_meta_t;

  // source of a scratchpad read, carried until its response
  typedef enum logic [1:0] {
    READ_PARAM  = 2'd0,
    READ_ACT    = 2'd1,
    READ_SECOND = 2'd2,
    READ_BIAS   = 2'd3
  } read_dest_e;

  // log2 of the elements per word
  function automatic logic [2:0] elems_log2(input prec_e prec);
    case (prec)
      PREC_INT4: return 3'd5;
      PREC_INT8: return 3'd4;
      default:   return 3'd3;
    endcase
  endfunction

  // words per group of channels, ceil(channels / elements)
  function automatic logic [SPAD_WADDR_W-1:0] words_per_group(input logic [DIM_W-1:0] channels,
                                                              input prec_e prec);
    logic [DIM_W:0] padded;
    case (prec)
      PREC_INT4: padded = {1'b0, channels} + 17'd31;
      PREC_INT8: padded = {1'b0, channels} + 17'd15;
      default:   padded = {1'b0, channels} + 17'd7;
    endcase
    return SPAD_WADDR_W'(padded >> elems_log2(prec));
  endfunction

endpackage
