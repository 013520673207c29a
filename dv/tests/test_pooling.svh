// OUTPUT WORD REPORT
// Names the first output word that differs in memory, so a failure can be handed back as a short case.
function automatic void report_output_word(int inst, layer_t layer, string what);
  int words = channel_words(layer.out_c, layer.out_prec);
  longint unsigned base = layer.xfer[3].ext_addr;

  if (!layer.xfer[3].enable || !layer.xfer[3].store) return;
  for (int w = 0; w < out_words(layer); w++) begin
    logic [127:0] expected;
    logic [127:0] seen;

    for (int b = 0; b < 16; b++) begin
      expected[8*b+:8] = 8'(jnp_dpi_mem_read_byte(longint'(base + 16 * w + b)));
      seen[8*b+:8] = memory::read_byte(base + 16 * w + b);
    end
    if (seen !== expected) begin
      int pixel = w / words;

      $display(
          "OUTPUT CASE %s: %s, output word %0d (y %0d, x %0d, channels from %0d) expected 0x%032h seen 0x%032h",
          what, layer_text(layer), w, pixel / pooled_w(layer), pixel % pooled_w(layer),
          (w % words) * 128 / prec_bits(layer.out_prec), expected, seen);
      return;
    end
  end
endfunction

task automatic run_checked_layer(int inst, layer_t layer, place_t place, string what);
  outcome_t outcome;
  int errors_before = total_errors();

  place_layer(inst, layer, place);
  run_layer(inst, layer, what, outcome);
  $display("LAYER %s: %s, %0d cycles", what, layer_text(layer), outcome.job_cycles);
  if (total_errors() != errors_before) report_output_word(inst, layer, what);
endtask

// A pooled layer must complete, because only a completed layer has its outputs compared.
task automatic run_pooled_layer(layer_t layer, place_t place, string what);
  outcome_t outcome;

  place_layer(0, layer, place);
  run_layer(0, layer, what, outcome);
  $display("LAYER %s: %s, %0d cycles", what, layer_text(layer), outcome.job_cycles);
  if (outcome.state != STATE_DONE) begin
    fail($sformatf("%s: the pooled layer did not complete (state %0d)", what, outcome.state));
  end
endtask

// LAYER SHAPES
// Output 23x19 with padding, so every pooling window pattern meets tile edges and partial windows are dropped.
function automatic layer_t pooled_conv(int mode, int size, int stride, int out_prec, int variant);
  layer_t layer = layout::conv_layer(23, 19, 9, 37, 3, 1, 1);

  layer.pool_mode = mode;
  layer.pool_size = size;
  layer.pool_stride = stride;
  layer.out_prec = out_prec;
  layer.act_prec = variant % 3;
  layer.wgt_prec = (variant + out_prec) % 3;
  case (variant % 4)
    0: layer.bias_en = 1'b1;
    1: layer.relu_en = 1'b1;
    2: begin
      layer.bias_en  = 1'b1;
      layer.table_en = 1'b1;
    end
    default: begin
      // uneven padding and a 3x2 kernel
      layer.kernel_w  = 2;
      layer.pad_left  = 1;
      layer.pad_right = 0;
      layout::fix_out_shape(layer);
    end
  endcase
  return layer;
endfunction

// EVERY MODE, SIZE AND STRIDE AT ONE OUTPUT PRECISION
task automatic test_pool_precision(int out_prec);
  place_t place = place_default();
  int variant = 0;

  port(0).random_mode();
  for (int mode = POOL_MAX; mode <= POOL_AVERAGE; mode++) begin
    for (int size = 2; size <= 3; size++) begin
      for (int stride = 1; stride <= 2; stride++) begin
        layer_t layer = pooled_conv(mode, size, stride, out_prec, variant);

        run_checked_layer(0, layer, place, $sformatf(
                          "pool %s %0dx%0d stride %0d o%0d",
                          mode == POOL_MAX ? "max" : "average",
                          size,
                          size,
                          stride,
                          prec_bits(
                              out_prec
                          )
                          ));
        variant++;
      end
    end
  end
endtask

