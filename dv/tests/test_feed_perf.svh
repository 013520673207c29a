// MAC UTILIZATION OF THE LAYERS OUTSIDE THE 3x3 CONVOLUTION
// A miss is reported with its figure and does not fail the test.
function automatic void report_feed_perf(string name, real value, real target);
  $display("PERF %s: %0.3f%% (target at least %0.3f%%)%s", name, value, target,
           value < target ? ", missed" : "");
endfunction

task automatic feed_perf_layer(layer_t layer, longint macs, real target, string name);
  longint unsigned cycles;

  cycle_limit = 3_000_000;
  layer.act_base = 19'h00000;
  layer.wgt_base = 19'h31000;
  layer.quant_base = 19'h32000;
  layer.out_base = 19'h33000;
  port(0).random_mode();
  perf_load(layer, STYLE_DENSE, 1'b1);
  port(0).fixed_mode(20);
  perf_compute(layer, {name, " compute"}, cycles);
  report_feed_perf(name, 100.0 * real'(macs) / (512.0 * real'(cycles)), target);
endtask

// 1x1 convolution and matrix multiply are held to the 85% of the 3x3 convolution, and a
// depthwise 3x3 layer to the quarter rate that queue fill allows.
task automatic test_perf_feed();
  layer_t layer;

  layer = layout::conv_layer(56, 56, 64, 64, 1, 1, 0);
  feed_perf_layer(layer, 64'd56 * 56 * 64 * 64, 85.0, "conv1x1_56x56x64_mac_utilization");

  layer = layout::conv_layer(1, 3136, 64, 64, 1, 1, 0);
  layer.layer_type = TYPE_MATMUL;
  feed_perf_layer(layer, 64'd3136 * 64 * 64, 85.0, "matmul_3136x64x64_mac_utilization");

  layer = layout::conv_layer(56, 56, 64, 64, 3, 1, 1);
  layer.layer_type = TYPE_DEPTHWISE;
  feed_perf_layer(layer, 64'd56 * 56 * 64 * 9, 25.0, "depthwise3x3_56x56x64_mac_utilization");
endtask

function automatic bit feed_perf_test(string name);
  return name == "top_perf_feed";
endfunction

task automatic run_feed_perf_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  test_perf_feed();
endtask
