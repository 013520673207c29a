// SPECULATION LAYER KINDS
typedef enum int {
  SPEC_RELU,
  SPEC_POOL
} spec_kind_e;

// Bias profiles of a drawn layer
typedef enum int {
  BIAS_ALL_NEGATIVE,     // every channel far below zero, so whole tiles drop
  BIAS_MOSTLY_NEGATIVE,
  BIAS_SPREAD            // both signs over a wide range
} bias_profile_e;

int spec_layers_run = 0;
int spec_layers_dropping = 0;

// OPERANDS IN THE MODEL SCRATCHPAD
function automatic longint spec_element(int inst, int byte_base, int word, int index, int prec);
  bit [127:0] data;
  int bits = prec_bits(prec);
  longint raw;

  jnp_dpi_spad_read_word(inst, byte_base / 16 + word, data);
  raw = longint'((data >> (index * bits)) & ((128'd1 << bits) - 1));
  return raw >= (longint'(1) << (bits - 1)) ? raw - (longint'(1) << bits) : raw;
endfunction

function automatic longint magnitude(longint value);
  return value < 0 ? -value : value;
endfunction

// Sum of |W| over the reduction of one output channel, the S of mode A.
function automatic longint channel_magnitude(int inst, layer_t layer, int channel);
  int per_word = 128 / prec_bits(layer.wgt_prec);
  int words = channel_words(layer.in_c, layer.wgt_prec);
  int taps = int'(layer.kernel_h) * int'(layer.kernel_w);
  longint total = 0;

  for (int tap = 0; tap < taps; tap++)
  for (int c = 0; c < int'(layer.in_c); c++)
  total += magnitude(
      spec_element(
          inst,
          layer.wgt_base,
          (channel * taps + tap) * words + c / per_word,
          c % per_word,
          layer.wgt_prec)
  );
  return total;
endfunction

// Largest S of mode W over the output pixels, bounded by every tap reading the largest input position.
function automatic longint pixel_magnitude_bound(int inst, layer_t layer);
  int per_word = 128 / prec_bits(layer.act_prec);
  int words = channel_words(layer.in_c, layer.act_prec);
  longint largest = 0;

  for (int position = 0; position < int'(layer.in_h) * int'(layer.in_w); position++) begin
    longint total = 0;

    for (int e = 0; e < words * per_word; e++)
    total += magnitude(
        spec_element(
            inst, layer.act_base, position * words + e / per_word, e % per_word, layer.act_prec)
    );
    if (total > largest) largest = total;
  end
  return largest * int'(layer.kernel_h) * int'(layer.kernel_w);
endfunction

// Largest full sum plus lower-pass bound for a streamed operand, or -1 when no output can qualify.
function automatic longint streamed_bound(int prec, longint sum);
  int bits = prec_bits(prec);
  longint top = longint'(1) << (bits - 1);
  longint remaining = bits == 16 ? 2184 : 8;

  if (bits == 4 || top * sum >= longint'(1) << 30) return -1;
  return (top + remaining) * sum;
endfunction

// REQUANTIZATION TABLE
// The bias of every channel is drawn against the bound of the sum in the modes the layer can run, so
// that many outputs are negative and the ReLU rule can decide them.
task automatic load_spec_quant(int inst, layer_t layer, bias_profile_e profile);
  layer_t loader = carrier_layer();
  outcome_t outcome;
  byte unsigned data[$];
  int terms = int'(layer.in_c) * int'(layer.kernel_h) * int'(layer.kernel_w);
  int out_bits = prec_bits(layer.out_prec);
  int spread_bits = (stimulus::clog2_int(
      terms
  ) + 1) / 2 + prec_bits(
      layer.act_prec
  ) - 1 + prec_bits(
      layer.wgt_prec
  ) - 1;
  longint pixel_sum = pixel_magnitude_bound(inst, layer);
  longint unsigned addr;

  for (int o = 0; o < int'(layer.out_c); o++) begin
    longint scale = 0;
    longint bound_a = streamed_bound(layer.act_prec, channel_magnitude(inst, layer, o));
    longint bound_w = streamed_bound(layer.wgt_prec, pixel_sum);
    longint bias;
    logic [31:0] multiplier = $urandom_range(32767, 16384);
    int shift = spread_bits + 15 - (out_bits - 1) + int'($urandom_range(2)) - 1;
    int roll = pick(0, 99);

    if (layer.skip_mode != SKIP_MODE_W && bound_a > scale) scale = bound_a;
    if (layer.skip_mode != SKIP_MODE_A && bound_w > scale) scale = bound_w;
    if (scale <= 0) scale = longint'(1) << (spread_bits > 28 ? 28 : spread_bits);
    case (profile)
      BIAS_ALL_NEGATIVE: bias = -(scale + scale * pick(0, 50) / 100);
      BIAS_MOSTLY_NEGATIVE:
      bias = roll < 90 ? -(scale + scale * pick(0, 50) / 100) : -(scale >> pick(1, 6));
      default: bias = roll < 20 ? (scale >> pick(1, 4)) : -(scale >> pick(0, 6));
    endcase
    if (bias > (longint'(1) << 30)) bias = longint'(1) << 30;
    if (bias < -(longint'(1) << 30)) bias = -(longint'(1) << 30);

    // a few channels that never qualify
    if (profile != BIAS_ALL_NEGATIVE && roll >= 94) multiplier = roll >= 97 ? 32'd0 : -multiplier;
    if (shift < 0) shift = 0;
    for (int b = 0; b < 4; b++) data.push_back(8'(bias >> (8 * b)));
    for (int b = 0; b < 4; b++) data.push_back(multiplier[8*b+:8]);
    data.push_back(8'(shift) | 8'($urandom_range(3) << 6));
    for (int b = 9; b < 16; b++) data.push_back(8'($urandom));
  end
  addr = ext_alloc(inst, data.size());
  memory::init_bytes(addr, data);
  loader.xfer[0] = layout::contiguous_xfer(1'b0, addr, layer.quant_base, data.size());
  run_layer(inst, loader, "requantization table load", outcome);
endtask

// RANDOM LAYERS
localparam longint SPEC_LAYER_COST = 5_000;  // estimated cycles of one compute job at most

// Mode W sends every weight word of the 64 channels once per array tile and slice position, which sets the
// cost of these small layers.
function automatic longint spec_layer_cost(layer_t layer);
  int e_a = 128 / prec_bits(layer.act_prec);
  int e_w = 128 / prec_bits(layer.wgt_prec);
  longint taps = int'(layer.kernel_h) * int'(layer.kernel_w);
  longint super_tiles = ((int'(layer.out_h) * int'(layer.out_w) + 63) / 64 + 1) * ((int'(layer.out_c) + 63) / 64);
  longint mode_a = super_tiles * ((int'(layer.out_c) + e_w - 1) / e_w) * channel_words(
      layer.in_c, layer.act_prec
  ) * taps * 32 * prec_bits(
      layer.act_prec
  ) / 4;
  longint mode_w = super_tiles * (64 / e_a) * 64 * channel_words(
      layer.in_c, layer.wgt_prec
  ) * taps * prec_bits(
      layer.wgt_prec
  ) / 4;

  if (layer.skip_mode == SKIP_MODE_A) return mode_a;
  if (layer.skip_mode == SKIP_MODE_W) return mode_w;
  return mode_a > mode_w ? mode_a : mode_w;
endfunction

function automatic layer_t draw_spec_layer(spec_kind_e kind, int act_prec, int wgt_prec,
                                           int skip_mode);
  layer_t layer;
  int out_channels[5] = '{8, 16, 24, 40, 72};
  int in_channels[4] = '{8, 16, 24, 40};

  do begin
    if (chance(50)) begin
      layer = layout::conv_layer(pick(2, 10), pick(4, 16), in_channels[pick(0, 3)],
                                 out_channels[pick(0, 4)], 1, 1, 0);
      layer.layer_type = TYPE_MATMUL;
    end else begin
      int kernel = chance(60) ? 3 : 1;
      int stride = chance(25) ? 2 : 1;

      layer = layout::conv_layer(
          pick(
              4, 12
          ),
          pick(
              4, 16
          ),
          in_channels[pick(
              0, 3
          )],
          out_channels[pick(
              0, 4
          )],
          kernel,
          stride,
          kernel == 3 && chance(
              70) ? 1 : 0
      );
    end
    layer.act_prec = act_prec;
    layer.wgt_prec = wgt_prec;
    layer.out_prec = pick(0, 2);
    layer.skip_mode = skip_mode;
    layer.slice_order = chance(65) ? ORDER_HIGH_FIRST : ORDER_AUTO;
    layer.bias_en = chance(85);
    if (kind == SPEC_RELU) begin
      layer.relu_en = 1'b1;
    end else begin
      layer.relu_en = chance(60);
      layer.pool_mode = POOL_MAX;
      layer.pool_size = chance(50) ? 2 : 3;
      layer.pool_stride = chance(30) ? 1 : 2;
    end
  end while (int'(layer.out_h) * int'(layer.out_w) > 128 || spec_layer_cost(
      layer
  ) > SPEC_LAYER_COST ||
      (kind == SPEC_POOL && (int'(layer.out_h) < int'(layer.pool_size) ||
                             int'(layer.out_w) < int'(layer.pool_size) || !pool_buffer_fits(
      layer
  ))) || (layer.slice_order == ORDER_AUTO && int'(layer.out_h) * int'(layer.out_w) <= 64 &&
          int'(layer.out_c) <= 64));
  return layer;
endfunction

// Streamed INT16 against broadcast INT16 gives sums far past 2^31, so the broadcast operand is kept small.
function automatic place_t spec_place(layer_t layer);
  place_t place = place_default();
  bit small_weights = layer.skip_mode == SKIP_MODE_AUTO ? chance(
      50
  ) : layer.skip_mode == SKIP_MODE_A;

  place.load_quant = 1'b0;
  place.misalign   = 1'b1;
  if (layer.act_prec == PREC_INT16 && layer.wgt_prec == PREC_INT16) begin
    if (small_weights) place.wgt_style = STYLE_SMALL;
    else place.act_style = STYLE_SMALL;
  end else if (chance(20)) begin
    place.wgt_style = STYLE_HALF_ZERO;
  end
  return place;
endfunction

// RUNS
task automatic run_spec_compute(int inst, layer_t layer, string what, output longint dropped);
  outcome_t outcome;
  logic [31:0] value;
  longint unsigned skip_act;
  longint unsigned skip_wgt;

  layer.xfer = '0;
  layer.last = 1'b1;
  put_layer(inst, ring_head[inst], layer);
  run_job(inst, (ring_head[inst] + 1) % ring_size[inst], expect_model(), outcome, what);
  compare_spad(inst, layer.out_base, out_words(layer), what);
  reg_read(inst, REG_GROUPS_DROPPED, value);
  read_counter64(inst, REG_SKIP_ACT_LO, skip_act);
  read_counter64(inst, REG_SKIP_WGT_LO, skip_wgt);
  dropped = jnp_dpi_modes_dropped(inst);
  $display("SPEC %s: GROUPS_DROPPED %0d, model %0d, skipped %0d/%0d, %0d cycles", what, value,
           dropped, skip_act, skip_wgt, outcome.job_cycles);
endtask

// Runs a layer with SPEC_EN 1 and again with SPEC_EN 0 on the same operands. Both runs are compared with
// the model, and with each other word by word.
task automatic run_spec_pair(int inst, layer_t layer, bias_profile_e profile, string what);
  place_t place = spec_place(layer);
  logic [127:0] first[$];
  longint dropped;
  longint dropped_off;
  int errors_before = total_errors();

  load_operands(inst, layer, place);
  load_spec_quant(inst, layer, profile);

  layer.spec_en = 1'b1;
  run_spec_compute(inst, layer, {what, ", SPEC_EN 1"}, dropped);
  for (int w = 0; w < out_words(layer); w++) begin
    logic [127:0] data;

    spad_backdoor_read(inst, layer.out_base / 16 + w, data);
    first.push_back(data);
  end

  layer.spec_en = 1'b0;
  run_spec_compute(inst, layer, {what, ", SPEC_EN 0"}, dropped_off);
  for (int w = 0; w < out_words(layer); w++) begin
    logic [127:0] data;

    spad_backdoor_read(inst, layer.out_base / 16 + w, data);
    if (data !== first[w]) begin
      fail($sformatf(
           "%s: output word %0d is 0x%032h with SPEC_EN 0 and 0x%032h with SPEC_EN 1",
           what,
           w,
           data,
           first[w]
           ));
      break;
    end
  end
  if (dropped_off != 0)
    fail($sformatf("%s: the model drops %0d groups with SPEC_EN 0", what, dropped_off));

  spec_layers_run++;
  if (dropped > 0) spec_layers_dropping++;
  $display("LAYER %s: %s, skip %0d order %0d, bias profile %0d", what, layer_text(layer),
           layer.skip_mode, layer.slice_order, profile);
  if (total_errors() != errors_before) $display("LAYER %s failed: %s", what, layer_text(layer));
endtask

// Every pairing of activation and weight precision, with the bias profile and the operation drawn per layer.
task automatic test_spec(spec_kind_e kind, int skip_mode, int rounds, int least_dropping);
  port(0).random_mode();
  cycle_limit = 3_000_000;
  for (int round = 0; round < rounds; round++) begin
    for (int act = 0; act < 3; act++) begin
      for (int wgt = 0; wgt < 3; wgt++) begin
        layer_t layer = draw_spec_layer(kind, act, wgt, skip_mode);
        int roll = pick(0, 99);
        bias_profile_e profile = roll < 45 ? BIAS_ALL_NEGATIVE : (roll < 80 ? BIAS_MOSTLY_NEGATIVE : BIAS_SPREAD);

        run_spec_pair(0, layer, profile, $sformatf(
                      "%s skip %0d a%0d w%0d round %0d",
                      kind == SPEC_RELU ? "relu" : "max pool",
                      skip_mode,
                      prec_bits(
                          act
                      ),
                      prec_bits(
                          wgt
                      ),
                      round
                      ));
      end
    end
  end
  $display("SPEC layers %0d, with groups dropped in the model %0d", spec_layers_run,
           spec_layers_dropping);
  if (spec_layers_dropping < least_dropping)
    fail($sformatf(
         "only %0d of %0d layers drop groups in the model, the test asks for %0d",
         spec_layers_dropping,
         spec_layers_run,
         least_dropping
         ));
endtask

function automatic bit spec_test(string name);
  case (name)
    "top_spec_relu_a", "top_spec_relu_w", "top_spec_relu_auto", "top_spec_pool_a", "top_spec_pool_w",
      "top_spec_pool_auto":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_spec_test(string name);
  reset_all();
  setup_ring(0, region_base(0), 8);
  case (name)
    "top_spec_relu_a": test_spec(SPEC_RELU, SKIP_MODE_A, 2, 4);
    "top_spec_relu_w": test_spec(SPEC_RELU, SKIP_MODE_W, 2, 4);
    "top_spec_relu_auto": test_spec(SPEC_RELU, SKIP_MODE_AUTO, 2, 4);
    "top_spec_pool_a": test_spec(SPEC_POOL, SKIP_MODE_A, 2, 4);
    "top_spec_pool_w": test_spec(SPEC_POOL, SKIP_MODE_W, 2, 4);
    "top_spec_pool_auto": test_spec(SPEC_POOL, SKIP_MODE_AUTO, 2, 4);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
