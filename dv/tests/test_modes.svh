// COUNTERS OF A MODE RUN
typedef struct {
  longint unsigned cycles;
  longint unsigned skip_act;
  longint unsigned skip_wgt;
  int              mode_a;
  int              mode_w;
  int              merged;
  int              high_first;
  int              dropped;
  logic [31:0]     zeros_act;
  logic [31:0]     zeros_wgt;
  logic [31:0]     estimate_a;
  logic [31:0]     estimate_w;
  logic [31:0]     super_tile;
} mode_counts_t;

localparam logic [31:0] SUPER_TILE_VALID = 32'h1_0000;

task automatic read_mode_counts(int inst, output mode_counts_t counts);
  logic [31:0] value;

  read_counter64(inst, REG_JOB_CYCLES_LO, counts.cycles);
  read_counter64(inst, REG_SKIP_ACT_LO, counts.skip_act);
  read_counter64(inst, REG_SKIP_WGT_LO, counts.skip_wgt);
  reg_read(inst, REG_TILES_MODE_A, value);
  counts.mode_a = value;
  reg_read(inst, REG_TILES_MODE_W, value);
  counts.mode_w = value;
  reg_read(inst, REG_TILES_MERGED, value);
  counts.merged = value;
  reg_read(inst, REG_TILES_HIGH_FIRST, value);
  counts.high_first = value;
  reg_read(inst, REG_GROUPS_DROPPED, value);
  counts.dropped = value;
  reg_read(inst, REG_MONITOR_ZEROS_ACT, counts.zeros_act);
  reg_read(inst, REG_MONITOR_ZEROS_WGT, counts.zeros_wgt);
  reg_read(inst, REG_MONITOR_ESTIMATE_A, counts.estimate_a);
  reg_read(inst, REG_MONITOR_ESTIMATE_W, counts.estimate_w);
  reg_read(inst, REG_MONITOR_SUPER_TILE, counts.super_tile);
endtask

// OPERAND DIGITS FROM THE MODEL SCRATCHPAD
function automatic int elements_per_word(int prec);
  return 128 / prec_bits(prec);
endfunction

