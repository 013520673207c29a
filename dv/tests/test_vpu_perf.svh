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
    test_perf_vpu_add(PREC_INT8, "vpu_add_int8_rate");
  end else begin
    test_perf_vpu_add(PREC_INT16, "vpu_add_int16_out_rate");
    test_perf_vpu_conv_int16();
  end
endtask
