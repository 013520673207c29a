// Shared types, sizes and codes of Jujube-NPU.
package jnp_pkg;

  // VERSION
  localparam logic [15:0] VERSION = 16'h0100;

  // ARRAY GEOMETRY
  localparam int NUM_PE = 64;
  localparam int PE_IDX_W = 6;
  localparam int LANES = 32;  // multipliers per PE, slices per row or word
  localparam int SLICE_W = 5;
  localparam int ACC_W = 32;
  localparam int ROW_SLICE_BITS = LANES * SLICE_W;  // 160
  localparam int QUEUE_DEPTH = 4;
  localparam int RING_DEPTH = 64;
  localparam int RING_IDX_W = 6;
  localparam int QUEUE_LANES = 8;  // queue words delivered per cycle
  localparam int DRAIN_LANES = 16;  // values per drain or output beat
  localparam int MAG_W = 20;  // sum of element magnitudes of one word

  // SCRATCHPAD
  localparam int SPAD_BYTES = 512 * 1024;
  localparam int SPAD_ADDR_W = 19;  // byte address
  localparam int SPAD_WORD_W = 128;
  localparam int SPAD_WORD_BYTES = 16;
  localparam int SPAD_WADDR_W = 15;  // word address
  localparam int SPAD_BANKS = 16;
  localparam int SPAD_BANK_W = 4;
  localparam int SPAD_ROWS = 2048;
  localparam int SPAD_ROW_W = 11;
  localparam int SPAD_CHECK_W = 9;
  localparam int SPAD_CODE_W = SPAD_WORD_W + SPAD_CHECK_W;  // 137
  localparam int SPAD_RD_LATENCY = 5;  // request accepted to rvalid, in cycles
  localparam int SPAD_INIT_CYCLES = SPAD_ROWS;

  // ACCUMULATOR SRAM
  localparam int ACC_BANKS = 8;
  localparam int ACC_ROWS = 2048;
  localparam int ACC_CHECK_W = 7;
  localparam int ACC_CODE_W = ACC_W + ACC_CHECK_W;  // 39

  // AXI
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int AXI_MAX_BEATS = 16;
  localparam int DMA_RD_BURSTS = 24;
  localparam int DMA_WR_BURSTS = 16;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // DESCRIPTORS
  localparam int DESC_BYTES = 256;
  localparam int DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);  // 8
  localparam int DESC_WORDS = DESC_BYTES / 4;  // 64 words of 32 bits
  localparam int XFER_SLOTS = 4;
  localparam int XFER_WORD0 = 16;  // first word of transfer 0
  localparam int XFER_WORDS = 12;  // words per transfer
  localparam int RING_IDX_W_SW = 16;
  localparam int MAX_KERNEL = 7;
  localparam int DIM_W = 16;

  // PRECISIONS
  typedef enum logic [1:0] {
    PREC_INT4  = 2'd0,
    PREC_INT8  = 2'd1,
    PREC_INT16 = 2'd2
  } prec_e;

  // LAYER TYPES
  typedef enum logic [3:0] {
    LAYER_CONV    = 4'd0,
    LAYER_DWCONV  = 4'd1,
    LAYER_MATMUL  = 4'd2,
    LAYER_ELTWISE = 4'd3
  } layer_type_e;

  typedef enum logic [1:0] {
    SKIP_AUTO = 2'd0,
    SKIP_ACT  = 2'd1,  // mode A forced
    SKIP_WGT  = 2'd2   // mode W forced
  } skip_mode_e;

  typedef enum logic [1:0] {
    ORDER_AUTO       = 2'd0,
    ORDER_MERGED     = 2'd1,
    ORDER_HIGH_FIRST = 2'd2
  } slice_order_e;

  typedef enum logic [1:0] {
    POOL_NONE = 2'd0,
    POOL_MAX  = 2'd1,
    POOL_AVG  = 2'd2
  } pool_mode_e;

  // ERROR CODES
  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_DESC_INVALID = 4'd1,
    ERR_AXI_READ     = 4'd2,
    ERR_AXI_WRITE    = 4'd3,
    ERR_SPAD_DED     = 4'd4,
    ERR_ACC_DED      = 4'd5,
    ERR_RESIDUE      = 4'd6,
    ERR_WATCHDOG     = 4'd7,
    ERR_ABORTED      = 4'd8
  } err_code_e;

  // validation sub-codes of ERR_DESC_INVALID
  typedef enum logic [7:0] {
    SUB_NONE        = 8'd0,
    SUB_RESERVED    = 8'd1,
    SUB_LAYER_TYPE  = 8'd2,
    SUB_PRECISION   = 8'd3,
    SUB_SHAPE       = 8'd4,
    SUB_KERNEL      = 8'd5,
    SUB_OUT_SHAPE   = 8'd6,
    SUB_TYPE_RULE   = 8'd7,
    SUB_POOL        = 8'd8,
    SUB_OPTION      = 8'd9,
    SUB_ALIGN       = 8'd10,
    SUB_SPAD_BOUNDS = 8'd11,
    SUB_XFER        = 8'd12,
    SUB_XFER_BOUNDS = 8'd13,
    SUB_PAST_TAIL   = 8'd14
  } sub_code_e;

  // fault status bits
  localparam int FAULT_SPAD_DED = 0;
  localparam int FAULT_ACC_DED = 1;
  localparam int FAULT_RESIDUE = 2;
  localparam int FAULT_CLASSES = 3;

  // job state in STATUS
  typedef enum logic [1:0] {
    JOB_IDLE   = 2'd0,
    JOB_BUSY   = 2'd1,
    JOB_DONE   = 2'd2,
    JOB_FAILED = 2'd3
  } job_state_e;

  // DMA TRANSFER
  typedef struct packed {
    logic                   store;         // 1: scratchpad to memory
    logic [AXI_ADDR_W-1:0]  ext_addr;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [15:0]            size0;         // bytes per row, at least 1
    logic [15:0]            count1;
    logic [15:0]            count2;
    logic [15:0]            count3;
    logic [31:0]            ext_stride1;
    logic [31:0]            ext_stride2;
    logic [31:0]            ext_stride3;
    logic [SPAD_ADDR_W-1:0] spad_stride1;
    logic [SPAD_ADDR_W-1:0] spad_stride2;
    logic [SPAD_ADDR_W-1:0] spad_stride3;
  } xfer_t;

  // DECODED LAYER
  typedef struct packed {
    layer_type_e            layer_type;
    logic                   last;
    prec_e                  act_prec;
    prec_e                  wgt_prec;
    prec_e                  out_prec;
    logic                   fence_load_after_compute;
    logic                   fence_load_after_store;
    logic                   fence_compute_after_store;
    skip_mode_e             skip_mode;
    slice_order_e           slice_order;
    logic                   spec_en;
    logic                   relu_en;
    logic                   table_en;
    logic                   bias_en;
    pool_mode_e             pool_mode;
    logic [1:0]             pool_size;                  // 2 or 3
    logic [1:0]             pool_stride;                // 1 or 2
    logic [DIM_W-1:0]       in_h;
    logic [DIM_W-1:0]       in_w;
    logic [DIM_W-1:0]       in_c;
    logic [DIM_W-1:0]       out_c;
    logic [3:0]             kernel_h;
    logic [3:0]             kernel_w;
    logic [1:0]             stride;                     // 1 or 2
    logic [3:0]             pad_top;
    logic [3:0]             pad_bottom;
    logic [3:0]             pad_left;
    logic [3:0]             pad_right;
    logic [DIM_W-1:0]       out_h;                      // convolution output, before pooling
    logic [DIM_W-1:0]       out_w;
    logic [SPAD_ADDR_W-1:0] act_base;
    logic [SPAD_ADDR_W-1:0] wgt_base;
    logic [SPAD_ADDR_W-1:0] out_base;
    logic [SPAD_ADDR_W-1:0] quant_base;
    logic [SPAD_ADDR_W-1:0] table_base;
    logic [AXI_ADDR_W-1:0]  desc_addr;
  } layer_t;

  // SLICE WORD
  typedef logic signed [SLICE_W-1:0] slice_t;

  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0]      zero_map;   // 1: slice is zero
    logic [LANES-1:0][1:0] elem_res;   // mod-3 residue per element, element e at [e]
    logic [LANES-1:0][1:0] slice_res;  // mod-3 residue per slice, carried apart from the slice
    logic [MAG_W-1:0]      mag_sum;    // sum of element magnitudes
    prec_e                 prec;
  } slice_word_t;

  // operand word with its stream tag, from the sequencer to the recoder
  typedef struct packed {
    logic       operand;     // 0: activations, 1: weights
    logic       first;       // first word of a tile step
    logic       last;        // last word of a tile step
    logic       high_first;  // the word belongs to a high-first pass
    logic [1:0] position;    // slice position of that pass
    logic       pass_end;    // last word of the pass
    logic       super_end;   // last word of the super-tile on this stream
    logic [7:0] tag;         // opaque to the recoder
  } word_meta_t;

  // how a PE reads a queue word against its ring rows
  typedef struct packed {
    prec_e row_prec;    // broadcast operand
    prec_e queue_prec;  // streamed operand
    logic  diagonal;    // depthwise lane mode
    logic  high_first;
  } array_mode_t;

  // ring row, broadcast into every PE
  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0][1:0] elem_res;
    logic                  pass_last;   // last row of a pass over the reduction
    logic                  group_last;  // last row of the output group
  } ring_row_t;

  // queue word, own per PE
  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0]      zero_map;
    logic [LANES-1:0][1:0] slice_res;
    logic [5:0]            rows;        // ring rows the word spans, 1 to 32
    logic [1:0]            position;    // slice position in high-first order
    array_mode_t           mode;
    logic                  group_last;  // last word of the output group
  } queue_word_t;

  // TILES
  typedef struct packed {
    logic              mode_w;      // 0: mode A, 1: mode W
    logic              high_first;
    logic              layer_last;  // last tile of the layer
    logic [DIM_W-1:0]  y0;          // first output pixel
    logic [DIM_W-1:0]  x0;
    logic [2:0]        width_log2;  // pixel i sits at (y0 + i >> width_log2, x0 + i mod width)
    logic [6:0]        pixels;      // pixels in the tile, before edge clipping
    logic [DIM_W-1:0]  c0;          // first output channel
    logic [6:0]        channels;    // channels in the tile, before edge clipping
    logic [NUM_PE-1:0] pe_active;
  } tile_t;

  // drained accumulator beat
  typedef struct packed {
    logic [PE_IDX_W-1:0] pe;
    logic upper;  // outputs 16 to 31 of the group
    logic [DRAIN_LANES-1:0][ACC_W-1:0] values;
    logic pe_last;  // last beat of this PE's group
    logic [1:0] lane_res;  // residue lane of the PE, on pe_last
    logic [1:0] wrap_res;  // wrap correction mod 3, on pe_last
    logic res_fault;  // a skipped slice carried a nonzero residue, on pe_last
    logic top_pass;  // top-pass partial sums of a high-first group
    logic tile_last;  // last beat of the tile
  } drain_beat_t;

  // finished output beat, 16 consecutive channels of one pixel
  typedef struct packed {
    logic [DRAIN_LANES-1:0][ACC_W-1:0] values;
    logic [DRAIN_LANES-1:0]            lane_valid;
    logic [DIM_W-1:0]                  y;
    logic [DIM_W-1:0]                  x;
    logic [DIM_W-1:0]                  c0;
    logic                              tile_first;
    logic                              tile_last;
    logic                              layer_last;
  } out_beat_t;

  // bias and multiplier sign forwarded for speculation
  typedef struct packed {
    logic [DIM_W-1:0]   channel;
    logic signed [31:0] bias;
    logic               mult_positive;  // multiplier above 0
  } bias_fwd_t;

  // SCRATCHPAD BANK HASH
  function automatic logic [SPAD_BANK_W-1:0] spad_bank(input logic [SPAD_WADDR_W-1:0] waddr);
    return waddr[3:0] ^ waddr[7:4] ^ waddr[11:8] ^ {1'b0, waddr[14:12]};
  endfunction

  function automatic logic [SPAD_ROW_W-1:0] spad_row(input logic [SPAD_WADDR_W-1:0] waddr);
    return waddr[14:4];
  endfunction

  // PREFIX OR
  // Bit i is set when any bit from 0 to i is, in log2(PREFIX_W) levels. A narrower vector is
  // extended with zeros and only its own bits are kept, so the levels above it fold away.
  localparam int PREFIX_W = NUM_PE > LANES ? NUM_PE : LANES;

  function automatic logic [PREFIX_W-1:0] prefix_or(input logic [PREFIX_W-1:0] bits);
    logic [PREFIX_W-1:0] result;
    result = bits;
    for (int span = 1; span < PREFIX_W; span = span * 2) result = result | (result << span);
    return result;
  endfunction

  // SLICES PER ELEMENT
  function automatic logic [2:0] prec_slices(input prec_e prec);
    case (prec)
      PREC_INT4: return 3'd1;
      PREC_INT8: return 3'd2;
      default:   return 3'd4;
    endcase
  endfunction

  function automatic logic [5:0] prec_elems(input prec_e prec);
    case (prec)
      PREC_INT4: return 6'd32;
      PREC_INT8: return 6'd16;
      default:   return 6'd8;
    endcase
  endfunction

endpackage
