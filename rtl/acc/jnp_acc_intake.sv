// Tile descriptor intake: output-word address, beat count and the tile queue.
module jnp_acc_intake
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic  [SPAD_ADDR_W-1:0] out_base,
    input logic  [      DIM_W-1:0] out_h,
    input logic  [      DIM_W-1:0] out_w,
    input logic  [      DIM_W-1:0] out_c,
    input prec_e                   out_prec,
    input prec_e                   wgt_prec,

    input  logic  tile_valid,
    output logic  tile_ready,
    input  tile_t tile,

    output logic      head_valid,
    output tile_rec_t head,
    input  logic      head_pop,
    output logic      busy
);

  localparam int STAGES = 5;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CREDIT_W = $clog2(DEPTH + STAGES + 1);

  // LAYER CONSTANTS
  logic      [         4:0] elem_lg;  // log2 of output elements per word
  logic      [   DIM_W-1:0] out_words;  // words per pixel
  logic      [   DIM_W-1:0] out_width;
  logic                     wide;  // PEs hold 32 outputs

  // PIPELINE
  logic      [  STAGES-1:0] stage_valid;
  tile_t                    t1_tile;
  logic                     t1_upper_used;
  logic      [ BEATS_W-1:0] t1_beats;
  logic      [     DIM_W:0] t1_rows_left;
  logic      [     DIM_W:0] t1_cols_left;
  logic      [     DIM_W:0] t1_channels_left;
  tile_t                    t2_tile;
  logic                     t2_upper_used;
  logic      [ BEATS_W-1:0] t2_beats;
  logic      [   DIM_W-1:0] t2_pixel;
  logic      [PIXELS_W-1:0] t2_pixel_mask;
  logic      [         1:0] t2_inner_last;
  logic      [         6:0] t2_lanes;
  tile_t                    t3_tile;
  logic                     t3_upper_used;
  logic      [PIXELS_W-1:0] t3_pixel_mask;
  logic      [         1:0] t3_inner_last;
  logic      [         6:0] t3_lanes;
  logic      [ BEATS_W-1:0] t3_beats;
  logic      [        31:0] t3_pixel_words;
  tile_rec_t                t4_rec;
  logic      [        31:0] t4_word;
  tile_rec_t                t5_rec;
  logic      [ COUNT_W-1:0] queue_count;
  logic      [CREDIT_W-1:0] in_flight;
  logic                     accept;

  // LAYER CONSTANTS
  // The layer fields hold from start until done. A descriptor accepted in the start cycle reaches
  // the stages that read these registers only after they have settled.
  always_ff @(posedge clk) begin
    case (out_prec)
      PREC_INT4: elem_lg <= 5'd5;
      PREC_INT8: elem_lg <= 5'd4;
      default:   elem_lg <= 5'd3;
    endcase
    out_words <= DIM_W'(({1'b0, out_c} + ((DIM_W + 1)'(1) << elem_lg) - 1'b1) >> elem_lg);
    out_width <= out_w;
  end

  assign wide = wgt_prec == PREC_INT4;

  // CREDITS
  always_comb begin
    in_flight = CREDIT_W'(queue_count);
    for (int s = 0; s < STAGES; s++) in_flight = in_flight + CREDIT_W'(stage_valid[s]);
  end

  assign tile_ready = rst_n && !flush && in_flight < CREDIT_W'(DEPTH);
  assign accept = tile_valid && tile_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) stage_valid <= '0;
    else stage_valid <= {stage_valid[STAGES-2:0], accept};
  end

  // BEAT COUNT AND DISTANCES TO THE EDGE
  always_ff @(posedge clk) begin
    if (accept) begin
      t1_tile <= tile;
      t1_upper_used <= wide && tile.channels > 7'(DRAIN_LANES) &&
          {1'b0, tile.c0} + (DIM_W + 1)'(DRAIN_LANES) < {1'b0, out_c};
      t1_beats <= BEATS_W'($countones(tile.pe_active));
      t1_rows_left <= {1'b0, out_h} - {1'b0, tile.y0};
      t1_cols_left <= {1'b0, out_w} - {1'b0, tile.x0};
      t1_channels_left <= {1'b0, out_c} - {1'b0, tile.c0};
    end
  end

  // MODE W PIXELS AND CHANNEL GROUPS
  // Lane i of a mode W tile is pixel (y0 + i >> width_log2, x0 + i mod width). The tiles of a
  // block that lie wholly past the output are issued too, so a negative distance masks every lane.
  logic [DIM_W:0] t1_channels_valid;
  logic [DIM_W:0] t1_column_mask;
  logic           t1_inside;

  // A tile that starts at or past OUT_C has no valid channel.
  assign t1_channels_valid = t1_channels_left[DIM_W] ? '0 :
      (DIM_W + 1)'(t1_tile.channels) < t1_channels_left ? (DIM_W + 1)'(t1_tile.channels) :
      t1_channels_left;
  assign t1_column_mask = ~((DIM_W + 1)'('1) << t1_tile.width_log2);
  assign t1_inside = !t1_rows_left[DIM_W] && !t1_cols_left[DIM_W];

  always_ff @(posedge clk) begin
    for (int i = 0; i < PIXELS_W; i++) begin
      t2_pixel_mask[i] <= t1_inside && 7'(i) < t1_tile.pixels &&
          ((DIM_W + 1)'(i) >> t1_tile.width_log2) < t1_rows_left &&
          ((DIM_W + 1)'(i) & t1_column_mask) < t1_cols_left;
    end
    t2_inner_last <= t1_tile.mode_w ? 2'((t1_channels_valid - 1'b1) >> 4) : {1'b0, t1_upper_used};
    t2_lanes <= 7'(t1_channels_valid);
  end

  // PIXEL INDEX
  always_ff @(posedge clk) begin
    t2_tile       <= t1_tile;
    t2_upper_used <= t1_upper_used;
    t2_beats      <= t1_upper_used ? t1_beats << 1 : t1_beats;
    t2_pixel      <= DIM_W'(32'(t1_tile.y0) * 32'(out_width) + 32'(t1_tile.x0));
  end

  // WORD OF THE PIXEL
  always_ff @(posedge clk) begin
    t3_tile        <= t2_tile;
    t3_upper_used  <= t2_upper_used;
    t3_beats       <= t2_beats;
    t3_pixel_mask  <= t2_pixel_mask;
    t3_inner_last  <= t2_inner_last;
    t3_lanes       <= t2_lanes;
    t3_pixel_words <= 32'(t2_pixel) * 32'(out_words);
  end

  // WORD OF THE FIRST CHANNEL
  always_ff @(posedge clk) begin
    t4_rec.tile       <= t3_tile;
    t4_rec.upper_used <= t3_upper_used;
    t4_rec.out_beats  <= t3_beats;
    t4_rec.pixel_mask <= t3_pixel_mask;
    t4_rec.inner_last <= t3_inner_last;
    t4_rec.lanes      <= t3_lanes;
    t4_rec.err_addr   <= '0;
    t4_word           <= t3_pixel_words + (32'(t3_tile.c0) >> elem_lg);
  end

  // BYTE ADDRESS
  always_ff @(posedge clk) begin
    t5_rec          <= t4_rec;
    t5_rec.err_addr <= 32'(out_base) + (t4_word << 4);
  end

  // TILE QUEUE
  // Descriptors enter the pipeline only against free entries, so in_ready is left open.
  jnp_fifo #(
      .WIDTH($bits(tile_rec_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (stage_valid[STAGES-1]),
      .in_ready (),
      .in_data  (t5_rec),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  assign busy = stage_valid != '0 || queue_count != '0;

endmodule
