// DENSE INT8 CONVOLUTIONS
task automatic test_conv_int8();
  layer_t layer;
  place_t place = place_default();

  place.act_style = STYLE_DENSE;
  place.wgt_style = STYLE_DENSE;
  port(0).random_mode();

  layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  run_placed_layer(0, layer, place, "conv 8x8x16 k3 p1");
  layer = layout::conv_layer(7, 9, 32, 24, 3, 2, 1);
  run_placed_layer(0, layer, place, "conv 7x9x32 k3 s2 p1");
  layer = layout::conv_layer(6, 6, 20, 8, 1, 1, 0);
  run_placed_layer(0, layer, place, "conv 6x6x20 k1");
  layer = layout::conv_layer(10, 5, 16, 40, 5, 1, 2);
  run_placed_layer(0, layer, place, "conv 10x5x16 k5 p2");
  layer = layout::conv_layer(9, 9, 8, 16, 3, 1, 0);
  run_placed_layer(0, layer, place, "conv 9x9x8 k3 p0");

  layer = layout::conv_layer(5, 7, 48, 16, 2, 1, 0);
  layer.pad_top = 1;
  layer.pad_right = 1;
  layout::fix_out_shape(layer);
  run_placed_layer(0, layer, place, "conv 5x7x48 k2 asymmetric padding");

  layer = layout::conv_layer(12, 12, 16, 16, 7, 2, 3);
  run_placed_layer(0, layer, place, "conv 12x12x16 k7 s2 p3");

  layer = layout::conv_layer(6, 8, 64, 32, 3, 1, 1);
  layer.kernel_w = 1;
  layer.pad_left = 0;
  layer.pad_right = 0;
  layout::fix_out_shape(layer);
  place.act_style = STYLE_RANDOM;
  place.wgt_style = STYLE_RANDOM;
  run_placed_layer(0, layer, place, "conv 6x8x64 k3x1 random operands");
endtask

// OTHER LAYER TYPES
task automatic test_layer_depthwise();
  layer_t layer;
  place_t place = place_default();

  layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  layer.layer_type = TYPE_DEPTHWISE;
  run_placed_layer(0, layer, place, "depthwise 8x8x16 k3 p1");
  layer = layout::conv_layer(9, 7, 40, 40, 3, 2, 1);
  layer.layer_type = TYPE_DEPTHWISE;
  run_placed_layer(0, layer, place, "depthwise 9x7x40 k3 s2 p1");
  layer = layout::conv_layer(6, 6, 24, 24, 5, 1, 2);
  layer.layer_type = TYPE_DEPTHWISE;
  layer.bias_en = 1'b1;
  layer.relu_en = 1'b1;
  run_placed_layer(0, layer, place, "depthwise 6x6x24 k5 p2 bias relu");
endtask

