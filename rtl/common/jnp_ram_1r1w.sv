// RAM with one write and one read port, built from flops or tiled from ASAP7 fakeregfile macros.
module jnp_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter bit READ_HOLD = 1'b1  // 0: rdata is valid only in the cycle after a read
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;

  // MACRO TABLE
  // Shapes and Liberty cell areas (in 0.001 um2) of the register file macros.
  localparam int FAKEREGFILE_32X46 = 0;
  localparam int FAKEREGFILE_64X64 = 1;
  localparam int FAKEREGFILE_128X64 = 2;
  localparam int MACROS = FAKEREGFILE_128X64 + 1;

  function automatic int macro_words(input int macro);
    case (macro)
      FAKEREGFILE_32X46: return 32;
      FAKEREGFILE_64X64: return 64;
      default:           return 128;
    endcase
  endfunction

  function automatic int macro_bits(input int macro);
    case (macro)
      FAKEREGFILE_32X46: return 46;
      default:           return 64;
    endcase
  endfunction

  function automatic longint macro_area(input int macro);
    case (macro)
      FAKEREGFILE_32X46: return 82413;
      FAKEREGFILE_64X64: return 229324;
      default:           return 275188;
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
    least_area = 0;
    for (int macro = 0; macro < MACROS; macro++) begin
      longint area;
      area = macro_tiles(macro, width, depth) * macro_area(macro);
      if (macro == 0 || area < least_area) least_area = area;
    end
    best = -1;
    for (int macro = 0; macro < MACROS; macro++) begin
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

  // A read of the row written in the same cycle returns the old word, from flops and macros alike.
  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_map

    // FLOP ARRAY
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] read_word;

    // The array is written with a plain always block because the backdoor tasks write it too.
    always @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // Rows past DEPTH read as zero, so that simulation and the netlist agree.
    if (DEPTH == 2 ** $clog2(DEPTH)) begin : g_read
      assign read_word = mem[raddr];
    end else begin : g_read
      always_comb begin
        read_word = '0;
        for (int row = 0; row < DEPTH; row++) begin
          if (raddr == $clog2(DEPTH)'(row)) read_word = mem[row];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= read_word;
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

    logic [  MACRO_AW-1:0] macro_waddr;
    logic [  MACRO_AW-1:0] macro_raddr;
    logic [     ROW_W-1:0] write_row;
    logic [     ROW_W-1:0] read_row;
    logic [     ROW_W-1:0] row_q;
    logic [    WIDE_W-1:0] wide_wdata;
    logic [    WIDE_W-1:0] wide_rdata;
    logic [MACRO_BITS-1:0] tile_rdata  [TILES];
    logic [     WIDTH-1:0] read_data;

    assign macro_waddr = MACRO_AW'(waddr);
    assign macro_raddr = MACRO_AW'(raddr);
    assign wide_wdata  = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_row
      assign write_row = ROW_W'(waddr >> MACRO_AW);
      assign read_row  = ROW_W'(raddr >> MACRO_AW);
    end else begin : g_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      localparam int TILE_ROW = t / COLS;
      localparam int TILE_COL = t % COLS;

      logic                  wen;
      logic                  ren;
      logic [MACRO_BITS-1:0] tile_wdata;

      assign wen = we && write_row == ROW_W'(TILE_ROW);
      assign ren = re && read_row == ROW_W'(TILE_ROW);
      assign tile_wdata = wide_wdata[TILE_COL*MACRO_BITS+:MACRO_BITS];

      if (MACRO == FAKEREGFILE_32X46) begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1),
            .rdata_out(tile_rdata[t])
        );
      end else if (MACRO == FAKEREGFILE_64X64) begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1),
            .rdata_out(tile_rdata[t])
        );
      end else begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .wen_in   (wen),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ('1),
            .rdata_out(tile_rdata[t])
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
    // The macro output is only defined after a read, so the last read word is kept here unless the
    // reader takes every word in the cycle after its read.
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
      if (re) row_q <= read_row;
    end

    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= re;
        if (read_q) hold_q <= read_data;
      end

      assign rdata = read_q ? read_data : hold_q;
    end else begin : g_hold
      assign rdata = read_data;
    end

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