function automatic int word_zero_slices(int inst, int byte_base, int word, int prec);
  bit [127:0] data;
  int bits = prec_bits(prec);
  int count = 0;

  jnp_dpi_spad_read_word(inst, byte_base / 16 + word, data);
  for (int e = 0; e < 128 / bits; e++)
  count += layout::zero_digits(int'(data >> (e * bits)) & ((1 << bits) - 1), bits);
  return count;
endfunction

function automatic bit is_array_layer(layer_t layer);
  return layer.layer_type != TYPE_ADD;
endfunction

function automatic int channel_ranges(layer_t layer);
  return (int'(layer.out_c) + 63) / 64;
endfunction

function automatic int range_channels(layer_t layer, int range);
  return int'(layer.out_c) - 64 * range < 64 ? int'(layer.out_c) - 64 * range : 64;
endfunction

// Channels of one array tile in mode A.
function automatic int group_channels(layer_t layer);
  int e_a = elements_per_word(layer.act_prec);
  int e_w = elements_per_word(layer.wgt_prec);

  if (layer.layer_type == TYPE_DEPTHWISE) return e_a < e_w ? e_a : e_w;
  return e_w;
endfunction

// Mode A tiles of one pixel block over every channel range.
function automatic int block_tiles_a(layer_t layer);
  int tiles = 0;
  int group = group_channels(layer);

  for (int range = 0; range < channel_ranges(layer); range++)
  tiles += (range_channels(layer, range) + group - 1) / group;
  return tiles;
endfunction

function automatic int block_tiles_w(layer_t layer);
  return channel_ranges(layer) * 64 / elements_per_word(layer.act_prec);
endfunction

// Zero slices of every weight word a PE of a channel below OUT_C gets in one mode W tile, summed over channels.
function automatic longint tile_weight_zeros(int inst, layer_t layer);
  int words = channel_words(layer.in_c, layer.wgt_prec);
  int taps = int'(layer.kernel_h) * int'(layer.kernel_w);
  longint total = 0;

  for (int word = 0; word < int'(layer.out_c) * taps * words; word++)
  total += word_zero_slices(inst, layer.wgt_base, word, layer.wgt_prec);
  return total;
endfunction

// Pixel blocks of a layer, from the index of its last super-tile.
function automatic int pixel_blocks(layer_t layer, mode_counts_t counts);
  return (int'(counts.super_tile[15:0]) + 1) / channel_ranges(layer);
endfunction

function automatic int shape_blocks(layer_t layer, int height, int width);
  return ((int'(layer.out_h) + height - 1) / height) * ((int'(layer.out_w) + width - 1) / width);
endfunction

// The last report of a layer names the last super-tile, so its index gives the number of pixel blocks. The
// counts and estimates themselves are compared with the model in check_job_end.
function automatic void check_monitor(int inst, layer_t layer, mode_counts_t counts, string what);
  int super_tiles = int'(counts.super_tile[15:0]) + 1;
  bit shape_found = 1'b0;

  if (!is_array_layer(layer)) return;
  if (!(counts.super_tile & SUPER_TILE_VALID)) begin
    fail($sformatf("%s: MONITOR_SUPER_TILE 0x%0h without VALID", what, counts.super_tile));
    return;
  end
  for (int width = 1; width <= 64; width *= 2) begin
    int height = 64 / width;

    if (shape_blocks(layer, height, width) * channel_ranges(layer) == super_tiles)
      shape_found = 1'b1;
  end
  if (!shape_found)
    fail($sformatf("%s: MONITOR_SUPER_TILE index %0d fits no tile shape", what, super_tiles - 1));
endfunction

// MODE AND ORDER RULES
function automatic bit streams_one_slice(layer_t layer, bit mode_w);
  return (mode_w ? layer.wgt_prec : layer.act_prec) == PREC_INT4;
endfunction

// Checks the tile, skip and monitor counters against the rules for the descriptor's fields.
function automatic void check_mode_counts(int inst, layer_t layer, mode_counts_t counts,
                                          longint model_skip_act, string what);
  int total = counts.mode_a + counts.mode_w;
  int blocks;
  bit depthwise = layer.layer_type == TYPE_DEPTHWISE;

  $display(
      "MODES %s: skip %0d order %0d, tiles A %0d W %0d merged %0d high-first %0d, skipped %0d/%0d, %0d cycles",
      what, layer.skip_mode, layer.slice_order, counts.mode_a, counts.mode_w, counts.merged,
      counts.high_first, counts.skip_act, counts.skip_wgt, counts.cycles);
  if (counts.merged + counts.high_first != total)
    fail($sformatf(
         "%s: %0d tiles by mode but %0d by order", what, total, counts.merged + counts.high_first));
  if (!is_array_layer(layer)) begin
    check_value({what, ": array tiles of an elementwise add"},
                total + counts.merged + counts.high_first, 0);
    return;
  end

  check_monitor(inst, layer, counts, what);
  blocks = pixel_blocks(layer, counts);

  // skip mode
  if (depthwise || layer.skip_mode == SKIP_MODE_A) begin
    check_value({what, ": TILES_MODE_A"}, counts.mode_a, blocks * block_tiles_a(layer));
    check_value({what, ": TILES_MODE_W"}, counts.mode_w, 0);
  end else if (layer.skip_mode == SKIP_MODE_W) begin
    check_value({what, ": TILES_MODE_A"}, counts.mode_a, 0);
    check_value({what, ": TILES_MODE_W"}, counts.mode_w, blocks * block_tiles_w(layer));
  end else if (blocks * channel_ranges(layer) == 1) begin
    check_value({what, ": TILES_MODE_A of super-tile 0 in auto mode"}, counts.mode_a, block_tiles_a(
                layer));
    check_value({what, ": TILES_MODE_W of super-tile 0 in auto mode"}, counts.mode_w, 0);
  end
  if (counts.mode_w == 0) begin
    if (model_skip_act >= 0) check_value({what, ": SKIP_ACT"}, counts.skip_act, model_skip_act);
    check_value({what, ": SKIP_WGT without mode W tiles"}, counts.skip_wgt, 0);
  end
  if (counts.mode_a == 0)
    check_value({what, ": SKIP_ACT without mode A tiles"}, counts.skip_act, 0);
  if (counts.mode_a == 0 && counts.mode_w != 0)
    check_value({what, ": SKIP_WGT"}, counts.skip_wgt, longint'(counts.mode_w) / channel_ranges(
                layer) * tile_weight_zeros(inst, layer));

  // slice order
  if (depthwise || layer.slice_order == ORDER_MERGED || (layer.slice_order == ORDER_AUTO && !layer.spec_en)) begin
    check_value({what, ": TILES_HIGH_FIRST"}, counts.high_first, 0);
  end else if (layer.slice_order == ORDER_HIGH_FIRST) begin
    int expected_merged = (streams_one_slice(
        layer, 1'b0
    ) ? counts.mode_a : 0) + (streams_one_slice(
        layer, 1'b1
    ) ? counts.mode_w : 0);

    check_value({what, ": TILES_MERGED in forced high-first order"}, counts.merged,
                expected_merged);
  end
endfunction

// RUNNING LAYERS
function automatic layer_t with_modes(layer_t layer, int skip_mode, int slice_order);
  layer.skip_mode   = skip_mode;
  layer.slice_order = slice_order;
  return layer;
endfunction

function automatic expect_t expect_mode_run();
  expect_t expected = expect_model();

  expected.timeout = 1_000_000;
  return expected;
endfunction

// Runs a placed layer as a job of its own and checks outputs and counters.
task automatic run_mode_layer(int inst, layer_t layer, string what, output mode_counts_t counts);
  outcome_t outcome;
  int errors_before = total_errors();

  layer.last = 1'b1;
  put_layer(inst, ring_head[inst], layer);
  run_job(inst, (ring_head[inst] + 1) % ring_size[inst], expect_mode_run(), outcome, what);
  read_mode_counts(inst, counts);
  check_mode_counts(inst, layer, counts, jnp_dpi_skip_act(inst), what);
  if (total_errors() != errors_before) $display("LAYER %s failed: %s", what, layer_text(layer));
endtask

task automatic run_mode_placed(int inst, layer_t layer, place_t place, string what,
                               output mode_counts_t counts);
  place_layer(inst, layer, place);
  run_mode_layer(inst, layer, what, counts);
endtask

// Loads a layer's operands with a carrier job, so that later jobs of the layer only compute.
task automatic load_operands(int inst, ref layer_t layer, input place_t place);
  layer_t   loader = carrier_layer();
  outcome_t outcome;

  place.store_out = 1'b0;
  place_layer(inst, layer, place);
  loader.xfer = layer.xfer;
  run_layer(inst, loader, "operand load", outcome);
  layer.xfer = '0;
endtask

task automatic compute_mode_layer(int inst, layer_t layer, string what,
                                  output mode_counts_t counts);
  layer.xfer = '0;
  run_mode_layer(inst, layer, what, counts);
  compare_spad(inst, layer.out_base, out_words(layer), what);
endtask

// EVERY LAYER TYPE UNDER EVERY SKIP MODE AND SLICE ORDER
function automatic layer_t type_layer(int layer_type);
  layer_t layer;

  case (layer_type)
    TYPE_DEPTHWISE: begin
      layer = layout::conv_layer(5, 5, 48, 48, 3, 1, 1);
      layer.layer_type = TYPE_DEPTHWISE;
    end
    TYPE_MATMUL: begin
      layer = layout::conv_layer(2, 5, 32, 40, 1, 1, 0);
      layer.layer_type = TYPE_MATMUL;
    end
    TYPE_ADD: begin
      layer = layout::conv_layer(3, 3, 48, 48, 1, 1, 0);
      layer.layer_type = TYPE_ADD;
    end
    default: layer = layout::conv_layer(3, 4, 16, 80, 3, 1, 1);
  endcase
  return layer;
endfunction

task automatic test_modes_types(int skip_mode);
  mode_counts_t counts;

  port(0).random_mode();
  for (int layer_type = 0; layer_type < 4; layer_type++) begin
    for (int slice_order = ORDER_MERGED; slice_order <= ORDER_HIGH_FIRST; slice_order++) begin
      layer_t layer = with_modes(type_layer(layer_type), skip_mode, slice_order);

      run_mode_placed(0, layer, place_default(), $sformatf(
                      "type %0d skip %0d order %0d", layer_type, skip_mode, slice_order), counts);
    end
  end
endtask

// EVERY PRECISION PAIRING IN EVERY MODE
task automatic test_modes_precision(int skip_mode);
  place_t place = place_default();
  mode_counts_t counts;

  port(0).random_mode();
  for (int act = 0; act < 3; act++) begin
    for (int wgt = 0; wgt < 3; wgt++) begin
      layer_t layer = layout::conv_layer(2, 3, 32, 24, 3, 1, 1);
      int slice_order = (act + wgt + skip_mode) % 2 ? ORDER_HIGH_FIRST : ORDER_MERGED;

      layer.act_prec = act;
      layer.wgt_prec = wgt;
      layer.out_prec = (act + 2 * wgt) % 3;
      layer = with_modes(layer, skip_mode, slice_order);
      run_mode_placed(
          0, layer, place, $sformatf(
          "skip %0d order %0d a%0d w%0d", skip_mode, slice_order, prec_bits(act), prec_bits(wgt)),
          counts);
    end
  end

  // INT16 extremes, -32768 and 32767 among them
  begin
    layer_t layer = layout::conv_layer(2, 2, 16, 16, 3, 1, 1);
    place_t extreme = place_default();
    int slice_order = skip_mode == SKIP_MODE_A ? ORDER_MERGED : ORDER_HIGH_FIRST;

    layer.act_prec = PREC_INT16;
    layer.wgt_prec = PREC_INT16;
    layer.out_prec = PREC_INT16;
    extreme.act_style = STYLE_EXTREME;
    extreme.wgt_style = STYLE_EXTREME;
    extreme.quant_mode = QUANT_WIDE;
    layer = with_modes(layer, skip_mode, slice_order);
    run_mode_placed(0, layer, extreme, $sformatf(
                    "skip %0d order %0d int16 extremes", skip_mode, slice_order), counts);
  end
endtask

// A STREAMED OPERAND OF ZERO SLICES ONLY
// In auto mode the layer gets a second channel range, so that super-tile 1 runs the mode chosen from the
// zero counts of super-tile 0. Both of its layers fill the whole pixel block, because the zero words of
// pixels outside the input would keep the mode A estimate within MONITOR_THRESHOLD of zero, and on a
// block of a few pixels the weight fetch of mode W outweighs what it skips.
function automatic layer_t zero_layer(int layer_type, int skip_mode);
  bit automatic_mode = skip_mode == SKIP_MODE_AUTO;
  layer_t layer = automatic_mode ? layout::conv_layer(
      8, 8, 16, 96, 3, 1, 1
  ) : layout::conv_layer(
      3, 4, 16, 24, 3, 1, 1
  );

  if (layer_type == TYPE_MATMUL) begin
    layer = automatic_mode ? layout::conv_layer(8, 8, 32, 96, 1, 1, 0) :
        layout::conv_layer(2, 4, 32, 24, 1, 1, 0);
    layer.layer_type = TYPE_MATMUL;
  end
  return layer;
endfunction

task automatic test_modes_zero();
  mode_counts_t counts;

  port(0).random_mode();
  for (int skip_mode = 0; skip_mode < 3; skip_mode++) begin
    for (int zero_weights = 0; zero_weights < 2; zero_weights++) begin
      for (int layer_type = TYPE_CONV; layer_type <= TYPE_MATMUL; layer_type += 2) begin
        layer_t layer = with_modes(zero_layer(layer_type, skip_mode), skip_mode, ORDER_MERGED);
        place_t place = place_default();
        string what = $sformatf(
            "type %0d skip %0d, %s zero",
            layer_type,
            skip_mode,
            zero_weights ? "weights" : "activations"
        );

        if (zero_weights) place.wgt_style = STYLE_ZERO;
        else place.act_style = STYLE_ZERO;
        layer.bias_en = 1'b1;
        run_mode_placed(0, layer, place, what, counts);
        if (skip_mode == SKIP_MODE_AUTO && zero_weights && counts.mode_w == 0)
          fail($sformatf("%s: auto mode kept mode A on all-zero weights", what));
      end
    end
  end
endtask

// AUTOMATIC MODE CHANGES INSIDE ONE LAYER
// Channels 0 to 63 get dense weights and channels 64 to 127 small ones, so mode A suits the first channel
// range and mode W the second, whatever order the super-tiles are issued in.
task automatic test_modes_switch();
  layer_t layer = layout::conv_layer(16, 8, 32, 128, 3, 1, 1);
  place_t place = place_default();
  mode_counts_t counts;
  byte unsigned data[$];
  int vectors = 64 * int'(layer.kernel_h) * int'(layer.kernel_w);

  port(0).random_mode();
  layer = with_modes(layer, SKIP_MODE_AUTO, ORDER_MERGED);
  place_layer(0, layer, place);
  stimulus::pack_tensor(data, vectors, layer.in_c, layer.wgt_prec, STYLE_DENSE, 1'b0);
  stimulus::pack_tensor(data, vectors, layer.in_c, layer.wgt_prec, STYLE_SMALL, 1'b0);
  memory::init_bytes(layer.xfer[1].ext_addr, data);
  run_mode_layer(0, layer, "weights sparse in the second channel range", counts);
  if (counts.mode_w <= 0 || counts.mode_a <= 0)
    fail($sformatf(
         "auto mode did not change inside the layer: %0d tiles in mode A, %0d in mode W",
         counts.mode_a,
         counts.mode_w
         ));
endtask

// SPARSE OPERANDS AGAINST THE DENSE CYCLE COUNT
task automatic compare_sparse(layer_t layer, style_e dense_act, style_e dense_wgt,
                              style_e sparse_act, style_e sparse_wgt, string what,
                              output mode_counts_t dense, output mode_counts_t sparse);
  place_t place = place_default();

  port(0).random_mode();
  place.act_style = dense_act;
  place.wgt_style = dense_wgt;
  load_operands(0, layer, place);
  port(0).fixed_mode(20);
  compute_mode_layer(0, layer, {what, ", dense operands"}, dense);

  port(0).random_mode();
  place.act_style = sparse_act;
  place.wgt_style = sparse_wgt;
  load_operands(0, layer, place);
  port(0).fixed_mode(20);
  compute_mode_layer(0, layer, {what, ", sparse operands"}, sparse);
  $display("PERF %s: %0d cycles against %0d dense, %0.1f%%", what, sparse.cycles, dense.cycles,
           100.0 * real'(sparse.cycles) / real'(dense.cycles));
  if (sparse.cycles >= dense.cycles)
    fail($sformatf("%s: %0d cycles, not below the dense %0d", what, sparse.cycles, dense.cycles));
endtask

// Half the weight slices zero and dense activations: auto mode keeps super-tile 0 in mode A and moves to mode W.
task automatic test_modes_wgt_sparse();
  layer_t layer = layout::conv_layer(16, 8, 32, 64, 3, 1, 1);
  mode_counts_t dense;
  mode_counts_t sparse;
  int blocks;

  cycle_limit = 2_000_000;
  layer = with_modes(layer, SKIP_MODE_AUTO, ORDER_MERGED);
  compare_sparse(layer, STYLE_DENSE, STYLE_DENSE, STYLE_DENSE, STYLE_HALF_ZERO,
                 "auto mode, half-zero weights", dense, sparse);
  blocks = int'(sparse.super_tile[15:0]) + 1;
  check_value("auto mode, half-zero weights: TILES_MODE_A", sparse.mode_a, block_tiles_a(layer));
  check_value("auto mode, half-zero weights: TILES_MODE_W", sparse.mode_w,
              (blocks - 1) * block_tiles_w(layer));
endtask

task automatic test_modes_matmul_w();
  layer_t layer = layout::conv_layer(4, 16, 16, 64, 1, 1, 0);
  mode_counts_t counts;

  port(0).random_mode();
  layer.layer_type = TYPE_MATMUL;
  for (int slice_order = ORDER_MERGED; slice_order <= ORDER_HIGH_FIRST; slice_order++) begin
    layer = with_modes(layer, SKIP_MODE_W, slice_order);
    run_mode_placed(0, layer, place_default(), $sformatf(
                    "matmul K 16 N 64 mode W order %0d", slice_order), counts);
  end
  layer.in_h = 5;
  layer.out_h = 5;
  layer = with_modes(layer, SKIP_MODE_W, ORDER_MERGED);
  run_mode_placed(0, layer, place_default(), "matmul M 80 K 16 N 64 mode W", counts);
endtask

task automatic test_modes_int4_sparse();
  layer_t layer = layout::conv_layer(16, 8, 64, 64, 3, 1, 1);
  mode_counts_t dense;
  mode_counts_t sparse;

  cycle_limit = 2_000_000;
  layer.act_prec = PREC_INT4;
  layer.wgt_prec = PREC_INT4;
  layer.out_prec = PREC_INT4;
  layer = with_modes(layer, SKIP_MODE_A, ORDER_MERGED);
  compare_sparse(layer, STYLE_DENSE, STYLE_RANDOM, STYLE_HALF_ZERO, STYLE_RANDOM,
                 "int4 x int4, half-zero activations", dense, sparse);
endtask

// INT16 X INT8 IN HIGH-FIRST ORDER
task automatic test_modes_high_first();
  layer_t layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);

  cycle_limit = 2_000_000;
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT8;
  layer.out_prec = PREC_INT16;
  port(0).random_mode();
  load_operands(0, layer, place_default());
  port(0).fixed_mode(20);
  compare_high_first(layer, SKIP_MODE_A, "int16 x int8");
endtask

// INT4 X INT4 WITH THREE INPUT-CHANNEL BLOCKS
// A 3x3 stride 2 layer of 96 input channels: the patch of its three blocks is not held, and each
// block gives every PE nine activation words, more than its queue holds before the weights come.
task automatic test_modes_int4_blocks();
  layer_t layer = layout::conv_layer(16, 16, 96, 32, 3, 2, 1);

  layer.act_prec = PREC_INT4;
  layer.wgt_prec = PREC_INT4;
  run_placed_layer(0, with_modes(layer, SKIP_MODE_A, ORDER_MERGED), place_default(),
                   "int4 x int4, three blocks");
endtask

// HIGH-FIRST ORDER IN MODE W WITH SPECULATION
// The layer of test_modes_high_first with ReLU, SPEC_EN 1 and half the weight slices zero, in mode W.
task automatic test_modes_high_first_spec_w();
  layer_t layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);
  place_t place = place_default();

  cycle_limit = 2_000_000;
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT8;
  layer.out_prec = PREC_INT16;
  layer.relu_en = 1'b1;
  layer.spec_en = 1'b1;
  place.wgt_style = STYLE_HALF_ZERO;
  port(0).random_mode();
  load_operands(0, layer, place);
  port(0).fixed_mode(20);
  compare_high_first(layer, SKIP_MODE_W, "mode W speculation");
endtask

// ERRORS INSIDE A HIGH-FIRST TILE
task automatic wait_high_first_tile(int inst, int limit, string what);
  logic [31:0] tiles = 0;
  longint start = cycle;

  while (tiles == 0 && cycle - start < limit && irq_rise_cycle[inst] <= doorbell_cycle[inst])
    reg_read(inst, REG_TILES_HIGH_FIRST, tiles);
  if (tiles == 0) fail($sformatf("%s: no high-first tile had started", what));
endtask

task automatic test_modes_high_first_errors();
  layer_t   layer;
  expect_t  expected;
  outcome_t outcome;

  // abort
  layer = layout::conv_layer(12, 12, 32, 64, 3, 1, 1);
  layer.act_prec = PREC_INT16;
  port(0).random_mode();
  load_operands(0, layer, place_default());
  layer = with_modes(layer, SKIP_MODE_A, ORDER_HIGH_FIRST);
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  expected = expect_error(ERR_ABORTED, entry_addr(0, ring_head[0]));
  expected.later = 0;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  wait_high_first_tile(0, 3_000, "abort");
  repeat ($urandom_range(200, 50)) @(posedge clk);
  reg_write(0, REG_ABORT, 1);
  expected.detect_cycle = last_write_cycle(0) + 1;
  wait_job(0, expected, outcome, "abort inside a high-first tile");
  clean_job(0, "clean job after an abort in high-first order");

  // accumulator double-bit error
  // The layer runs in mode W, because its high-first tiles always pass through the accumulator SRAM.
  // A mode A high-first tile hands its sums straight to the post-processor unless it queues behind
  // another tile, so the flips could miss every word it reads.
  layer = layout::conv_layer(32, 32, 16, 32, 1, 1, 0);
  layer.out_prec = PREC_INT16;
  load_operands(0, layer, place_default());
  layer = with_modes(layer, SKIP_MODE_W, ORDER_HIGH_FIRST);
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  expected = expect_error(ERR_ACC_DED, 0, 1'b0);
  expected.detect_cycle = DETECT_FAULT;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  wait_high_first_tile(0, 600, "accumulator double-bit error");
  fork
    acc_flip_from(0, cycle);
    wait_job(0, expected, outcome, "accumulator double-bit error inside a high-first tile");
  join
  if (outcome.err_addr >= ACC_WORDS)
    fail($sformatf("ACC_DED address %0d outside the accumulators", outcome.err_addr));
  reg_expect(0, REG_FAULT_STATUS, FAULT_ACC_DED, FAULT_ACC_DED);
  clear_faults(0);
  clean_job(0, "clean job after a double-bit error in high-first order");
endtask

// MONITOR REGISTERS OF ONE-SUPER-TILE LAYERS
task automatic test_modes_monitor();
  mode_counts_t counts;
  place_t place = place_default();
  layer_t layer;

  port(0).random_mode();
  for (int act = 0; act < 3; act++) begin
    for (int wgt = 0; wgt < 3; wgt++) begin
      layer = layout::conv_layer(3, 3, 40, 24, 3, 1, 0);
      layer.act_prec = act;
      layer.wgt_prec = wgt;
      place.act_style = (act + wgt) % 2 ? STYLE_HALF_ZERO : STYLE_RANDOM;
      place.wgt_style = STYLE_SMALL;
      run_mode_placed(0, with_modes(layer, SKIP_MODE_A, ORDER_MERGED), place, $sformatf(
                      "monitor conv a%0d w%0d", prec_bits(act), prec_bits(wgt)), counts);
      layer = layout::conv_layer(1, 1, 40, 24, 1, 1, 0);
      layer.layer_type = TYPE_MATMUL;
      layer.act_prec = act;
      layer.wgt_prec = wgt;
      run_mode_placed(0, with_modes(layer, SKIP_MODE_A, ORDER_MERGED), place, $sformatf(
                      "monitor matmul a%0d w%0d", prec_bits(act), prec_bits(wgt)), counts);
      layer = layout::conv_layer(2, 2, 24, 24, 3, 2, 1);
      layer.layer_type = TYPE_DEPTHWISE;
      layer.act_prec = act;
      layer.wgt_prec = wgt;
      run_mode_placed(0, with_modes(layer, SKIP_MODE_AUTO, ORDER_AUTO), place, $sformatf(
                      "monitor depthwise a%0d w%0d", prec_bits(act), prec_bits(wgt)), counts);
    end
  end
  layer = layout::conv_layer(8, 8, 64, 64, 3, 1, 1);
  run_mode_placed(0, with_modes(layer, SKIP_MODE_A, ORDER_MERGED), place_default(),
                  "monitor conv 8x8 output", counts);
endtask

// MODE W LAYERS WITH A PARTIAL CHANNEL GROUP
// The test line starts the block from random flop and memory values, so the accumulator SRAM holds random
// words and check bits from the first layer on. Words that a tile never wrote must neither fail the job nor
// count as corrected, so every job must end DONE with no fault and no correction.
task automatic check_no_acc_errors(int inst, string what);
  logic [31:0] faults;
  logic [31:0] corrected;

  reg_read(inst, REG_FAULT_STATUS, faults);
  reg_read(inst, REG_ACC_CE_COUNT, corrected);
  check_value({what, ": FAULT_STATUS"}, faults, 0);
  check_value({what, ": fault output"}, fault[inst], 0);
  check_value({what, ": ACC_CE_COUNT"}, corrected, 0);

  // each layer is judged on its own
  if (faults != 0) reg_write(inst, REG_FAULT_STATUS, faults);
  reg_write(inst, REG_IRQ_STATUS, IRQ_FAULT);
endtask

task automatic test_modes_w_partial_group();
  layer_t layer;
  mode_counts_t counts;
  int out_channels[3] = '{39, 50, 63};

  port(0).random_mode();

  layer = layout::conv_layer(8, 8, 10, 12, 3, 1, 1);
  run_mode_placed(0, with_modes(layer, SKIP_MODE_W, ORDER_MERGED), place_default(),
                  "conv 8x8x10 to 12 mode W", counts);
  check_no_acc_errors(0, "conv 8x8x10 to 12 mode W");

  layer = layout::conv_layer(2, 6, 16, 2, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  run_mode_placed(0, with_modes(layer, SKIP_MODE_W, ORDER_MERGED), place_default(),
                  "matmul M 12 K 16 N 2 mode W", counts);
  check_no_acc_errors(0, "matmul M 12 K 16 N 2 mode W");

  foreach (out_channels[i]) begin
    string what = $sformatf("conv 8x8x16 to %0d mode W", out_channels[i]);

    layer = layout::conv_layer(8, 8, 16, out_channels[i], 3, 1, 1);
    run_mode_placed(0, with_modes(layer, SKIP_MODE_W, ORDER_MERGED), place_default(), what, counts);
    check_no_acc_errors(0, what);
  end
endtask

// HIGH-FIRST BOUND
// The specification allows a high-first run of an INT16 x INT8 layer four times the merged cycles, one
// cycle for every broadcast word it streams, two for every scratchpad access of the post-processor, the
// DMA and the scrubber, DECISION_WAIT_MAX for every tile that waits for its decision, and the cycles in
// which the post-processor holds off earlier outputs during a wait. The runs here are compute-only with the
// scrubber at its reset interval. The accesses leave out the post-processor's parameter reads, the holds
// are taken as none, and every high-first tile of a layer with SPEC_EN 1 is counted as waiting.
localparam int DECISION_WAIT_MAX = 136;
localparam int SCRUB_INTERVAL_RESET = 256;

function automatic longint broadcast_words(layer_t layer, int skip_mode, mode_counts_t counts);
  int e_a = elements_per_word(layer.act_prec);
  int e_w = elements_per_word(layer.wgt_prec);
  int taps = int'(layer.kernel_h) * int'(layer.kernel_w);
  int super_tiles = int'(counts.super_tile[15:0]) + 1;
  longint words;

  if (skip_mode == SKIP_MODE_W) begin
    words = longint'(super_tiles) * 64 * channel_words(layer.in_c, layer.wgt_prec) * taps;
    if (e_w > e_a) words *= e_w / e_a;
    return words * (prec_bits(layer.wgt_prec) / 4);
  end
  words = longint'(pixel_blocks(layer, counts)) * block_tiles_a(layer) * group_channels(layer) *
      channel_words(layer.in_c, layer.act_prec) * taps;
  if (e_a > e_w) words *= e_a / e_w;
  return words * (prec_bits(layer.act_prec) / 4);
endfunction

function automatic longint high_first_allowed(layer_t layer, int skip_mode, mode_counts_t merged,
                                              mode_counts_t high_first);
  longint broadcast = broadcast_words(layer, skip_mode, high_first);
  longint accesses = out_words(layer) + high_first.cycles / SCRUB_INTERVAL_RESET + 1;
  longint waits = layer.spec_en ? high_first.high_first : 0;

  return 4 * merged.cycles + broadcast + 2 * accesses + DECISION_WAIT_MAX * waits;
endfunction

// Computes a resident layer in merged and then in high-first order.
task automatic compare_high_first(layer_t layer, int skip_mode, string what);
  mode_counts_t merged;
  mode_counts_t high_first;
  longint allowed;

  compute_mode_layer(0, with_modes(layer, skip_mode, ORDER_MERGED), {what, " merged"}, merged);
  compute_mode_layer(0, with_modes(layer, skip_mode, ORDER_HIGH_FIRST), {what, " high-first"},
                     high_first);
  check_value({what, " high-first: TILES_HIGH_FIRST"}, high_first.high_first,
              high_first.mode_a + high_first.mode_w);
  allowed = high_first_allowed(layer, skip_mode, merged, high_first);
  $display("PERF %s: %0d cycles high-first against %0d merged, %0.4f times, allowed %0d", what,
           high_first.cycles, merged.cycles, real'(high_first.cycles) / real'(merged.cycles),
           allowed);
  if (high_first.cycles > allowed)
    fail($sformatf(
         "%s: high-first order %0d cycles against %0d merged, above the %0d allowed",
         what,
         high_first.cycles,
         merged.cycles,
         allowed
         ));
endtask

function automatic layer_t bound_layer(int layer_type, int size, int in_c);
  layer_t layer = layout::conv_layer(size, size, in_c, 64, 1, 1, 0);

  layer.layer_type = layer_type;
  layer.act_prec   = PREC_INT16;
  layer.wgt_prec   = PREC_INT8;
  layer.out_prec   = PREC_INT8;
  return layer;
endfunction

function automatic string bound_text(int layer_type, int size, int in_c, int skip_mode);
  string shape = "";

  if (size != 8) shape = $sformatf(" %0dx%0d", size, size);
  return $sformatf(
      "%s%s K %0d int16 x int8 mode %s",
      layer_type == TYPE_MATMUL ? "matmul" : "conv 1x1",
      shape,
      in_c,
      skip_mode == SKIP_MODE_W ? "W" : "A"
  );
endfunction

task automatic high_first_bound_run(int layer_type, int in_c, int skip_mode,
                                    place_t place = place_default());
  layer_t layer = bound_layer(layer_type, 8, in_c);

  port(0).random_mode();
  load_operands(0, layer, place);
  port(0).fixed_mode(20);
  compare_high_first(layer, skip_mode, bound_text(layer_type, 8, in_c, skip_mode));
endtask

task automatic test_modes_high_first_bound();
  cycle_limit = 2_000_000;
  high_first_bound_run(TYPE_MATMUL, 64, SKIP_MODE_A);
  high_first_bound_run(TYPE_CONV, 64, SKIP_MODE_A);
  high_first_bound_run(TYPE_MATMUL, 16, SKIP_MODE_A);
  high_first_bound_run(TYPE_MATMUL, 256, SKIP_MODE_A);
  high_first_bound_run(TYPE_MATMUL, 64, SKIP_MODE_W);
  high_first_bound_run(TYPE_CONV, 64, SKIP_MODE_W);
endtask

// PORT-BOUND 1X1 LAYER
// With 2,048 input channels the patch is not held, so the word port bounds both orders and high-first
// order fetches the patch once a pass.
task automatic test_modes_high_first_port();
  place_t place = place_default();

  cycle_limit = 2_000_000;
  place.act_style = STYLE_MOSTLY_ZERO;
  place.quant_mode = QUANT_UNIT;
  high_first_bound_run(TYPE_MATMUL, 2048, SKIP_MODE_A, place);
endtask

// DRAIN-BOUND 1X1 LAYERS
// Many pixels over few input channels, so the output drain rather than the operand fetch bounds the
// layer. The first job is the layer itself in mode A and merged order, the shortest run, and loads its
// operands. The two timed jobs then compute from the scratchpad.
task automatic high_first_drain_run(int layer_type, int size, int in_c, int skip_mode);
  layer_t layer = bound_layer(layer_type, size, in_c);
  string what = bound_text(layer_type, size, in_c, skip_mode);
  place_t place = place_default();
  mode_counts_t counts;

  port(0).fixed_mode(20);
  place.store_out = 1'b0;
  place_layer(0, layer, place);
  run_mode_layer(0, with_modes(layer, SKIP_MODE_A, ORDER_MERGED), {what, " with loads"}, counts);
  compare_spad(0, layer.out_base, out_words(layer), {what, " with loads"});
  layer.xfer = '0;
  compare_high_first(layer, skip_mode, what);
endtask

task automatic test_modes_high_first_drain();
  cycle_limit = 2_000_000;
  high_first_drain_run(TYPE_MATMUL, 32, 2, SKIP_MODE_A);
  high_first_drain_run(TYPE_MATMUL, 32, 8, SKIP_MODE_A);
  high_first_drain_run(TYPE_CONV, 32, 2, SKIP_MODE_A);
  high_first_drain_run(TYPE_MATMUL, 48, 2, SKIP_MODE_A);
  high_first_drain_run(TYPE_MATMUL, 32, 2, SKIP_MODE_W);
  high_first_drain_run(TYPE_CONV, 32, 2, SKIP_MODE_W);
endtask
