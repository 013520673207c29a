// Sixteen post-processing lanes with the output address of each beat alongside.
module jnp_vpu_datapath
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic advance,

    // LAYER
    input logic                             relu_en,
    input logic                             table_en,
    input prec_e                            out_prec,
    input logic  [         DIM_W-1:0]       out_c,
    input logic  [         DIM_W-1:0]       out_w,
    input logic  [  SPAD_WADDR_W-1:0]       out_words,    // words per pixel
    input logic  [  SPAD_WADDR_W-1:0]       out_base,     // word address
    input logic  [TABLE_SEGMENTS-1:1][31:0] breakpoints,
    input logic  [TABLE_SEGMENTS-1:0][15:0] slopes,
    input logic  [TABLE_SEGMENTS-1:0][31:0] offsets,

    // BEATS IN
    input logic                         take,
    // verilator lint_off UNUSEDSIGNAL
    // The tile marks and the top bit of x are not needed here.
    input out_beat_t                    beat,
    // verilator lint_on UNUSEDSIGNAL
    input quant_param_t [LANES_OUT-1:0] lane_param, // one cycle after the take

    // RESULTS OUT
    output logic                                            res_valid,
    output logic           [LANES_OUT-1:0][OUT_VALUE_W-1:0] res_value,
    output pack_meta_t                                      res_meta,
    output beat_position_t                                  res_position,
    output logic                                            busy
);

  // BEAT REGISTER
  logic                               valid_s0;
  logic [   LANES_OUT-1:0][ACC_W-1:0] values_s0;
  logic [   LANES_OUT-1:0]            lane_valid_s0;
  logic [       DIM_W-1:0]            y_s0;
  logic [SPAD_WADDR_W-1:0]            x_s0;
  logic [       DIM_W-1:0]            c0_s0;
  logic                               last_s0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) valid_s0 <= 1'b0;
    else if (advance) valid_s0 <= take;
  end

  always_ff @(posedge clk) begin
    if (advance && take) begin
      values_s0     <= beat.values;
      lane_valid_s0 <= beat.lane_valid;
      y_s0          <= beat.y;
      x_s0          <= SPAD_WADDR_W'(beat.x);
      c0_s0         <= beat.c0;
      last_s0       <= beat.layer_last;
    end
  end

  // OPERAND REGISTER
  // The parameters are registered after their rotation to lane order, so the bias add
  // starts from flops.
  logic         [LANES_OUT-1:0][ACC_W-1:0] values_a;
  quant_param_t [LANES_OUT-1:0]            param_a;

  always_ff @(posedge clk) begin
    if (advance) begin
      values_a <= values_s0;
      param_a  <= lane_param;
    end
  end

  // LANES
  for (genvar l = 0; l < LANES_OUT; l++) begin : g_lane
    jnp_vpu_lane u_lane (
        .clk        (clk),
        .advance    (advance),
        .relu_en    (relu_en),
        .table_en   (table_en),
        .out_prec   (out_prec),
        .breakpoints(breakpoints),
        .slopes     (slopes),
        .offsets    (offsets),
        .acc        (values_a[l]),
        .param      (param_a[l]),
        .result     (res_value[l])
    );
  end

  // VALID CHAIN
  logic [LANE_STAGES:1] valid_chain;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) valid_chain <= '0;
    else if (advance) valid_chain <= {valid_chain[LANE_STAGES-1:1], valid_s0};
  end

  assign res_valid = valid_chain[LANE_STAGES];
  assign busy      = valid_s0 || |valid_chain;

  // BEAT SHAPE
  // Last valid lane, element offset in the first word and the padding to zero after the
  // last channel of a pixel.
  logic [ 2:0] elem_log2;
  logic [ 1:0] nibble_log2;
  logic [ 3:0] top_lane;
  logic [ 4:0] lane_count;
  logic [16:0] last_channel;
  logic [ 4:0] elem_offset;
  logic [ 6:0] fill_start;

  assign elem_log2   = elems_log2(out_prec);
  assign nibble_log2 = 2'(3'd5 - elem_log2);

  always_comb begin
    top_lane = '0;
    for (int l = 0; l < LANES_OUT; l++) begin
      if (lane_valid_s0[l]) top_lane = 4'(l);
    end
  end

  assign lane_count   = lane_valid_s0 == '0 ? 5'd0 : 5'(top_lane) + 1'b1;
  assign last_channel = {1'b0, c0_s0} + 17'(top_lane);
  assign elem_offset  = c0_s0[4:0] & ~(5'h1f << elem_log2);
  assign fill_start   = ({2'b00, elem_offset} + 7'(lane_count)) << nibble_log2;

  // ADDRESS STAGES
  logic           [SPAD_WADDR_W-1:0] row_start_s1;
  logic           [SPAD_WADDR_W-1:0] x_s1;
  logic           [SPAD_WADDR_W-1:0] word_in_pixel_s1;
  logic           [SPAD_WADDR_W-1:0] pixel_s2;
  logic           [SPAD_WADDR_W-1:0] word_in_pixel_s2;
  logic           [SPAD_WADDR_W-1:0] pixel_words_s3;
  logic           [SPAD_WADDR_W-1:0] word_in_pixel_s3;
  pack_meta_t                        meta_s1;
  pack_meta_t                        meta_s2;
  pack_meta_t                        meta_s3;
  pack_meta_t                        meta_chain       [LANE_STAGES:4];
  beat_position_t                    position_chain   [LANE_STAGES:1];

  always_ff @(posedge clk) begin
    if (advance) begin
      row_start_s1           <= SPAD_WADDR_W'(y_s0 * out_w);
      x_s1                   <= x_s0;
      word_in_pixel_s1       <= SPAD_WADDR_W'(c0_s0 >> elem_log2);
      meta_s1.lane_valid     <= lane_valid_s0;
      meta_s1.last           <= last_s0;
      meta_s1.nibble_shift   <= elem_offset << nibble_log2;
      meta_s1.fill           <= lane_valid_s0 != '0 && last_channel == {1'b0, out_c} - 1'b1;
      meta_s1.fill_start     <= fill_start;
      meta_s1.fill_to_second <= fill_start > 7'd32;
      meta_s1.addr           <= '0;

      pixel_s2               <= row_start_s1 + x_s1;
      word_in_pixel_s2       <= word_in_pixel_s1;
      meta_s2                <= meta_s1;

      pixel_words_s3         <= pixel_s2 * out_words;
      word_in_pixel_s3       <= word_in_pixel_s2;
      meta_s3                <= meta_s2;

      meta_chain[4]          <= meta_s3;
      meta_chain[4].addr     <= out_base + pixel_words_s3 + word_in_pixel_s3;
      for (int s = 5; s <= LANE_STAGES; s++) meta_chain[s] <= meta_chain[s-1];

      position_chain[1] <= '{y: y_s0, x: DIM_W'(x_s0), c0: c0_s0};
      for (int s = 2; s <= LANE_STAGES; s++) position_chain[s] <= position_chain[s-1];
    end
  end

  assign res_meta     = meta_chain[LANE_STAGES];
  assign res_position = position_chain[LANE_STAGES];

endmodule