task automatic test_layer_matmul();
  layer_t layer;
  place_t place = place_default();

  layer = layout::conv_layer(1, 16, 64, 32, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  run_placed_layer(0, layer, place, "matmul 16x64x32");
  layer = layout::conv_layer(3, 7, 40, 17, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  run_placed_layer(0, layer, place, "matmul 21x40x17");
  layer = layout::conv_layer(2, 4, 16, 48, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT16;
  layer.out_prec = PREC_INT16;
  run_placed_layer(0, layer, place, "matmul 8x16x48 int16");
endtask

task automatic test_layer_add();
  layer_t layer;
  place_t place = place_default();

  layer = layout::conv_layer(6, 6, 16, 16, 1, 1, 0);
  layer.layer_type = TYPE_ADD;
  run_placed_layer(0, layer, place, "add 6x6x16");
  layer = layout::conv_layer(5, 3, 35, 35, 1, 1, 0);
  layer.layer_type = TYPE_ADD;
  layer.bias_en = 1'b1;
  layer.act_prec = PREC_INT16;
  layer.wgt_prec = PREC_INT8;
  layer.out_prec = PREC_INT16;
  run_placed_layer(0, layer, place, "add 5x3x35 a16 w8 bias");
  layer = layout::conv_layer(4, 4, 64, 64, 1, 1, 0);
  layer.layer_type = TYPE_ADD;
  layer.act_prec = PREC_INT4;
  layer.wgt_prec = PREC_INT4;
  layer.out_prec = PREC_INT4;
  layer.relu_en = 1'b1;
  place.quant_mode = QUANT_UNIT;
  run_placed_layer(0, layer, place, "add 4x4x64 int4 relu");
endtask

// PRECISION PAIRINGS
task automatic test_layer_precision();
  place_t place = place_default();

  for (int act = 0; act < 3; act++) begin
    for (int wgt = 0; wgt < 3; wgt++) begin
      layer_t layer = layout::conv_layer(5, 6, 24, 20, 3, 1, 1);

      layer.act_prec = act;
      layer.wgt_prec = wgt;
      layer.out_prec = (act + 2 * wgt) % 3;
      run_placed_layer(
          0, layer, place, $sformatf(
          "precision a%0d w%0d o%0d", prec_bits(act), prec_bits(wgt), prec_bits(layer.out_prec)));
    end
  end
  begin
    layer_t layer = layout::conv_layer(4, 4, 64, 8, 3, 1, 1);

    layer.act_prec   = PREC_INT16;
    layer.wgt_prec   = PREC_INT16;
    layer.out_prec   = PREC_INT16;
    place.act_style  = STYLE_EXTREME;
    place.wgt_style  = STYLE_EXTREME;
    place.quant_mode = QUANT_WIDE;
    run_placed_layer(0, layer, place, "precision int16 extremes");
  end
endtask

// POST-PROCESSING
task automatic test_layer_post();
  place_t place = place_default();

  for (int option = 0; option < 6; option++) begin
    layer_t layer = layout::conv_layer(6, 6, 16, 24, 3, 1, 1);
    string  name;

    case (option)
      0: begin
        layer.bias_en = 1'b1;
        name = "post bias";
      end
      1: begin
        layer.relu_en = 1'b1;
        name = "post relu";
      end
      2: begin
        layer.table_en = 1'b1;
        name = "post table";
      end
      3: begin
        layer.bias_en = 1'b1;
        layer.relu_en = 1'b1;
        layer.table_en = 1'b1;
        layer.out_prec = PREC_INT16;
        name = "post bias relu table int16";
      end
      4: begin
        layer.out_prec = PREC_INT4;
        layer.bias_en = 1'b1;
        name = "post bias int4 output";
      end
      default: begin
        layer.bias_en = 1'b1;
        place.quant_mode = QUANT_WIDE;
        name = "post saturation wide requantization";
      end
    endcase
    run_placed_layer(0, layer, place, name);
  end
endtask

task automatic test_layer_pool();
  place_t place = place_default();

  for (int option = 0; option < 4; option++) begin
    layer_t layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);

    layer.pool_mode   = option < 2 ? POOL_MAX : POOL_AVERAGE;
    layer.pool_size   = option % 2 ? 3 : 2;
    layer.pool_stride = option % 2 ? 1 : 2;
    if (option == 3) layer.relu_en = 1'b1;
    run_pooled_layer(
        layer, place, $sformatf(
        "pool mode %0d size %0d stride %0d", layer.pool_mode, layer.pool_size, layer.pool_stride));
  end
  begin
    layer_t layer = layout::conv_layer(7, 9, 20, 12, 3, 1, 1);

    layer.pool_mode = POOL_AVERAGE;
    layer.pool_size = 3;
    layer.pool_stride = 2;
    layer.out_prec = PREC_INT16;
    run_pooled_layer(layer, place, "pool average 3 stride 2 odd shape int16");
  end
endtask

// TRANSFER PATTERNS
// A 1x1 layer on scratchpad words that the test never loads gives a valid compute phase.
function automatic layer_t carrier_layer();
  layer_t layer = layout::conv_layer(1, 1, 16, 16, 1, 1, 0);

  layer.act_base   = 19'h7F000;
  layer.wgt_base   = 19'h7F010;
  layer.quant_base = 19'h7F110;
  layer.out_base   = 19'h7F210;
  return layer;
endfunction

function automatic xfer_t strided_xfer(bit store, longint unsigned ext_addr, int spad_addr,
                                       int size0, int count1, int count2, int count3,
                                       int ext_stride1, int ext_stride2, int ext_stride3,
                                       int spad_stride1, int spad_stride2, int spad_stride3);
  xfer_t x = '0;

  x.enable = 1'b1;
  x.store = store;
  x.ext_addr = ext_addr[39:0];
  x.spad_addr = spad_addr;
  x.size0 = size0;
  x.count1 = count1;
  x.count2 = count2;
  x.count3 = count3;
  x.ext_stride1 = ext_stride1;
  x.ext_stride2 = ext_stride2;
  x.ext_stride3 = ext_stride3;
  x.spad_stride1 = spad_stride1;
  x.spad_stride2 = spad_stride2;
  x.spad_stride3 = spad_stride3;
  return x;
endfunction

task automatic test_xfer_patterns();
  layer_t layer;
  outcome_t outcome;
  longint unsigned source;
  longint unsigned target;

  // three-dimensional load at odd addresses, an overlapping later slot, overlapping rows, and a store back
  layer  = carrier_layer();
  source = ext_alloc(0, 20000);
  put_random(source, 20000);
  layer.xfer[0] =
      strided_xfer(1'b0, source + 3, 19'h01003, 45, 5, 3, 2, 70, 400, 1500, 48, 256, 1024);
  layer.xfer[1] = strided_xfer(1'b0, source + 9001, 19'h01100, 100, 2, 1, 1, 333, 0, 0, 64, 0, 0);
  layer.xfer[2] = strided_xfer(1'b0, source + 12000, 19'h03000, 40, 6, 1, 1, 50, 0, 0, 24, 0, 0);
  target = ext_alloc(0, 16384);
  put_random(target, 16384);
  layer.xfer[3] =
      strided_xfer(1'b1, target + 5, 19'h01000, 77, 4, 4, 2, 90, 1000, 5000, 77, 308, 1232);
  run_layer(0, layer, "xfer strided load and store", outcome);

  // stores only, from odd scratchpad addresses, rows of one byte and of 1000 bytes
  layer  = carrier_layer();
  target = ext_alloc(0, 40000);
  put_random(target, 40000);
  layer.xfer[0] = strided_xfer(1'b1, target + 31, 19'h03007, 1, 9, 2, 1, 33, 500, 0, 17, 170, 0);
  layer.xfer[1] =
      strided_xfer(1'b1, target + 4000, 19'h01001, 1000, 3, 1, 1, 4100, 0, 0, 1500, 0, 0);
  layer.xfer[2] =
      strided_xfer(1'b1, target + 20000, 19'h00000, 4096, 2, 1, 1, 8192, 0, 0, 4096, 0, 0);
  run_layer(0, layer, "xfer stores", outcome);

  // load across the top of the address space, which wraps to 0
  layer = carrier_layer();
  put_random(40'hFF_FFFF_FF00, 256);
  put_random(40'h00_0000_0000, 256);
  layer.xfer[0] = strided_xfer(1'b0, 40'hFF_FFFF_FFC0, 19'h05000, 160, 1, 1, 1, 0, 0, 0, 0, 0, 0);
  target = ext_alloc(0, 256);
  put_random(target, 256);
  layer.xfer[1] = strided_xfer(1'b1, target, 19'h05000, 160, 1, 1, 1, 0, 0, 0, 0, 0, 0);
  run_layer(0, layer, "xfer wrap at 2^40", outcome);

  // loads and a store in every slot of one layer
  layer  = carrier_layer();
  source = ext_alloc(0, 4096);
  put_random(source, 4096);
  for (int slot = 0; slot < 3; slot++)
    layer.xfer[slot] = strided_xfer(1'b0, source + 1000 * slot, 19'h06000 + 19'(64 * slot), 300, 1,
                                    1, 1, 0, 0, 0, 0, 0, 0);
  target = ext_alloc(0, 1024);
  put_random(target, 1024);
  layer.xfer[3] = strided_xfer(1'b1, target + 17, 19'h06000, 428, 1, 1, 1, 0, 0, 0, 0, 0, 0);
  run_layer(0, layer, "xfer later slot wins", outcome);
endtask
