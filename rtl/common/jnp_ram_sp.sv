// Single-port RAM, built from flops or tiled from ASAP7 fakeram macros.
module jnp_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;

  // MACRO TABLE
  // Shapes and Liberty cell areas (in 0.001 um2) of the one-port macros.
  localparam int FAKERAM7_256X256 = 0;
  localparam int FAKERAM7_64X256 = 1;
  localparam int FAKERAM7_256X32 = 2;
  localparam int FAKERAM7_256X34 = 3;
  localparam int FAKERAM7_128X64 = 4;
  localparam int FAKERAM7_2048X39 = 5;
  localparam int SEARCHED_MACROS = FAKERAM7_128X64 + 1;  // not the 2048-word macro

  function automatic int macro_words(input int macro);
    case (macro)
      FAKERAM7_256X256: return 256;
      FAKERAM7_64X256:  return 64;
      FAKERAM7_256X32:  return 256;
      FAKERAM7_256X34:  return 256;
      FAKERAM7_128X64:  return 128;
      default:          return 2048;
    endcase
  endfunction

  function automatic int macro_bits(input int macro);
    case (macro)
      FAKERAM7_256X256: return 256;
      FAKERAM7_64X256:  return 256;
      FAKERAM7_256X32:  return 32;
      FAKERAM7_256X34:  return 34;
      FAKERAM7_128X64:  return 64;
      default:          return 39;
    endcase
  endfunction

  function automatic longint macro_area(input int macro);
    case (macro)
      FAKERAM7_256X256: return 2751883;
      FAKERAM7_64X256:  return 1517411;
      FAKERAM7_256X32:  return 343985;
      FAKERAM7_256X34:  return 365484;
      FAKERAM7_128X64:  return 343985;
      default:          return 3353857;
    endcase
  endfunction

  function automatic int macro_tiles(input int macro, input int width, input int depth);
    return ((depth + macro_words(macro) - 1) / macro_words(macro)) *
        ((width + macro_bits(macro) - 1) / macro_bits(macro));
  endfunction

  // Fewest tiles among the shapes within 1% of the smallest total area.
  function automatic int pick_macro(input int width, input int depth);
    longint least_area;
    int     best;
    if (depth % 2048 == 0) return FAKERAM7_2048X39;
    least_area = 0;
    for (int macro = 0; macro < SEARCHED_MACROS; macro++) begin
      longint area;
      area = macro_tiles(macro, width, depth) * macro_area(macro);
      if (macro == 0 || area < least_area) least_area = area;
    end
    best = -1;
    for (int macro = 0; macro < SEARCHED_MACROS; macro++) begin
      longint area;
      area = macro_tiles(macro, width, depth) * macro_area(macro);
      if (area * 100 <= least_area * 101 && (best < 0 || macro_tiles(
              macro, width, depth
          ) < macro_tiles(
              best, width, depth
          ))) begin
        best = macro;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_map

    // FLOP ARRAY
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] read_word;

    // The array is written with a plain always block because the backdoor tasks write it too.
    always @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    // Rows past DEPTH read as zero, so that simulation and the netlist agree.
    if (DEPTH == 2 ** $clog2(DEPTH)) begin : g_read
      assign read_word = mem[addr];
    end else begin : g_read
      always_comb begin
        read_word = '0;
        for (int row = 0; row < DEPTH; row++) begin
          if (addr == $clog2(DEPTH)'(row)) read_word = mem[row];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata <= read_word;
    end

`ifndef SYNTHESIS
    function automatic logic [WIDTH-1:0] peek(input logic [$clog2(DEPTH)-1:0] row);
      return mem[row];
    endfunction

    function automatic void poke(input logic [$clog2(DEPTH)-1:0] row, input logic [WIDTH-1:0] data);
      mem[row] = data;
    endfunction
`endif

  end else begin : g_map

    // MACRO TILES
    localparam int MACRO = pick_macro(WIDTH, DEPTH);
    localparam int MACRO_WORDS = macro_words(MACRO);
    localparam int MACRO_BITS = macro_bits(MACRO);
    localparam int MACRO_AW = $clog2(MACRO_WORDS);
    localparam int COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int TILES = ROWS * COLS;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_W = COLS * MACRO_BITS;

    logic [  MACRO_AW-1:0] macro_addr;
    logic [     ROW_W-1:0] row;
    logic [     ROW_W-1:0] row_q;
    logic [    WIDE_W-1:0] wide_wdata;
    logic [    WIDE_W-1:0] wide_rdata;
    logic [MACRO_BITS-1:0] tile_rdata [TILES];
    logic                  read_q;
    logic [     WIDTH-1:0] read_data;
    logic [     WIDTH-1:0] hold_q;

    assign macro_addr = MACRO_AW'(addr);
    assign wide_wdata = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> MACRO_AW);
    end else begin : g_row
      assign row = '0;
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      localparam int TILE_ROW = t / COLS;
      localparam int TILE_COL = t % COLS;

      logic                  ce;
      logic [MACRO_BITS-1:0] tile_wdata;

      assign ce = en && row == ROW_W'(TILE_ROW);
      assign tile_wdata = wide_wdata[TILE_COL*MACRO_BITS+:MACRO_BITS];

      if (MACRO == FAKERAM7_256X256) begin : g_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end else if (MACRO == FAKERAM7_64X256) begin : g_macro
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end else if (MACRO == FAKERAM7_256X32) begin : g_macro
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end else if (MACRO == FAKERAM7_256X34) begin : g_macro
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end else if (MACRO == FAKERAM7_128X64) begin : g_macro
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end else begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[t])
        );
      end