// OTHER LAYER TYPES, AND POOLED OUTPUTS READ BY THE NEXT LAYER
task automatic pool_types_sequence(int inst);
  place_t place = place_default();
  layer_t layer;

  layer = layout::conv_layer(17, 21, 48, 48, 3, 2, 1);
  layer.layer_type = TYPE_DEPTHWISE;
  layer.pool_mode = POOL_AVERAGE;
  layer.pool_size = 2;
  layer.pool_stride = 1;
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT8;
  layer.out_prec = PREC_INT8;
  run_checked_layer(inst, layer, place, $sformatf("instance %0d pooled depthwise", inst + 1));

  layer = layout::conv_layer(9, 13, 40, 70, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  layer.pool_mode = POOL_MAX;
  layer.pool_size = 3;
  layer.pool_stride = 2;
  layer.act_prec = PREC_INT4;
  layer.out_prec = PREC_INT4;
  layer.relu_en = inst[0];
  run_checked_layer(inst, layer, place, $sformatf("instance %0d pooled matmul", inst + 1));

  // Mode W tiles leave the accumulator SRAM pixel by pixel, and high-first tiles are combined
  // there, so their output bands must still reach the pooling stage in order.
  layer = layout::conv_layer(12, 11, 16, 70, 3, 1, 1);
  layer.pool_mode = POOL_MAX;
  layer.pool_size = 3;
  layer.pool_stride = 1;
  layer.skip_mode = SKIP_MODE_W;
  layer.slice_order = inst[0] ? ORDER_HIGH_FIRST : ORDER_MERGED;
  run_checked_layer(inst, layer, place, $sformatf("instance %0d pooled mode W", inst + 1));

  // small operands and unit requantization give many average windows that tie, of either sign
  layer = layout::conv_layer(11, 10, 3, 5, 1, 1, 0);
  layer.pool_mode = POOL_AVERAGE;
  layer.pool_size = 2;
  layer.pool_stride = 1;
  layer.act_prec = PREC_INT4;
  layer.wgt_prec = PREC_INT4;
  place.act_style = STYLE_SMALL;
  place.wgt_style = STYLE_SMALL;
  place.quant_mode = QUANT_UNIT;
  run_checked_layer(inst, layer, place, $sformatf("instance %0d average pooling ties", inst + 1));
endtask

task automatic pool_chain_job(int inst);
  place_t place = place_default();
  layer_t first;
  layer_t second;
  int entry = ring_head[inst];
  outcome_t outcome;
  int errors_before = total_errors();

  // a pooled conv whose 11x9 pooled output is the input of a 3x3 conv
  place.auto_spad = 1'b0;
  first = pooled_conv(POOL_MAX, 3, 2, PREC_INT8, 1);
  first.last = 1'b0;
  first.act_base = 19'h00000;
  first.wgt_base = 19'h08000;
  first.quant_base = 19'h10000;
  first.out_base = 19'h11000;
  place_layer(inst, first, place);

  second = layout::conv_layer(pooled_h(first), pooled_w(first), 37, 24, 3, 1, 1);
  second.act_base = first.out_base;
  second.wgt_base = 19'h20000;
  second.quant_base = 19'h28000;
  second.out_base = 19'h29000;
  second.pool_mode = POOL_AVERAGE;
  second.pool_size = 2;
  second.pool_stride = 2;
  place.load_act = 1'b0;
  place_layer(inst, second, place);

  put_layer(inst, entry, first);
  put_layer(inst, (entry + 1) % ring_size[inst], second);
  run_job(inst, (entry + 2) % ring_size[inst], expect_model(), outcome, $sformatf(
          "instance %0d pooled output read by the next layer", inst + 1));
  if (total_errors() != errors_before) begin
    report_output_word(inst, first, "pooled chain first layer");
    report_output_word(inst, second, "pooled chain second layer");
  end
endtask

task automatic test_pool_types();
  port(0).random_mode();
  port(1).random_mode();
  fork
    begin
      pool_types_sequence(0);
      pool_chain_job(0);
    end
    begin
      pool_chain_job(1);
      pool_types_sequence(1);
    end
  join
endtask

// NARROW OUTPUT
// An output of 4 columns, which an unpooled layer cuts into blocks of 4 by 16 pixels. Input rows 12 to
// 15 are zero, so in such a block their PEs drain first and reach the pooling stage ahead of rows 0 to 11.
task automatic test_pool_narrow();
  layer_t layer = layout::conv_layer(16, 4, 64, 16, 1, 1, 0);
  place_t place = place_default();
  byte unsigned zeros[$];
  outcome_t outcome;
  int row_bytes;

  layer.pool_mode = POOL_MAX;
  layer.pool_size = 2;
  layer.pool_stride = 1;
  layer.bias_en = 1'b1;
  layer.skip_mode = SKIP_MODE_A;
  layer.slice_order = ORDER_MERGED;
  place.act_style = STYLE_DENSE;
  place_layer(0, layer, place);
  row_bytes = 16 * int'(layer.in_w) * channel_words(layer.in_c, layer.act_prec);
  repeat (4 * row_bytes) zeros.push_back(0);
  memory::init_bytes(layer.xfer[0].ext_addr + 12 * row_bytes, zeros);
  run_layer(0, layer, "pool narrow output", outcome);
  $display("LAYER pool narrow output: %s, %0d cycles", layer_text(layer), outcome.job_cycles);
  check_value("pool narrow output: state", outcome.state, STATE_DONE);
endtask

// DISPATCH
function automatic bit pooling_test(string name);
  case (name)
    "top_pool_int4", "top_pool_int8", "top_pool_int16", "top_pool_types", "top_pool_narrow":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_pooling_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  case (name)
    "top_pool_int4": test_pool_precision(PREC_INT4);
    "top_pool_int8": test_pool_precision(PREC_INT8);
    "top_pool_int16": test_pool_precision(PREC_INT16);
    "top_pool_narrow": test_pool_narrow();
    default: test_pool_types();
  endcase
endtask
