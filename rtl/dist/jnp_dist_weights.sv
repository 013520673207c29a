// Weight buffer that replays the held weights of a mode W super-tile for each of its tiles.
module jnp_dist_weights
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter int ENTRY_W = 256
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    // verilator lint_off UNUSEDSIGNAL
    // The plan serves every walker, and each reads its own fields.
    input feed_plan_t plan,
    // verilator lint_on UNUSEDSIGNAL

    // FILL
    input  logic               fill_valid,
    output logic               fill_ready,
    input  logic [ENTRY_W-1:0] fill_entry,
    input  logic               fill_channel,    // the PE holds a channel of the layer
    input  logic               fill_high_first,

    // QUEUE FILL
    input  logic                                 allowed,         // no mode A word is in flight
    input  logic [      NUM_PE-1:0]              has_credit,
    output logic [      NUM_PE-1:0]              spend,
    output logic                                 out_valid,
    output logic [             2:0]              out_group,       // PEs 8 x out_group and up
    output logic [WEIGHT_BANKS-1:0][ENTRY_W-1:0] out_entry,
    output logic [WEIGHT_BANKS-1:0]              out_active,
    output logic                                 out_last,        // last group of the tile
    output logic                                 out_high_first,
    output logic [             1:0]              out_position,

    output logic idle
);

  localparam int COUNT_W = WEIGHT_ROW_W + 1;  // row counts wrap at twice the buffer
  localparam int DATA_W = ENTRY_W + 1;
  // A tile's weights take at least one row per fill lane, so the buffer holds at most 64
  // sets, and the flags of twice as many keep a set that is still read apart from the one
  // that fills after it.
  localparam int SETS = 2 * WEIGHT_ROWS / (NUM_PE / WEIGHT_BANKS);
  localparam int SET_W = $clog2(SETS);

  // BANKS
  logic [WEIGHT_BANKS-1:0]             bank_we;
  logic [WEIGHT_ROW_W-1:0]             bank_waddr;
  logic [      DATA_W-1:0]             bank_wdata;
  logic                                bank_re;
  logic [WEIGHT_ROW_W-1:0]             bank_raddr;
  logic [WEIGHT_BANKS-1:0][DATA_W-1:0] bank_rdata;

  for (genvar k = 0; k < WEIGHT_BANKS; k++) begin : g_bank
    jnp_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(WEIGHT_ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we[k]),
        .waddr(bank_waddr),
        .wdata(bank_wdata),
        .re   (bank_re),
        .raddr(bank_raddr),
        .rdata(bank_rdata[k])
    );
  end

  // FILL
  // Word k of a group goes to PE k, so it lands in bank k mod 8 of row k / 8 of the group.
  logic [COUNT_W+2:0] fill_words;  // words taken, wrapping with the row counts
  logic [COUNT_W-1:0] written;  // rows in the RAM, counted like fill_words
  logic [COUNT_W-1:0] released;  // rows no tile reads again
  logic               fill_take;

  assign fill_ready = COUNT_W'(fill_words[COUNT_W+2:3] - released) != COUNT_W'(WEIGHT_ROWS);
  assign fill_take  = fill_valid && fill_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_words <= '0;
      bank_we <= '0;
    end else begin
      if (fill_take) fill_words <= fill_words + 1'b1;
      bank_we <= fill_take ? WEIGHT_BANKS'(1) << fill_words[2:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      bank_waddr <= fill_words[WEIGHT_ROW_W+2:3];
      bank_wdata <= {fill_channel, fill_entry};
    end
  end

  // SETS
  // A set is the weights of one fill. It serves every tile of a super-tile in merged order,
  // and every pass of one tile in high-first order.
  logic [   SETS-1:0] set_high_first;
  logic [  SET_W-1:0] fill_set;
  logic [  SET_W-1:0] read_set;
  logic [COUNT_W+2:0] set_words;  // words of the filling set taken so far
  logic               fill_first;
  logic               fill_last;

  assign fill_first = set_words == '0;
  assign fill_last  = set_words == {plan.weight_rows, 3'b000} - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_set  <= '0;
      set_words <= '0;
    end else if (fill_take) begin
      if (fill_first) fill_set <= fill_set + 1'b1;
      set_words <= fill_last ? '0 : set_words + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take && fill_first) set_high_first[fill_set] <= fill_high_first;
  end

  // A row is readable once its last word has been written.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) written <= '0;
    else if (bank_we[WEIGHT_BANKS-1]) written <= written + 1'b1;
  end

  // REPLAY
  // Every replay reads the rows of the set in fill order, and the last one releases them as
  // it goes. High-first replays run from the top slice position down.
  logic [COUNT_W-1:0] super_base;  // first row of the super-tile being replayed
  logic [COUNT_W-1:0] tile_row;  // row within the tile
  logic [        3:0] replay;
  logic [        3:0] replays;
  logic [COUNT_W-1:0] read_row;
  logic               last_row;
  logic               last_replay;
  logic               row_ready;
  logic               issue;
  logic               read_high_first;

  assign read_high_first = set_high_first[read_set];
  assign replays = read_high_first ? 4'(top_position(
      plan.wgt_elems_log2
  )) : 4'((NUM_PE >> plan.act_elems_log2) - 1);
  assign read_row = super_base + tile_row;
  assign last_row = tile_row == plan.weight_rows - 1'b1;
  assign last_replay = replay == replays;
  assign row_ready = replay != '0 || read_row != written;
  assign issue = allowed && row_ready && &has_credit[int'(tile_row[2:0])*WEIGHT_BANKS+:WEIGHT_BANKS];
  assign spend = issue ? NUM_PE'({WEIGHT_BANKS{1'b1}}) << (int'(tile_row[2:0]) * WEIGHT_BANKS) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      super_base <= '0;
      tile_row <= '0;
      replay <= '0;
      released <= '0;
      read_set <= '0;
    end else if (issue) begin
      if (last_replay) released <= read_row + 1'b1;
      if (!last_row) begin
        tile_row <= tile_row + 1'b1;
      end else begin
        tile_row <= '0;
        replay   <= last_replay ? '0 : replay + 1'b1;
        if (last_replay) super_base <= read_row + 1'b1;
        if (last_replay) read_set <= read_set + 1'b1;
      end
    end
  end

  // READ PIPELINE
  // Issue, RAM read, RAM output register.
  logic [1:0] pipe_valid;
  logic [2:0] pipe_group     [2];
  logic       pipe_last      [2];
  logic       pipe_high_first[2];
  logic [1:0] pipe_position  [2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[0], issue};
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      bank_raddr <= WEIGHT_ROW_W'(read_row);
      pipe_group[0] <= tile_row[2:0];
      pipe_last[0] <= tile_row >= plan.weight_rows - COUNT_W'(NUM_PE / WEIGHT_BANKS)
          && (!read_high_first || last_replay);
      pipe_high_first[0] <= read_high_first;
      pipe_position[0] <= read_high_first ? 2'(replays - replay) : '0;
    end
    pipe_group[1] <= pipe_group[0];
    pipe_last[1] <= pipe_last[0];
    pipe_high_first[1] <= pipe_high_first[0];
    pipe_position[1] <= pipe_position[0];
  end

  assign bank_re = pipe_valid[0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= pipe_valid[1];
  end

  always_ff @(posedge clk) begin
    if (pipe_valid[1]) begin
      out_group <= pipe_group[1];
      out_last <= pipe_last[1];
      out_high_first <= pipe_high_first[1];
      out_position <= pipe_position[1];
      for (int k = 0; k < WEIGHT_BANKS; k++) begin
        out_entry[k]  <= bank_rdata[k][ENTRY_W-1:0];
        out_active[k] <= bank_rdata[k][ENTRY_W];
      end
    end
  end

  assign idle = fill_words[COUNT_W+2:3] == released && fill_words[2:0] == '0 && bank_we == '0
      && pipe_valid == '0 && !out_valid;

endmodule
