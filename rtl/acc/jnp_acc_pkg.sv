// Types and helpers shared by the accumulator unit's modules.
package jnp_acc_pkg;
  import jnp_pkg::*;

  localparam int REGIONS = 8;  // whole tiles the SRAM can hold
  localparam int REGION_W = $clog2(REGIONS);
  localparam int HALF_LANES = DRAIN_LANES / 2;
  localparam int ACC_ROW_W = $clog2(ACC_ROWS);
  localparam int BEATS_W = PE_IDX_W + 2;  // up to two beats per PE
  localparam int ERR_ADDR_W = 32;
  localparam int PIXELS_W = 32;  // pixels of a mode W tile at most
  localparam int ROTATE_W = $clog2(HALF_LANES);

  // tile descriptor with what the unit derives from it on intake
  typedef struct packed {
    tile_t                 tile;
    logic                  upper_used;  // PEs drain a second beat with valid channels
    logic [6:0]            lanes;       // channels of the tile below OUT_C
    logic [PIXELS_W-1:0]   pixel_mask;  // mode W: pixels inside the output
    logic [1:0]            inner_last;  // last beat of a PE (mode A) or pixel (mode W)
    logic [BEATS_W-1:0]    out_beats;   // output beats of the tile
    logic [ERR_ADDR_W-1:0] err_addr;    // output word of the tile's first output
  } tile_rec_t;

  // Position and channel validity of one output beat, without values. The pixel is PE pe of a
  // mode A tile or lane pe of a mode W tile, and the beat holds channel group 16 x group of the
  // tile, whose first lanes channels lie below OUT_C.
  function automatic out_beat_t beat_meta(input logic [DIM_W-1:0] y0, input logic [DIM_W-1:0] x0,
                                          input logic [2:0] width_log2, input logic [DIM_W-1:0] c0,
                                          input logic [6:0] lanes, input logic [PE_IDX_W-1:0] pe,
                                          input logic [1:0] group);
    out_beat_t             beat;
    logic      [DIM_W-1:0] column_mask;
    beat = '0;
    column_mask = ~(DIM_W'('1) << width_log2);
    beat.y = y0 + (DIM_W'(pe) >> width_log2);
    beat.x = x0 + (DIM_W'(pe) & column_mask);
    beat.c0 = c0 + DIM_W'({group, 4'd0});
    for (int j = 0; j < DRAIN_LANES; j++) beat.lane_valid[j] = 7'({group, 4'(j)}) < lanes;
    return beat;
  endfunction

  // MOD 3
  // A residue code of 3 counts as 0.
  function automatic logic [1:0] mod3_add(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] total;
    total = 3'(a) + 3'(b);
    case (total)
      3'd3, 3'd6: return 2'd0;
      3'd4:       return 2'd1;
      3'd5:       return 2'd2;
      default:    return total[1:0];
    endcase
  endfunction

  // Residue of a signed 32-bit value: pairs of bits weigh 4^i = 1, and the sign weighs -2^32 = -1.
  function automatic logic [1:0] mod3_value(input logic [ACC_W-1:0] value);
    logic [ACC_W/2-1:0][1:0] level;
    for (int i = 0; i < ACC_W / 2; i++) level[i] = value[2*i+:2] == 2'd3 ? 2'd0 : value[2*i+:2];
    for (int width = ACC_W / 4; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = mod3_add(level[2*i], level[2*i+1]);
    end
    return mod3_add(level[0], value[ACC_W-1] ? 2'd2 : 2'd0);
  endfunction

  function automatic logic [1:0] mod3_sum16(input logic [DRAIN_LANES-1:0][1:0] terms);
    logic [DRAIN_LANES-1:0][1:0] level;
    level = terms;
    for (int width = DRAIN_LANES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = mod3_add(level[2*i], level[2*i+1]);
    end
    return level[0];
  endfunction

  // flags of an output beat that its position does not give
  typedef struct packed {
    logic tile_first;
    logic tile_last;
    logic layer_last;
  } beat_flags_t;

endpackage
