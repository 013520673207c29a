// RANDOM RING SETTINGS
localparam int RING_LAYER_COST = 24_000;  // estimated compute cycles of one drawn layer at most
localparam int RING_LAYER_BYTES = 112 * 1024;  // scratchpad bytes of one drawn layer at most
localparam int RING_JOB_LAYERS = 4;
localparam longint RING_CYCLE_BUDGET = 100_000;  // no new job starts after this many cycles

// Counters of the finished jobs of both instances, which must show every feature of the shipped design
longint ring_tiles_w = 0;
longint ring_tiles_high_first = 0;
longint ring_groups_dropped = 0;
int ring_held_weight_layers = 0;

typedef enum int {
  CHAIN_NONE,
  CHAIN_SPAD,  // input is the previous layer's output region
  CHAIN_MEMORY   // input is loaded from the previous layer's stored output, behind FENCE_LOAD_AFTER_STORE
} chain_e;

function automatic int pick(int low, int high);
  return int'($urandom_range(high, low));
endfunction

function automatic bit chance(int percent);
  return $urandom_range(99) < percent;
endfunction

function automatic int ceil_div(int a, int b);
  return (a + b - 1) / b;
endfunction

// COST OF A LAYER
// Forced mode W is taken as twice the dense cycles, the fetch bound of a layer that does not hold its weights,
// and forced high-first order as one merged cost per slice position of the streamed operand.
function automatic longint layer_cost(layer_t layer);
  int e_a = 128 / prec_bits(layer.act_prec);
  int e_w = 128 / prec_bits(layer.wgt_prec);
  longint pixel_tiles = ceil_div(int'(layer.out_h) * int'(layer.out_w), 64);
  longint taps = int'(layer.kernel_h) * int'(layer.kernel_w);
  longint dense = pixel_tiles * ceil_div(layer.out_c, e_w) * ceil_div(layer.in_c, e_a) * taps * 32;
  bit mode_w = layer.skip_mode == SKIP_MODE_W;

  case (int'(layer.layer_type))
    TYPE_DEPTHWISE: return pixel_tiles * ceil_div(layer.in_c, e_a < e_w ? e_a : e_w) * taps * 32;
    TYPE_ADD: return 2 * longint'(layer.in_h) * layer.in_w * channel_words(layer.in_c, PREC_INT16);
    default: begin
      if (mode_w) dense *= 2;
      if (layer.slice_order == ORDER_HIGH_FIRST)
        dense *= prec_bits(mode_w ? layer.wgt_prec : layer.act_prec) / 4;
      return dense;
    end
  endcase
endfunction

function automatic int layer_bytes(layer_t layer, bit with_act);
  int bytes = 16 * (wgt_words(
      layer
  ) + out_words(
      layer
  ) + int'(layer.out_c)) + (layer.table_en ? 256 : 0);

  return bytes + (with_act ? 16 * act_words(layer) : 0);
endfunction

// RANDOM LAYER
// Draws the kernel and padding of one axis so that the padded input covers the kernel.
function automatic void draw_axis(int size, output int kernel, output int pad_low,
                                  output int pad_high);
  do begin
    kernel   = chance(30) ? 1 : pick(1, 7);
    pad_low  = pick(0, kernel - 1);
    pad_high = pick(0, kernel - 1);
  end while (size + pad_low + pad_high < kernel);
endfunction

function automatic layer_t draw_shape(layer_t previous, chain_e chain);
  layer_t layer = '0;
  int kernel;
  int pad_low;
  int pad_high;
  int roll = pick(0, 9);

  layer.layer_type = roll < 4 ? TYPE_CONV : (roll < 6 ? TYPE_DEPTHWISE : (roll < 8 ? TYPE_MATMUL : TYPE_ADD));
  layer.act_prec = pick(0, 2);
  layer.wgt_prec = pick(0, 2);
  layer.out_prec = pick(0, 2);
  if (chance(15)) begin
    layer.in_h = pick(1, 3);
    layer.in_w = pick(30, 120);
  end else if (chance(45)) begin
    layer.in_h = pick(1, 6);
    layer.in_w = pick(1, 9);
  end else begin
    layer.in_h = pick(5, 24);
    layer.in_w = pick(5, 24);
  end
  layer.in_c  = chance(30) ? pick(1, 8) : pick(9, 80);
  layer.out_c = chance(30) ? pick(1, 8) : pick(9, 80);
  if (chain != CHAIN_NONE) begin
    layer.act_prec = previous.out_prec;
    layer.in_h = pooled_h(previous);
    layer.in_w = pooled_w(previous);
    layer.in_c = previous.out_c;
  end

  layer.kernel_h = 1;
  layer.kernel_w = 1;
  layer.stride   = 1;
  case (int'(layer.layer_type))
    TYPE_CONV, TYPE_DEPTHWISE: begin
      draw_axis(layer.in_h, kernel, pad_low, pad_high);
      layer.kernel_h = kernel;
      layer.pad_top = pad_low;
      layer.pad_bottom = pad_high;
      draw_axis(layer.in_w, kernel, pad_low, pad_high);
      layer.kernel_w = kernel;
      layer.pad_left = pad_low;
      layer.pad_right = pad_high;
      layer.stride = pick(1, 2);
      if (layer.layer_type == TYPE_DEPTHWISE) layer.out_c = layer.in_c;
    end
    TYPE_ADD: layer.out_c = layer.in_c;
    default:  ;
  endcase
  layout::fix_out_shape(layer);
  return layer;
endfunction

function automatic void draw_options(ref layer_t layer);
  layer.relu_en = chance(35);
  layer.table_en = chance(20);
  layer.bias_en = chance(50);
  layer.skip_mode = pick(0, 2);
  layer.slice_order = pick(0, 2);
  layer.spec_en = chance(50);
  if (layer.spec_en && chance(40)) begin
    layer.relu_en  = 1'b1;
    layer.table_en = 1'b0;
    layer.bias_en  = 1'b1;
    if (layer.slice_order == ORDER_MERGED) layer.slice_order = ORDER_HIGH_FIRST;
  end
  layer.fence_load_compute = chance(15);
  layer.fence_load_store = chance(15);
  layer.fence_compute_store = chance(15);
  if (layer.layer_type != TYPE_ADD && chance(30)) begin
    int size = pick(2, 3);

    if (int'(layer.out_h) >= size && int'(layer.out_w) >= size) begin
      layer.pool_mode   = pick(POOL_MAX, POOL_AVERAGE);
      layer.pool_size   = size;
      layer.pool_stride = pick(1, 2);
      if (!pool_buffer_fits(layer)) layer.pool_mode = POOL_NONE;
    end
  end
endfunction

// Redraws until the layer fits the cost and size limits. A chained draw falls back to a fresh input.
function automatic layer_t draw_layer(layer_t previous, inout chain_e chain);
  layer_t layer;

  for (int attempt = 0; attempt < 200; attempt++) begin
    if (attempt == 100) chain = CHAIN_NONE;
    layer = draw_shape(previous, chain);
    draw_options(layer);
    if (layer_cost(
            layer
        ) <= RING_LAYER_COST && layer_bytes(
            layer, chain != CHAIN_SPAD
        ) <= RING_LAYER_BYTES)
      return layer;
  end
  chain = CHAIN_NONE;
  layer = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  draw_options(layer);
  return layer;
endfunction

function automatic style_e draw_style();
  case (pick(
      0, 9
  ))
    0: return STYLE_DENSE;
    1: return STYLE_HALF_ZERO;
    2: return STYLE_SMALL;
    3: return STYLE_EXTREME;
    4: return STYLE_ZERO;
    default: return STYLE_RANDOM;
  endcase
endfunction

// Layers whose descriptor allows speculation, given a high-first tile
function automatic bit ring_may_drop(layer_t layer);
  return (layer.layer_type == TYPE_CONV || layer.layer_type == TYPE_MATMUL) && layer.spec_en &&
      !layer.table_en && (layer.relu_en || layer.pool_mode == POOL_MAX);
endfunction

// Mode W forced in merged order on a layer whose weights fit the weight buffer. SLICE_ORDER 0 without
// speculation and INT4 weights give merged order too.
function automatic bit ring_holds_weights(layer_t layer);
  int words = channel_words(layer.in_c, layer.wgt_prec);
  bit merged = layer.slice_order == ORDER_MERGED || (layer.slice_order == ORDER_AUTO && !layer.spec_en) ||
      layer.wgt_prec == PREC_INT4;

  return layer.layer_type != TYPE_DEPTHWISE && layer.layer_type != TYPE_ADD &&
      layer.skip_mode == SKIP_MODE_W && merged &&
      64 * words * int'(layer.kernel_h) * int'(layer.kernel_w) <= 4096;
endfunction

// PLACEMENT
// Regions of one job are placed one after the other, so no fence is needed and the drawn fences only add order.
function automatic int spad_take(ref int next, input int bytes);
  int base = next;

  next = (next + bytes + 15) & ~15;
  return base;
endfunction

function automatic void place_ring_layer(int inst, ref layer_t layer, input layer_t previous,
                                         input chain_e chain, ref int next);
  place_t place = place_default();
  int roll = pick(0, 9);

  place.auto_spad  = 1'b0;
  place.act_style  = draw_style();
  place.wgt_style  = draw_style();
  place.quant_mode = roll == 0 ? QUANT_WIDE : (roll == 1 ? QUANT_UNIT : QUANT_SCALED);
  if (ring_may_drop(layer) && layer.bias_en && chance(60)) place.quant_mode = QUANT_NEGATIVE;
  place.misalign = chance(70);
  place.load_act = chain == CHAIN_NONE;

  if (chain == CHAIN_SPAD) layer.act_base = previous.out_base;
  else layer.act_base = spad_take(next, 16 * act_words(layer));
  layer.wgt_base   = spad_take(next, 16 * wgt_words(layer));
  layer.quant_base = spad_take(next, 16 * int'(layer.out_c) + (layer.table_en ? 256 : 0));
  layer.table_base = layer.table_en ? layer.quant_base + 19'(16 * int'(layer.out_c)) : 19'd0;
  layer.out_base   = spad_take(next, 16 * out_words(layer));
  place_layer(inst, layer, place);

  if (chain == CHAIN_MEMORY) begin
    layer.xfer[0] = layout::contiguous_xfer(1'b0, previous.xfer[3].ext_addr, layer.act_base,
                                            16 * act_words(layer));
    layer.fence_load_store = 1'b1;
  end
endfunction

// PORT BEHAVIOUR
function automatic void draw_port(int inst);
  port_state st = port(inst);

  if (chance(10)) begin
    st.fixed_mode(pick(20, 300));
    return;
  end
  st.random_mode();
  st.latency_min = pick(1, 40);
  st.latency_max = st.latency_min + pick(0, chance(30) ? 300 : 60);
  st.ar_ready_percent = pick(20, 100);
  st.aw_ready_percent = pick(20, 100);
  st.w_ready_percent = pick(20, 100);
  st.r_valid_percent = pick(20, 100);
  st.b_valid_percent = pick(20, 100);
  st.interleave = chance(70);
endfunction

// ONE JOB
task automatic ring_job(int inst, int number, inout int layers_run);
  layer_t layers[$];
  layer_t previous = '0;
  chain_e chains[$];
  int count = pick(
      1, RING_JOB_LAYERS < ring_size[inst] - 1 ? RING_JOB_LAYERS : ring_size[inst] - 1
  );
  int next = 16 * pick(0, 1024);
  int entry = ring_head[inst];
  int errors_before = total_errors();
  string what = $sformatf("instance %0d ring job %0d", inst + 1, number);
  outcome_t outcome;

  for (int k = 0; k < count; k++) begin
    chain_e chain = CHAIN_NONE;
    layer_t layer;

    if (k > 0 && chance(50)) chain = chance(70) ? CHAIN_SPAD : CHAIN_MEMORY;
    layer = draw_layer(previous, chain);
    if (next + layer_bytes(layer, chain != CHAIN_SPAD) > SPAD_BYTES) break;
    place_ring_layer(inst, layer, previous, chain, next);
    layer.last = 1'b0;
    layers.push_back(layer);
    chains.push_back(chain);
    previous = layer;
  end
  layers[layers.size()-1].last = 1'b1;
  foreach (layers[k]) put_layer(inst, (entry + k) % ring_size[inst], layers[k]);

  draw_port(inst);
  start_job(inst, (entry + layers.size()) % ring_size[inst]);
  if (model_code[inst] != 0)
    fail($sformatf(
         "%s: the model refuses a drawn layer with code %0d sub-code %0d at 0x%0h",
         what,
         model_code[inst],
         model_sub_code[inst],
         model_err_addr[inst]
         ));
  wait_job(inst, expect_model(), outcome, what);
  $display("RING %s: %0d layers, %0d cycles", what, layers.size(), outcome.job_cycles);
  if (outcome.state == STATE_DONE) begin
    logic [31:0] value;

    reg_read(inst, REG_TILES_MODE_W, value);
    ring_tiles_w += value;
    reg_read(inst, REG_TILES_HIGH_FIRST, value);
    ring_tiles_high_first += value;
    reg_read(inst, REG_GROUPS_DROPPED, value);
    ring_groups_dropped += value;
    foreach (layers[k]) ring_held_weight_layers += ring_holds_weights(layers[k]);
  end
  foreach (layers[k]) begin
    $display("RING %s layer %0d (input %s): %s skip %0d order %0d spec %0d fences %0d%0d%0d", what,
             k, chains[k].name(), layer_text(layers[k]), layers[k].skip_mode,
             layers[k].slice_order, layers[k].spec_en, layers[k].fence_load_compute,
             layers[k].fence_load_store, layers[k].fence_compute_store);
    if (total_errors() != errors_before)
      report_output_word(inst, layers[k], $sformatf("%s layer %0d", what, k));
  end
  layers_run += layers.size();
endtask

task automatic ring_sequence(int inst, output int jobs, output int layers_run);
  jobs = 0;
  layers_run = 0;
  setup_ring(inst, region_base(inst) + 256 * pick(0, 15), pick(3, 12));
  while (cycle < RING_CYCLE_BUDGET) begin
    ring_job(inst, jobs, layers_run);
    jobs++;
  end
endtask

task automatic test_random_ring();
  int jobs[INSTANCES];
  int layers_run[INSTANCES];

  cycle_limit = RING_CYCLE_BUDGET + 200_000;
  fork
    ring_sequence(0, jobs[0], layers_run[0]);
    ring_sequence(1, jobs[1], layers_run[1]);
  join
  $display(
      "RING TOTAL: instance 1 ran %0d jobs of %0d layers, instance 2 ran %0d jobs of %0d layers",
      jobs[0], layers_run[0], jobs[1], layers_run[1]);
  if (jobs[0] == 0 || jobs[1] == 0) fail("an instance ran no job");
  $display("RING COUNTERS: %0d tiles in mode W, %0d in high-first order, %0d groups dropped",
           ring_tiles_w, ring_tiles_high_first, ring_groups_dropped);
  $display("RING COUNTERS: %0d layers with held weights", ring_held_weight_layers);
  if (ring_tiles_w == 0 || ring_tiles_high_first == 0 || ring_groups_dropped == 0 ||
        ring_held_weight_layers == 0)
    fail("the seed ran no mode W tile, high-first tile, dropped group or layer with held weights");
endtask

// DISPATCH
function automatic bit ring_test(string name);
  return name.len() > 16 && name.substr(0, 15) == "top_random_ring_";
endfunction

task automatic run_ring_test(string name);
  reset_all();
  test_random_ring();
endtask
