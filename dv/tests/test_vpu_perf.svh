// POST-PROCESSOR BEAT RATE
// Beats entering the lanes of instance 0, and the cycles the accumulator unit waited on them.
longint unsigned vpu_beats;
longint unsigned vpu_waits;
longint          vpu_first_take;
longint          vpu_last_take;

always @(posedge clk) begin
  if (g_inst[0].u_dut.u_vpu.take) begin
    vpu_beats <= vpu_beats + 1;
    if (vpu_first_take < 0) vpu_first_take <= cycle;
    vpu_last_take <= cycle;
  end
  if (g_inst[0].u_dut.out_if.valid && !g_inst[0].u_dut.out_if.ready) vpu_waits <= vpu_waits + 1;
end

function automatic void vpu_rate_reset();
  vpu_beats = 0;
  vpu_waits = 0;
  vpu_first_take = -1;
  vpu_last_take = -1;
endfunction

// Beats a cycle from the first to the last beat of the layer, against the rate of one beat a cycle.
function automatic void vpu_rate_check(string name, longint unsigned beats, real floor);
  real rate;

  check_value({name, " beats"}, vpu_beats, beats);
  rate = real'(vpu_beats) / real'(vpu_last_take - vpu_first_take + 1);
  report_perf(name, rate, floor, 1'b1, " beats a cycle");
endfunction

// ELEMENTWISE ADD, INT8 OPERANDS
task automatic test_perf_vpu_add(int out_prec, string name);
  layer_t layer = layout::conv_layer(32, 32, 64, 64, 1, 1, 0);
  place_t place = place_default();

  cycle_limit = 2_000_000;
  layer.layer_type = TYPE_ADD;
  layer.act_prec = PREC_INT8;
  layer.wgt_prec = PREC_INT8;
  layer.out_prec = out_prec;
  layer.bias_en = 1'b1;
  vpu_rate_reset();
  run_placed_layer(0, layer, place, name);
  vpu_rate_check(name, 32 * 32 * 4, 0.95);
endtask

// ADD RATE FROM TWO SIZES
// The rate is the difference of the activation words of a 32x32x64 and an 8x32x64 add over the difference of
// their JOB_CYCLES, so the fixed start and end of a job cancel. Both adds run on the same resident operands
// behind a memory of latency 20, the smaller one on the first eight rows. The target of one beat a cycle is
// given to three decimals, so the floor is 0.9995, the lowest rate that rounds to 1.000 (3,073 cycles for
// the 3,072 extra words).
localparam real ADD_RATE_FLOOR = 0.9995;
localparam int ADD_RATE_DATA_SETS = 6;

task automatic vpu_add_job(layer_t layer, string what, output longint unsigned cycles);
  outcome_t outcome;

  port(0).fixed_mode(20);
  layer.xfer = '0;
  vpu_rate_reset();
  run_layer(0, layer, what, outcome);
  compare_spad(0, layer.out_base, out_words(layer), what);
  cycles = outcome.job_cycles;
  check_value({what, ": beats"}, vpu_beats, (int'(layer.in_h) * 32 * 64) / 16);
endtask

task automatic test_perf_vpu_add_rate();
  cycle_limit = 2_000_000;
  for (int data_set = 0; data_set < ADD_RATE_DATA_SETS; data_set++) begin
    layer_t layer = layout::conv_layer(32, 32, 64, 64, 1, 1, 0);
    layer_t loader = carrier_layer();
    place_t place = place_default();
    outcome_t outcome;
    longint unsigned large_cycles;
    longint unsigned small_cycles;
    int words = (32 - 8) * 32 * 4;

    layer.layer_type = TYPE_ADD;
    layer.bias_en = 1'b1;
    place.store_out = 1'b0;
    port(0).random_mode();
    place_layer(0, layer, place);
    loader.xfer = layer.xfer;
    run_layer(0, loader, "operand load", outcome);
    vpu_add_job(layer, $sformatf("add 32x32x64, data set %0d", data_set), large_cycles);
    layer.in_h  = 8;
    layer.out_h = 8;
    vpu_add_job(layer, $sformatf("add 8x32x64, data set %0d", data_set), small_cycles);
    $display("PERF add data set %0d: JOB_CYCLES %0d for 32x32x64 and %0d for 8x32x64", data_set,
             large_cycles, small_cycles);
    report_perf($sformatf("vpu_add_int8_rate, data set %0d", data_set),
                real'(words) / real'(large_cycles - small_cycles), ADD_RATE_FLOOR, 1'b1,
                " beats a cycle");
  end
endtask

// INT16 OUTPUTS OF A CONVOLUTION
// With INT4 operands and eight input channels every output needs few MACs, so the array offers beats faster
// than the post-processor takes them at INT16 unless both words of a beat are written together.
task automatic test_perf_vpu_conv_int16();
  layer_t layer = layout::conv_layer(32, 32, 8, 64, 1, 1, 0);
  place_t place = place_default();
  real waits;

  cycle_limit = 2_000_000;
  layer.act_prec = PREC_INT4;
  layer.wgt_prec = PREC_INT4;
  layer.out_prec = PREC_INT16;
  vpu_rate_reset();
  run_placed_layer(0, layer, place, "conv 1x1 int16 outputs");
  check_value("conv 1x1 int16 output beats", vpu_beats, 32 * 32 * 4);
  waits = 100.0 * real'(vpu_waits) / real'(vpu_beats);
  report_perf("vpu_int16_conv_wait_cycles_per_beat", waits, 5.0, 1'b0, "%");
endtask

function automatic bit vpu_perf_test(string name);
  case (name)
    "top_perf_vpu_add", "top_perf_vpu_int16": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_vpu_perf_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  if (name == "top_perf_vpu_add") begin
    test_perf_vpu_add_rate();
  end else begin
    test_perf_vpu_add(PREC_INT16, "vpu_add_int16_out_rate");
    test_perf_vpu_conv_int16();
  end
endtask
