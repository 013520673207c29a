// OPERANDS GIVEN ELEMENT BY ELEMENT
int hand_act[$];  // pixel-major, channel fastest
int hand_wgt[$];  // output channel, tap, input channel
int hand_bias[$];
int hand_mult[$];
int hand_shift[$];

function automatic void hand_clear();
  hand_act.delete();
  hand_wgt.delete();
  hand_bias.delete();
  hand_mult.delete();
  hand_shift.delete();
endfunction

function automatic void hand_quant(int bias, int mult, int shift);
  hand_bias.push_back(bias);
  hand_mult.push_back(mult);
  hand_shift.push_back(shift);
endfunction

function automatic void hand_pack(ref byte unsigned data[$], input int values[$], input int vectors,
                                  input int channels, input int prec, input bit random_padding);
  int bits = prec_bits(prec);
  int per_word = 128 / bits;
  int words = channel_words(channels, prec);

  for (int vector = 0; vector < vectors; vector++) begin
    for (int word = 0; word < words; word++) begin
      logic [127:0] packed_word = '0;

      for (int e = 0; e < per_word; e++) begin
        int c = word * per_word + e;
        int value = c < channels ? values[vector * channels + c] : (random_padding ? int'($urandom) : 0);

        case (bits)
          4: packed_word[4*e+:4] = value[3:0];
          8: packed_word[8*e+:8] = value[7:0];
          default: packed_word[16*e+:16] = value[15:0];
        endcase
      end
      for (int b = 0; b < 16; b++) data.push_back(packed_word[8*b+:8]);
    end
  end
endfunction

// Places the regions one after the other and loads the given operands, as place_layer does for drawn ones.
function automatic void hand_place(int inst, ref layer_t layer, input bit store_out);
  int act_bytes = 16 * act_words(layer);
  int wgt_bytes = 16 * wgt_words(layer);
  int quant_bytes = 16 * int'(layer.out_c);
  int out_bytes = 16 * out_words(layer);
  byte unsigned data[$];
  longint unsigned addr;

  if (hand_act.size() != int'(layer.in_h) * int'(layer.in_w) * int'(layer.in_c) ||
        hand_wgt.size() != wgt_vectors(
          layer
      ) * int'(layer.in_c) || hand_bias.size() != int'(layer.out_c))
    fail("hand_place: operand counts do not match the layer");
  layer.act_base = 0;
  layer.wgt_base = act_bytes;
  layer.quant_base = layer.wgt_base + wgt_bytes;
  layer.out_base = layer.quant_base + quant_bytes;
  layer.xfer = '0;

  hand_pack(data, hand_act, int'(layer.in_h) * int'(layer.in_w), layer.in_c, layer.act_prec, 1'b1);
  addr = ext_alloc(inst, act_bytes);
  memory::init_bytes(addr, data);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, addr, layer.act_base, act_bytes);

  data.delete();
  hand_pack(data, hand_wgt, wgt_vectors(layer), layer.in_c, layer.wgt_prec, 1'b0);
  addr = ext_alloc(inst, wgt_bytes);
  memory::init_bytes(addr, data);
  layer.xfer[1] = layout::contiguous_xfer(1'b0, addr, layer.wgt_base, wgt_bytes);

  data.delete();
  for (int o = 0; o < int'(layer.out_c); o++) begin
    logic [31:0] bias = hand_bias[o];
    logic [31:0] mult = hand_mult[o];

    for (int b = 0; b < 4; b++) data.push_back(bias[8*b+:8]);
    for (int b = 0; b < 4; b++) data.push_back(mult[8*b+:8]);
    data.push_back(8'(hand_shift[o]));
    for (int b = 9; b < 16; b++) data.push_back(8'($urandom));
  end
  addr = ext_alloc(inst, quant_bytes);
  memory::init_bytes(addr, data);
  layer.xfer[2] = layout::contiguous_xfer(1'b0, addr, layer.quant_base, quant_bytes);

  if (store_out) begin
    addr = ext_alloc(inst, out_bytes);
    put_random(addr, out_bytes);
    layer.xfer[3] = layout::contiguous_xfer(1'b1, addr, layer.out_base, out_bytes);
  end
endfunction

// HAND ARITHMETIC
// Digit i of the signed-slice recoding, written out here apart from the model.
function automatic int hand_digit(int value, int index);
  int nibble = (value >>> (4 * index)) & 15;
  int carry = index > 0 ? (value >>> (4 * index - 1)) & 1 : 0;

  return (nibble >= 8 ? nibble - 16 : nibble) + carry;
endfunction

function automatic int hand_abs(int value);
  return value < 0 ? -value : value;
endfunction

// Top-pass partial of a 1x1 output over 16 INT8 input channels. The streamed operand is the activation in mode A
// and the weight in mode W.
function automatic longint hand_top_1x1(int pixel, int o, bit mode_w);
  longint top = 0;

  for (int c = 0; c < 16; c++) begin
    int a = hand_act[pixel*16+c];
    int w = hand_wgt[o*16+c];

    top += mode_w ? 16 * longint'(hand_digit(w, 1)) * a : 16 * longint'(hand_digit(a, 1)) * w;
  end
  return top;
endfunction

function automatic longint hand_bound_1x1(int pixel, int o, bit mode_w);
  longint sum = 0;

  for (int c = 0; c < 16; c++)
  sum += mode_w ? hand_abs(hand_act[pixel*16+c]) : hand_abs(hand_wgt[o*16+c]);
  return 8 * sum;
endfunction

// RUNNING AND CHECKING
// GROUPS_DROPPED against the model, and the model against a count worked out by hand where the test has one.
task automatic check_case_dropped(int inst, layer_t layer, longint hand, bit mode_w, int width_log2,
                                  string what);
  longint model = jnp_dpi_spec_groups_dropped(inst, layout::desc_pack(layer), mode_w, width_log2);
  logic [31:0] seen;

  reg_read(inst, REG_GROUPS_DROPPED, seen);
  $display("SPEC %s: GROUPS_DROPPED %0d, model %0d, by hand %0d", what, seen, model, hand);
  if (model < 0) fail($sformatf("%s: the model could not count dropped groups", what));
  if (hand >= 0 && model != hand)
    fail($sformatf("%s: the model drops %0d groups, the hand count is %0d", what, model, hand));
  check_value($sformatf("%s: GROUPS_DROPPED", what), seen, model);
endtask

// Checks one output of the model's scratchpad against a value worked out by hand.
function automatic void check_hand_output(int inst, layer_t layer, int pixel, int channel,
                                          int expected, string what);
  int bits = prec_bits(layer.out_prec);
  int per_word = 128 / bits;
  int word = layer.out_base / 16 + pixel * channel_words(
      layer.out_c, layer.out_prec
  ) + channel / per_word;
  bit [127:0] data;
  int value;

  jnp_dpi_spad_read_word(inst, word, data);
  value = int'(data >> (bits * (channel % per_word))) & ((1 << bits) - 1);
  if (value >= 1 << (bits - 1)) value -= 1 << bits;
  check_value($sformatf("%s: model output of pixel %0d channel %0d", what, pixel, channel), value,
              expected);
endfunction

task automatic run_case_layer(int inst, layer_t layer, string what, output outcome_t outcome);
  expect_t expected = expect_model();

  expected.timeout = 1_000_000;
  layer.last = 1'b1;
  put_layer(inst, ring_head[inst], layer);
  run_job(inst, (ring_head[inst] + 1) % ring_size[inst], expected, outcome, what);
  $display("LAYER %s: %s, skip %0d order %0d spec %0d, %0d cycles", what, layer_text(layer),
           layer.skip_mode, layer.slice_order, layer.spec_en, outcome.job_cycles);
  if (outcome.state != STATE_DONE) fail($sformatf("%s: the layer did not complete", what));
endtask

// A layer whose operands are already in the scratchpad, run without transfers and compared there.
task automatic case_compute(int inst, layer_t layer, string what, output outcome_t outcome);
  layer.xfer = '0;
  run_case_layer(inst, layer, what, outcome);
  compare_spad(inst, layer.out_base, out_words(layer), what);
endtask

task automatic case_load(int inst, ref layer_t layer);
  layer_t   loader = carrier_layer();
  outcome_t outcome;

  hand_place(inst, layer, 1'b0);
  loader.xfer = layer.xfer;
  run_layer(inst, loader, "operand load", outcome);
  layer.xfer = '0;
endtask

function automatic layer_t case_spec_layer(layer_t layer, int skip_mode);
  layer.skip_mode = skip_mode;
  layer.slice_order = ORDER_HIGH_FIRST;
  layer.spec_en = 1'b1;
  return layer;
endfunction

// DESIGN-REVIEW CASE
// Top-pass partial -4000, bound 3000 and bias +2000 must not drop. Channel 16 has the same operands with bias
// +1000, which ties at P + b + R = 0 and drops, and pixel 1 has a top digit of -3, which drops channel 0.
localparam int REVIEW_TOP_DIGIT = -2;  // -25 is 0xE7: digits -2 and 7
localparam int REVIEW_S = 375;  // three weights of 125
localparam int REVIEW_OUTPUT = 625;  // 125 * (-25 + 7 + 7) + 2000

task automatic test_spec_review();
  layer_t   layer = case_spec_layer(layout::conv_layer(1, 2, 16, 17, 1, 1, 0), SKIP_MODE_A);
  outcome_t outcome;
  longint   top;
  longint   bound;

  port(0).random_mode();
  layer.out_prec = PREC_INT16;
  layer.relu_en  = 1'b1;
  layer.bias_en  = 1'b1;
  hand_clear();
  for (int pixel = 0; pixel < 2; pixel++)
    for (int c = 0; c < 16; c++)
      hand_act.push_back(c == 0 ? (pixel == 0 ? -25 : -41) : (c < 3 ? 7 : 0));
  for (int o = 0; o < 17; o++) begin
    for (int c = 0; c < 16; c++) hand_wgt.push_back((o == 0 || o == 16) && c < 3 ? 125 : 0);
    hand_quant(o == 0 ? 2000 : (o == 16 ? 1000 : 0), 1, 0);
  end

  check_value("review: top digit of -25", hand_digit(-25, 1), REVIEW_TOP_DIGIT);
  check_value("review: S", hand_bound_1x1(0, 0, 1'b0) / 8, REVIEW_S);
  top   = hand_top_1x1(0, 0, 1'b0);
  bound = hand_bound_1x1(0, 0, 1'b0);
  check_value("review: P", top, -4000);
  check_value("review: R", bound, 3000);
  check_value("review: P + R", top + bound, -1000);
  check_value("review: P + b + R", top + 2000 + bound, 1000);
  check_value("review: P of pixel 1", hand_top_1x1(1, 0, 1'b0), -6000);

  hand_place(0, layer, 1'b1);
  run_case_layer(0, layer, "design-review case", outcome);
  check_hand_output(0, layer, 0, 0, REVIEW_OUTPUT, "design-review case");
  check_hand_output(0, layer, 0, 16, 0, "design-review case");
  // pixel 0 with channel 16, and pixel 1 with channels 0 to 15 and with channel 16
  check_case_dropped(0, layer, 3, 1'b0, 3, "design-review case");
endtask

// BIAS THAT WRAPS
// M + |b| = 128 * 20 + 2,147,483,600 is above 2^31, so the output does not qualify although P + b + R <= 0.
localparam int WRAP_BIAS = -2_147_483_600;
localparam int WRAP_BIAS_SAFE = -2_147_480_000;

task automatic test_spec_bias_wrap();
  layer_t   layer;
  outcome_t outcome;

  port(0).random_mode();
  check_value("bias wrap: M + |b| reaches 2^31",
              128 * 20 + longint'(-WRAP_BIAS) >= longint'(1) << 31, 1);
  check_value("bias wrap: P + b + R", 16 * hand_digit(5, 1) * -20 + longint'(WRAP_BIAS) + 8 * 20,
              longint'(WRAP_BIAS) + 160);
  check_value("safe bias: M + |b| below 2^31",
              128 * 20 + longint'(-WRAP_BIAS_SAFE) < longint'(1) << 31, 1);

  layer = case_spec_layer(layout::conv_layer(1, 1, 1, 1, 1, 1, 0), SKIP_MODE_A);
  layer.relu_en = 1'b1;
  layer.bias_en = 1'b1;
  hand_clear();
  hand_act.push_back(5);
  hand_wgt.push_back(-20);
  hand_quant(WRAP_BIAS, 1, 0);
  hand_place(0, layer, 1'b1);
  run_case_layer(0, layer, "bias that wraps", outcome);
  check_hand_output(0, layer, 0, 0, 127, "bias that wraps");
  check_case_dropped(0, layer, 0, 1'b0, 3, "bias that wraps");

  // channel 16 qualifies with the smaller bias and drops, channel 0 still wraps
  layer = case_spec_layer(layout::conv_layer(1, 1, 1, 17, 1, 1, 0), SKIP_MODE_A);
  layer.relu_en = 1'b1;
  layer.bias_en = 1'b1;
  hand_clear();
  hand_act.push_back(5);
  for (int o = 0; o < 17; o++) begin
    hand_wgt.push_back(o == 0 || o == 16 ? -20 : 0);
    hand_quant(o == 0 ? WRAP_BIAS : (o == 16 ? WRAP_BIAS_SAFE : 0), 1, 0);
  end
  hand_place(0, layer, 1'b1);
  run_case_layer(0, layer, "bias that wraps beside one that does not", outcome);
  check_hand_output(0, layer, 0, 0, 127, "bias that wraps beside one that does not");
  check_hand_output(0, layer, 0, 16, 0, "bias that wraps beside one that does not");
  check_case_dropped(0, layer, 1, 1'b0, 3, "bias that wraps beside one that does not");
endtask

// MAX POOLING WITH TIED BOUNDS
// Pixel classes of the 9x9 input, with the streamed weights (8, -8) of channel 0 and (24, -8) of channel 1 in
// mode W.
//   Z  zeros, so P = 0 and R = 0
//   N  (-1, -1), in channel 0 P = -16 and R = 16, so P + R = 0 ties with P' - R' = 0 of Z
//   M  (-1, -2), P + R = 8 in channel 0 is not dominated, and P + R = -8 in channel 1 is
//   X  (64) and Y (-64), where X is never dominated, so nothing drops in mode W
// In mode A, X dominates Y across pixels, which must not drop a group of one pixel.
typedef enum int {
  TIE_Z,
  TIE_N,
  TIE_M,
  TIE_X,
  TIE_Y,
  TIE_RANDOM
} tie_pixel_e;

localparam int TIE_PAIRS[6][2] = '{'{0, 1}, '{2, 3}, '{0, 2}, '{1, 3}, '{0, 3}, '{1, 2}};

function automatic tie_pixel_e tie_class(int y, int x);
  int window = x / 2;
  int position = (y % 2) * 2 + x % 2;
  bit paired = position == TIE_PAIRS[window%6][0] || position == TIE_PAIRS[window%6][1];

  if (y >= 8 || x >= 8) return TIE_RANDOM;
  case (y / 2)
    0: return paired ? TIE_Z : TIE_N;
    1: begin
      if (paired) return TIE_Z;
      // the first unpaired position holds N and the second M
      for (int p = 0; p < position; p++)
      if (p != TIE_PAIRS[window%6][0] && p != TIE_PAIRS[window%6][1]) return TIE_M;
      return TIE_N;
    end
    2: return position == window % 4 ? TIE_Z : TIE_N;
    default: return paired ? TIE_X : TIE_Y;
  endcase
endfunction

function automatic int tie_activation(tie_pixel_e kind, int c);
  case (kind)
    TIE_Z:   return 0;
    TIE_N:   return c < 2 ? -1 : 0;
    TIE_M:   return c == 0 ? -1 : (c == 1 ? -2 : 0);
    TIE_X:   return c == 0 ? 64 : 0;
    TIE_Y:   return c == 0 ? -64 : 0;
    default: return int'($urandom_range(255)) - 128;
  endcase
endfunction

task automatic test_spec_pool_tie();
  layer_t layer = layout::conv_layer(9, 9, 16, 2, 1, 1, 0);
  layer_t mode_w;
  layer_t mode_a;
  outcome_t outcome;
  int n_pixel = -1;
  int z_pixel = -1;

  port(0).random_mode();
  layer.pool_mode = POOL_MAX;
  layer.pool_size = 2;
  layer.pool_stride = 2;
  layer.bias_en = 1'b1;
  hand_clear();
  for (int y = 0; y < 9; y++)
    for (int x = 0; x < 9; x++)
      for (int c = 0; c < 16; c++) hand_act.push_back(tie_activation(tie_class(y, x), c));
  for (int c = 0; c < 16; c++) hand_wgt.push_back(c == 0 ? 8 : (c == 1 ? -8 : 0));
  for (int c = 0; c < 16; c++) hand_wgt.push_back(c == 0 ? 24 : (c == 1 ? -8 : 0));
  hand_quant(3, 1, 0);
  hand_quant(-5, 1, 0);

  // the tie of channel 0 in the first window
  for (int pixel = 0; pixel < 2 * 9; pixel++) begin
    if (pixel % 9 > 1) continue;
    if (tie_class(pixel / 9, pixel % 9) == TIE_N) n_pixel = pixel;
    if (tie_class(pixel / 9, pixel % 9) == TIE_Z) z_pixel = pixel;
  end
  check_value("pool tie: P + R of N", hand_top_1x1(n_pixel, 0, 1'b1) + hand_bound_1x1(
              n_pixel, 0, 1'b1), 0);
  check_value("pool tie: P - R of Z", hand_top_1x1(z_pixel, 0, 1'b1) - hand_bound_1x1(
              z_pixel, 0, 1'b1), 0);

  // Mode W drops channels 0 and 1 of rows 0 and 1, channel 1 of rows 2 and 3, and the 12 groups of the blocks
  // right of and below the 8x8 block, whose pixels lie in no window.
  mode_w = case_spec_layer(layer, SKIP_MODE_W);
  hand_place(0, mode_w, 1'b1);
  run_case_layer(0, mode_w, "pooling tie in mode W", outcome);
  check_case_dropped(0, mode_w, 15, 1'b1, 3, "pooling tie in mode W");

  // pooled outputs (0, 0) and (1, 0), the maximum plus the bias
  check_hand_output(0, mode_w, 0, 0, 0 + 3, "pooling tie in mode W");
  check_hand_output(0, mode_w, 0, 1, 0 - 5, "pooling tie in mode W");
  check_hand_output(0, mode_w, 4, 0, 8 + 3, "pooling tie in mode W");
  check_hand_output(0, mode_w, 4, 1, 0 - 5, "pooling tie in mode W");

  // mode A drops the 17 pixels of row 8 and column 8 alone
  mode_a = case_spec_layer(layer, SKIP_MODE_A);
  hand_place(0, mode_a, 1'b1);
  run_case_layer(0, mode_a, "pooling tie in mode A", outcome);
  check_case_dropped(0, mode_a, 17, 1'b0, 3, "pooling tie in mode A");
endtask

// CYCLE GAIN
// 3x3 ReLU layers to 64 channels in mode A and high-first order, with every bias -R of its channel. Inputs of
// rows and columns 0 to 8 lie in [-8, 7], so their top digit is 0, every output of the top left 8x8 block has
// P + b + R = 0 and its four tiles drop whole. With CASE_LARGE_BIAS on channels 32 to 63, their tiles of the
// other blocks drop whole too. An 8x16x128 input holds eight input-channel blocks a pass, a 16x16x32 input two.
localparam int CASE_LARGE_BIAS = -30_000_000;   // below -136 * S for the largest S of a channel (1152 * 128)

// Inputs of the given top rows and left columns are small, and the others are drawn over the whole INT8 range.
function automatic void case_dense_operands(layer_t layer, bit large_bias, int small_rows,
                                            int small_cols);
  int taps = int'(layer.kernel_h) * int'(layer.kernel_w);

  hand_clear();
  for (int y = 0; y < int'(layer.in_h); y++)
  for (int x = 0; x < int'(layer.in_w); x++)
  for (int c = 0; c < int'(layer.in_c); c++)
  hand_act.push_back(y < small_rows && x < small_cols ? int'($urandom_range(15
                     )) - 8 : int'($urandom_range(255)) - 128);
  for (int o = 0; o < int'(layer.out_c); o++) begin
    longint sum = 0;

    for (int e = 0; e < taps * int'(layer.in_c); e++) begin
      int w = int'($urandom_range(255)) - 128;

      hand_wgt.push_back(w);
      sum += hand_abs(w);
    end
    hand_quant(large_bias && o >= 32 ? CASE_LARGE_BIAS : -int'(8 * sum), 1, 12);
  end
endfunction

function automatic layer_t case_cycle_layer(int in_h, int in_w, int in_c, int out_c);
  layer_t layer = case_spec_layer(
      layout::conv_layer(in_h, in_w, in_c, out_c, 3, 1, 1), SKIP_MODE_A
  );

  layer.relu_en = 1'b1;
  layer.bias_en = 1'b1;
  return layer;
endfunction

// Mode A tiles of the layer, 8x8 pixels by E_w channels.
function automatic int case_cycle_tiles(layer_t layer);
  return ((int'(layer.out_h) + 7) / 8) * ((int'(layer.out_w) + 7) / 8) * ((int'(layer.out_c) + 15) / 16);
endfunction

// Lower passes of a dense mode A tile: of its 32 * B * K dense cycles, the streamed activations of N slice
// positions give (N - 1) / N to the passes after the top one.
function automatic longint case_lower_cycles(layer_t layer, int tiles);
  int positions = prec_bits(layer.act_prec) / 4;
  longint dense = 32 * longint'(channel_words(
      layer.in_c, layer.act_prec
  )) * int'(layer.kernel_h) * int'(layer.kernel_w);

  return longint'(tiles) * dense * (positions - 1) / positions;
endfunction

// Input rows 0 to 8 are zero, so every output of the upper block has P = 0. Channels 0 to 31 have the bias
// -2^29 and drop in every tile, channels 32 to 47 have the bias -R = -8 * S and tie in the upper block, and
// channels 48 to 63 have the bias +1. So exactly 10 of the 16 tiles drop whole, 640 groups.
function automatic void case_upper_zero_operands(layer_t layer, int shift);
  int taps = int'(layer.kernel_h) * int'(layer.kernel_w);

  hand_clear();
  for (int y = 0; y < int'(layer.in_h); y++)
  for (int x = 0; x < int'(layer.in_w); x++)
  for (int c = 0; c < int'(layer.in_c); c++)
  hand_act.push_back(y <= 8 ? 0 : int'($urandom_range(255)) - 128);
  for (int o = 0; o < int'(layer.out_c); o++) begin
    longint sum = 0;

    for (int e = 0; e < taps * int'(layer.in_c); e++) begin
      int w = int'($urandom_range(255)) - 128;

      hand_wgt.push_back(w);
      sum += hand_abs(w);
    end
    hand_quant(o < 32 ? -(1 << 29) : (o < 48 ? -int'(8 * sum) : 1), 1, shift);
  end
endfunction

// Runs the layer with SPEC_EN 1 and 0 on the same operands and gives the cycles saved.
task automatic case_cycle_run(int in_h, int in_w, int in_c, bit large_bias, int dropped_tiles,
                              string what, output longint saved);
  layer_t layer = case_cycle_layer(in_h, in_w, in_c, 64);

  case_dense_operands(layer, large_bias, 9, 9);
  case_cycle_compare(layer, dropped_tiles, -1, what, saved);
endtask

task automatic case_cycle_compare(layer_t layer, int dropped_tiles, longint hand_dropped,
                                  string what, output longint saved);
  layer_t   off;
  outcome_t with_spec;
  outcome_t without_spec;

  port(0).random_mode();
  case_load(0, layer);
  port(0).fixed_mode(20);
  case_compute(0, layer, {what, ", SPEC_EN 1"}, with_spec);
  check_case_dropped(0, layer, hand_dropped, 1'b0, 3, {what, ", SPEC_EN 1"});
  if (jnp_dpi_spec_groups_dropped(0, layout::desc_pack(layer), 1'b0, 3) < 64 * dropped_tiles)
    fail($sformatf(
         "%s: the model drops fewer groups than the %0d tiles that must drop whole",
         what,
         dropped_tiles
         ));
  off = layer;
  off.spec_en = 1'b0;
  case_compute(0, off, {what, ", SPEC_EN 0"}, without_spec);
  check_case_dropped(0, off, 0, 1'b0, 3, {what, ", SPEC_EN 0"});

  saved = longint'(without_spec.job_cycles) - longint'(with_spec.job_cycles);
  $display("PERF %s: JOB_CYCLES %0d with SPEC_EN 1, %0d with SPEC_EN 0, %0d fewer (%0.1f%%)", what,
           with_spec.job_cycles, without_spec.job_cycles, saved,
           100.0 * real'(saved) / real'(without_spec.job_cycles));
  $display("PERF %s: %0d of %0d tiles dropped whole, whose lower passes take %0d dense cycles",
           what, dropped_tiles, case_cycle_tiles(layer), case_lower_cycles(layer, dropped_tiles));
  if (saved <= 0)
    fail($sformatf(
         "%s: %0d cycles with SPEC_EN 1, not below %0d with SPEC_EN 0",
         what,
         with_spec.job_cycles,
         without_spec.job_cycles
         ));
endtask

// The second layer drops two more tiles whole, which must end early and save more cycles.
task automatic test_spec_cycles();
  longint saved_some;
  longint saved_more;

  cycle_limit = 2_000_000;
  case_cycle_run(8, 16, 128, 1'b0, 4, "spec_relu_negative_bias", saved_some);
  case_cycle_run(8, 16, 128, 1'b1, 6, "spec_relu_tiles_dropped", saved_more);
  if (saved_more <= saved_some)
    fail($sformatf(
         "tiles dropped whole: %0d cycles saved with 6 tiles, not more than %0d with 4",
         saved_more,
         saved_some
         ));
endtask

// Passes of two input-channel blocks, so a dropped tile can leave out only one block. The first
// operands drop the upper left block of channels 0 to 31 and every block of channels 32 to 63, the
// others every block of channels 0 to 31 and the upper block of channels 32 to 47.
localparam int CASE_UPPER_ZERO_SETS = 3;

task automatic test_spec_cycles_two_blocks();
  longint saved;

  cycle_limit = 2_000_000;
  case_cycle_run(16, 16, 32, 1'b1, 10, "spec_relu_two_blocks", saved);
  for (int data_set = 0; data_set < CASE_UPPER_ZERO_SETS; data_set++) begin
    layer_t layer = case_cycle_layer(16, 16, 32, 64);

    case_upper_zero_operands(layer, 12);
    case_cycle_compare(layer, 10, 640, $sformatf(
                       "spec_relu_two_blocks_upper_zero, data set %0d", data_set), saved);
  end
endtask

// The same layer with every shift 0, on five data sets drawn from fixed seeds. The generator is seeded again
// before each data set, so a data set does not change when the draws before it do.
localparam int CASE_RANDOM_SEEDS[5] = '{3901, 3902, 3903, 3904, 3905};

task automatic test_spec_cycles_two_blocks_random();
  longint saved;

  cycle_limit = 2_000_000;
  foreach (CASE_RANDOM_SEEDS[data_set]) begin
    layer_t layer = case_cycle_layer(16, 16, 32, 64);

    process::self().srandom(CASE_RANDOM_SEEDS[data_set]);
    case_upper_zero_operands(layer, 0);
    case_cycle_compare(layer, 10, 640, $sformatf(
                       "spec_relu_two_blocks_random, seed %0d", CASE_RANDOM_SEEDS[data_set]),
                       saved);
  end
endtask

// ERRORS INSIDE A SPECULATIVE TILE
// Outputs of rows 0 to 3 drop and the others do not, so every tile of the upper blocks drops a part of its
// groups. A clean run gives the cycle of the first high-first tile and the mean tile length. The errors land a
// half, three quarters and a quarter of a tile after that point, and a clean run of the same layer follows each.
longint case_first_tile;
longint case_tile_cycles;

task automatic case_watch_first_tile(int inst);
  logic [31:0] tiles = 0;

  while (tiles == 0 && irq_rise_cycle[inst] <= doorbell_cycle[inst])
    reg_read(inst, REG_TILES_HIGH_FIRST, tiles);
  case_first_tile = cycle - doorbell_cycle[inst];
endtask

task automatic case_clean_run(layer_t layer, string what);
  outcome_t outcome;

  case_compute(0, layer, what, outcome);
  check_case_dropped(0, layer, -1, 1'b0, 3, what);
endtask

task automatic test_spec_errors();
  layer_t layer = case_cycle_layer(16, 16, 32, 32);
  expect_t expected;
  outcome_t outcome;
  logic [31:0] tiles;
  int limit;

  cycle_limit = 2_000_000;
  case_dense_operands(layer, 1'b0, 5, 16);
  port(0).random_mode();
  case_load(0, layer);

  // reference run
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  fork
    case_watch_first_tile(0);
    wait_job(0, expect_mode_run(), outcome, "speculative layer before the errors");
  join
  compare_spad(0, layer.out_base, out_words(layer), "speculative layer before the errors");
  check_case_dropped(0, layer, -1, 1'b0, 3, "speculative layer before the errors");
  if (jnp_dpi_spec_groups_dropped(0, layout::desc_pack(layer), 1'b0, 3) < 4 * 16 * 2)
    fail("speculative layer before the errors: the model drops fewer groups than rows 0 to 3 hold");
  reg_read(0, REG_TILES_HIGH_FIRST, tiles);
  if (tiles == 0) fail("speculative layer before the errors: no high-first tile");
  else case_tile_cycles = outcome.job_cycles / tiles;
  $display("SPEC first high-first tile at %0d cycles, %0d cycles a tile", case_first_tile,
           case_tile_cycles);

  // abort
  put_layer(0, ring_head[0], layer);
  expected = expect_error(ERR_ABORTED, entry_addr(0, ring_head[0]));
  expected.later = 0;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  while (cycle < doorbell_cycle[0] + case_first_tile + case_tile_cycles / 2) @(posedge clk);
  reg_write(0, REG_ABORT, 1);
  expected.detect_cycle = last_write_cycle(0) + 1;
  wait_job(0, expected, outcome, "abort inside a speculative tile");
  case_clean_run(layer, "clean speculative layer after an abort");

  // watchdog
  limit = int'(case_first_tile + 3 * case_tile_cycles / 4);
  reg_write(0, REG_WATCHDOG, limit);
  put_layer(0, ring_head[0], layer);
  expected = expect_error(ERR_WATCHDOG, entry_addr(0, ring_head[0]));
  expected.later = 0;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  expected.detect_cycle = doorbell_cycle[0] + limit;
  wait_job(0, expected, outcome, "watchdog inside a speculative tile");
  if (outcome.end_cycle < doorbell_cycle[0] + limit)
    fail($sformatf(
         "watchdog failure %0d cycles after the doorbell, limit %0d",
         outcome.end_cycle - doorbell_cycle[0],
         limit
         ));
  reg_write(0, REG_WATCHDOG, 0);
  case_clean_run(layer, "clean speculative layer after a watchdog expiry");

  // accumulator double-bit error, from flips of every word each cycle
  // Mode W tiles pass the accumulator SRAM, where mode A tiles of this layer go straight to the
  // post-processor.
  put_layer(0, ring_head[0], with_modes(layer, SKIP_MODE_W, ORDER_HIGH_FIRST));
  expected = expect_error(ERR_ACC_DED, 0, 1'b0);
  expected.detect_cycle = DETECT_FAULT;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  fork
    acc_flip_from(0, doorbell_cycle[0] + case_first_tile, 5000);
    wait_job(0, expected, outcome, "accumulator double-bit error inside a speculative tile");
  join
  if (outcome.err_addr >= ACC_WORDS)
    fail($sformatf("ACC_DED address %0d outside the accumulators", outcome.err_addr));
  reg_expect(0, REG_FAULT_STATUS, FAULT_ACC_DED, FAULT_ACC_DED);
  clear_faults(0);
  case_clean_run(layer, "clean speculative layer after an accumulator double-bit error");
endtask

// HOLD OF LOWER PASSES
// A 1x1 INT16 x INT16 layer in mode A whose channel groups 8 to 15 and 24 to 31 carry a bias far below -(P + R),
// so their tiles drop whole and the others keep their groups. Decisions then alternate, so tiles that hold follow
// tiles that do not. The 192 input channels give lower passes of 576 dense cycles a tile, so predicted tiles hold.
localparam int HOLD_CHANNELS = 192;
localparam int HOLD_BIAS = -300_000_000;  // below -(P + R), and M + |b| below 2^31
localparam int HOLD_WEIGHT = 40;

task automatic test_spec_hold();
  layer_t layer = case_spec_layer(
      layout::conv_layer(5, 12, HOLD_CHANNELS, 40, 1, 1, 0), SKIP_MODE_A
  );
  layer_t off;
  outcome_t outcome;

  port(0).random_mode();
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT16;
  layer.out_prec = PREC_INT16;
  layer.relu_en  = 1'b1;
  layer.bias_en  = 1'b1;
  hand_clear();
  for (int pixel = 0; pixel < 5 * 12; pixel++)
    for (int c = 0; c < HOLD_CHANNELS; c++)
      hand_act.push_back(pixel == 0 ? (c % 2 ? 32767 : -32768) : int'($urandom_range(65535
                         )) - 32768);
  for (int o = 0; o < 40; o++) begin
    for (int c = 0; c < HOLD_CHANNELS; c++)
    hand_wgt.push_back(int'($urandom_range(2 * HOLD_WEIGHT)) - HOLD_WEIGHT);
    hand_quant(o / 8 % 2 ? HOLD_BIAS : int'($urandom_range(20000)) - 10000, 1, 16);
  end
  case_load(0, layer);

  case_compute(0, layer, "held tiles between kept ones, SPEC_EN 1", outcome);
  check_case_dropped(0, layer, -1, 1'b0, 3, "held tiles between kept ones, SPEC_EN 1");
  if (jnp_dpi_spec_groups_dropped(0, layout::desc_pack(layer), 1'b0, 3) < 2 * 60)
    fail(
        "held tiles between kept ones: the model drops fewer groups than the two biased groups hold");
  off = layer;
  off.spec_en = 1'b0;
  case_compute(0, off, "held tiles between kept ones, SPEC_EN 0", outcome);
  check_case_dropped(0, off, 0, 1'b0, 3, "held tiles between kept ones, SPEC_EN 0");
endtask

// TEST DISPATCH
function automatic bit spec_case_test(string name);
  case (name)
    "top_spec_review", "top_spec_bias_wrap", "top_spec_pool_tie", "top_spec_cycles", "top_spec_errors",
        "top_spec_hold", "top_spec_cycles_two_blocks", "top_spec_cycles_two_blocks_random":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_spec_case_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  case (name)
    "top_spec_review": test_spec_review();
    "top_spec_bias_wrap": test_spec_bias_wrap();
    "top_spec_pool_tie": test_spec_pool_tie();
    "top_spec_cycles": test_spec_cycles();
    "top_spec_hold": test_spec_hold();
    "top_spec_cycles_two_blocks": test_spec_cycles_two_blocks();
    "top_spec_cycles_two_blocks_random": test_spec_cycles_two_blocks_random();
    default: test_spec_errors();
  endcase
endtask