`ifndef SYNTHESIS
      // Backdoor accesses walk the tiles as a chain, because a generate block cannot be
      // indexed by a variable. Tile 0 names itself as the lower tile and never calls it. Paths
      // start at g_map, because Verilator 5.052 crashes on a shorter one from a function in a
      // generate block.
      localparam int LOWER_TILE = t > 0 ? t - 1 : 0;

      function automatic logic [WIDE_W-1:0] gather(input int tile_row, input int macro_row);
        logic [WIDE_W-1:0] word;
        word = '0;
        if (t > 0) word = g_map.g_tile[LOWER_TILE].gather(tile_row, macro_row);
        if (tile_row == TILE_ROW) begin
          word[TILE_COL*MACRO_BITS+:MACRO_BITS] =
              g_map.g_tile[t].g_macro.u_macro.u_array.peek(MACRO_AW'(macro_row));
        end
        return word;
      endfunction

      function automatic void scatter(input int tile_row, input int macro_row,
                                      input logic [WIDE_W-1:0] word);
        if (t > 0) g_map.g_tile[LOWER_TILE].scatter(tile_row, macro_row, word);
        if (tile_row == TILE_ROW) begin
          g_map.g_tile[t].g_macro.u_macro.u_array.poke(MACRO_AW'(macro_row),
                                                       word[TILE_COL*MACRO_BITS+:MACRO_BITS]);
        end
      endfunction
`endif
    end

    // READ HOLD
    // The macro output is only defined after a read, so the last read word is kept here.
    always_comb begin
      wide_rdata = '0;
      for (int tile = 0; tile < TILES; tile++) begin
        if (row_q == ROW_W'(tile / COLS)) begin
          wide_rdata[(tile%COLS)*MACRO_BITS+:MACRO_BITS] |= tile_rdata[tile];
        end
      end
    end

    assign read_data = wide_rdata[WIDTH-1:0];

    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) row_q <= row;
      if (read_q) hold_q <= read_data;
    end

    assign rdata = read_q ? read_data : hold_q;

`ifndef SYNTHESIS
    function automatic logic [WIDTH-1:0] peek(input logic [$clog2(DEPTH)-1:0] row_index);
      return WIDTH'(g_map.g_tile[TILES-1].gather(int'(row_index) >> MACRO_AW,
                                                 int'(row_index) & (MACRO_WORDS - 1)));
    endfunction

    function automatic void poke(input logic [$clog2(DEPTH)-1:0] row_index,
                                 input logic [WIDTH-1:0] data);
      g_map.g_tile[TILES-1].scatter(int'(row_index) >> MACRO_AW,
                                    int'(row_index) & (MACRO_WORDS - 1), WIDE_W'(data));
    endfunction
`endif

  end

  // BACKDOOR
  `include "jnp_ram_backdoor.svh"

endmodule
