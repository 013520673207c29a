localparam longint PERF_MACS = 115_605_504;

function automatic void report_perf(string name, real value, real target, bit at_least,
                                    string unit = "");
  $display("PERF %s: %0.3f%s (target %s %0.3f%s)", name, value, unit,
           at_least ? "at least" : "at most", target, unit);
  if (at_least ? value < target : value > target)
    fail($sformatf("%s %0.3f misses its target %0.3f", name, value, target));
endfunction

// Loads the big layer's operands with a job whose own layer is the small carrier.
task automatic perf_load(layer_t layer, style_e act_style, bit load_all);
  layer_t   loader = carrier_layer();
  place_t   place = place_default();
  outcome_t outcome;

  place.auto_spad  = 1'b0;
  place.act_style  = act_style;
  place.wgt_style  = STYLE_DENSE;
  place.store_out  = 1'b0;
  place.load_wgt   = load_all;
  place.load_quant = load_all;
  place_layer(0, layer, place);
  loader.xfer = layer.xfer;
  run_layer(0, loader, "operand load", outcome);
endtask

task automatic perf_compute(layer_t layer, string what, output longint unsigned cycles);
  outcome_t outcome;
  expect_t expected = expect_model();
  longint unsigned skipped;

  layer.xfer = '0;
  layer.last = 1'b1;
  expected.timeout = 2_000_000;
  put_layer(0, ring_head[0], layer);
  run_job(0, (ring_head[0] + 1) % ring_size[0], expected, outcome, what);
  cycles = outcome.job_cycles;
  compare_spad(0, layer.out_base, out_words(layer), what);
  read_counter64(0, REG_SKIP_ACT_LO, skipped);
  $display("PERF %s: JOB_CYCLES %0d, SKIP_ACT %0d", what, cycles, skipped);
endtask

// 3x3 CONVOLUTION
// The dense, half-zero and mode W runs are separate tests, so they run in parallel.
function automatic layer_t perf_conv_layer();
  layer_t layer = layout::conv_layer(56, 56, 64, 64, 3, 1, 1);

  layer.act_base   = 19'h00000;
  layer.wgt_base   = 19'h31000;
  layer.quant_base = 19'h3A000;
  layer.out_base   = 19'h3B000;
  return layer;
endfunction

task automatic test_perf_conv();
  layer_t layer = perf_conv_layer();
  longint unsigned dense_cycles;

  cycle_limit = 3_000_000;
  port(0).random_mode();
  perf_load(layer, STYLE_DENSE, 1'b1);
  port(0).fixed_mode(20);
  perf_compute(layer, "dense conv compute", dense_cycles);
  report_perf("conv3x3_56x56x64_mac_utilization",
              100.0 * real'(PERF_MACS) / (512.0 * real'(dense_cycles)), 85.0, 1'b1, "%");
endtask

task automatic test_perf_conv_half_zero();
  layer_t layer = perf_conv_layer();
  longint unsigned sparse_cycles;

  cycle_limit = 3_000_000;
  port(0).random_mode();
  perf_load(layer, STYLE_HALF_ZERO, 1'b1);
  port(0).fixed_mode(20);
  perf_compute(layer, "half-zero conv compute", sparse_cycles);
  // dense cycles taken as the MAC-bound minimum PERF_MACS / 512, which never exceeds a measured dense run
  report_perf("conv3x3_half_zero_cycles_vs_dense",
              100.0 * 512.0 * real'(sparse_cycles) / real'(PERF_MACS), 65.0, 1'b0, "%");
endtask

task automatic test_perf_conv_mode_w();
  layer_t layer = perf_conv_layer();
  longint unsigned mode_w_cycles;

  // dense layer in forced mode W, reported without a target
  cycle_limit = 3_000_000;
  port(0).random_mode();
  perf_load(layer, STYLE_DENSE, 1'b1);
  port(0).fixed_mode(20);
  layer.skip_mode = SKIP_MODE_W;
  perf_compute(layer, "dense conv compute in mode W", mode_w_cycles);
  $display("PERF conv3x3_56x56x64_mode_w_mac_utilization: %0.3f%%",
           100.0 * real'(PERF_MACS) / (512.0 * real'(mode_w_cycles)));
endtask

// DMA READ BANDWIDTH
task automatic test_perf_dma_read();
  localparam int BYTES = 393216;
  layer_t layer = carrier_layer();
  outcome_t outcome;
  port_state st = port(0);
  longint unsigned source;
  real bandwidth;

  st.fixed_mode(300);
  source = ext_alloc(0, BYTES, 1'b0);
  put_random(source, BYTES);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, source, 0, BYTES);
  st.measure_low = source;
  st.measure_high = source + BYTES;
  st.measure_first_ar = -1;
  st.measure_beats = 0;
  run_layer(0, layer, "long contiguous load", outcome);
  compare_spad(0, 0, BYTES / 16, "long contiguous load");
  check_value("beats of the long load", st.measure_beats, BYTES / 32);
  bandwidth = 32.0 * real'(st.measure_beats) / real'(st.measure_last_r - st.measure_first_ar + 1) * 0.4;
  report_perf("dma_read_bandwidth", bandwidth, 10.0, 1'b1, " GB/s");
endtask
