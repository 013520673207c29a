// DOORBELL RULES
task automatic test_job_doorbell();
  layer_t layer;
  outcome_t outcome;
  logic [31:0] value;
  longint unsigned first_cycles;
  port_state st = port(0);

  // tail equal to head, and tail past the ring
  program_ring(0);
  reg_write(0, REG_RING_TAIL, 0);
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
  reg_write(0, REG_RING_TAIL, ring_size[0]);
  reg_expect(0, REG_RING_TAIL, ring_size[0]);
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);

  // a first job
  layer = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_layer(0, layer, "first job", outcome);
  first_cycles = outcome.job_cycles;
  reg_expect(0, REG_RING_HEAD, 1);

  // a doorbell, a base change and an abort while busy hold the running job's ring
  layer = layout::conv_layer(6, 6, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  put_layer(0, 1, layer);
  st.hold = 1'b1;
  start_job(0, 2);
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE | STATE_BUSY);
  read_counter64(0, REG_JOB_CYCLES_LO, first_cycles);
  if (first_cycles > 200)
    fail($sformatf("JOB_CYCLES %0d soon after the doorbell, not cleared", first_cycles));
  reg_write(0, REG_RING_TAIL, 5);
  reg_expect(0, REG_RING_TAIL, 2);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, IRQ_DOORBELL_IGNORED);
  reg_write(0, REG_RING_BASE_LO, 32'h0BAD_0000);
  reg_write(0, REG_RING_SIZE, 3);
  repeat (100) @(posedge clk);
  st.hold = 1'b0;
  wait_job(0, expect_model(), outcome, "job with a doorbell while busy");
  reg_expect(0, REG_RING_BASE_LO, 32'h0BAD_0000);
  reg_expect(0, REG_RING_SIZE, 3);
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);

  // counters hold after the job, and an abort while idle is ignored
  read_counter64(0, REG_JOB_CYCLES_LO, first_cycles);
  check_value("JOB_CYCLES after the job", first_cycles, outcome.job_cycles);
  reg_expect(0, REG_JOB_CYCLES_HI, 0);
  reg_write(0, REG_ABORT, 1);
  repeat (10) @(posedge clk);
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE | STATE_DONE);
  reg_expect(0, REG_IRQ_STATUS, 0);

  // a failed job clears at the next doorbell, and the next job starts at the failed job's tail
  layer = layout::conv_layer(4, 4, 16, 16, 1, 1, 0);
  place_layer(0, layer, place_default());
  layer.last = 1'b0;
  put_descriptor(0, 2, layout::desc_pack(layer));
  put_descriptor(0, 3, layout::desc_pack(layer));
  begin
    expect_t expected = expect_error(ERR_DESC_INVALID, entry_addr(0, 3));

    expected.sub_code = SUB_PAST_TAIL;
    run_job(0, 4, expected, outcome, "job without LAST");
  end
  reg_expect(0, REG_RING_HEAD, 4);
  layer.last = 1'b1;
  put_layer(0, 4, layer);
  run_job(0, 5, expect_model(), outcome, "job after a failure");
  reg_expect(0, REG_ERR_CODE, 0);
endtask

// SEVERAL LAYERS, OVERLAPPING PHASES AND A WRAPPING RING
task automatic test_job_multi_ring();
  layer_t first;
  layer_t second;
  layer_t third;
  layer_t single;
  place_t place = place_default();
  outcome_t outcome;
  longint unsigned first_out;

  setup_ring(0, region_base(0) + 40'h1000, 4);
  single = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  place_layer(0, single, place);
  run_layer(0, single, "ring entry 0", outcome);
  single = layout::conv_layer(5, 5, 16, 16, 3, 1, 1);
  place_layer(0, single, place);
  run_layer(0, single, "ring entry 1", outcome);

  // first layer: loads everything and stores its output
  first = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  first.last = 1'b0;
  first.act_base = 19'h00000;
  first.wgt_base = 19'h01000;
  first.quant_base = 19'h02000;
  first.out_base = 19'h03000;
  place.auto_spad = 1'b0;
  place_layer(0, first, place);
  first_out = first.xfer[3].ext_addr;

  // second layer: reads the first layer's outputs from the scratchpad
  second = layout::conv_layer(8, 8, 16, 32, 3, 1, 1);
  second.last = 1'b0;
  second.act_base = first.out_base;
  second.wgt_base = 19'h04000;
  second.quant_base = 19'h08000;
  second.out_base = 19'h09000;
  place.load_act = 1'b0;
  place_layer(0, second, place);

  // third layer: overwrites regions the first layer used, and loads the first layer's stored outputs as weights
  third = layout::conv_layer(8, 8, 16, 16, 1, 1, 0);
  third.act_base = first.act_base;
  third.wgt_base = 19'h0A000;
  third.quant_base = first.quant_base;
  third.out_base = first.out_base;
  third.fence_load_compute = 1'b1;
  third.fence_load_store = 1'b1;
  third.fence_compute_store = 1'b1;
  place.load_act = 1'b1;
  place.load_wgt = 1'b0;
  place_layer(0, third, place);
  third.xfer[1] = layout::contiguous_xfer(1'b0, first_out, third.wgt_base, 16 * wgt_words(third));

  put_layer(0, 2, first);
  put_layer(0, 3, second);
  put_layer(0, 0, third);
  run_job(0, 1, expect_model(), outcome, "three layers across the ring end");
  check_value("layers run by the model", model_layers[0], 3);
  check_value("RING_HEAD after the wrap", outcome.head, 1);

  single = layout::conv_layer(4, 6, 16, 16, 3, 1, 1);
  place  = place_default();
  place_layer(0, single, place);
  run_layer(0, single, "ring entry 1 after the wrap", outcome);
endtask

// BOTH INSTANCES AT ONCE
task automatic dual_sequence(int inst);
  layer_t   layer;
  place_t   place = place_default();
  outcome_t outcome;

  layer = layout::conv_layer(8, 8, 32, 16, 3, 1, 1);
  place_layer(inst, layer, place);
  run_layer(inst, layer, $sformatf("instance %0d first", inst + 1), outcome);
  layer = layout::conv_layer(7, 7, 16, 32, 3, 2, 1);
  place_layer(inst, layer, place);
  run_layer(inst, layer, $sformatf("instance %0d second", inst + 1), outcome);
endtask

task automatic test_dual_instance();
  port(0).random_mode();
  port(1).random_mode();
  fork
    dual_sequence(0);
    dual_sequence(1);
  join
endtask

// RESET OF ONE INSTANCE IN MID-TRAFFIC
task automatic test_reset_mid_traffic();
  layer_t busy_layer;
  layer_t other_layer;
  outcome_t outcome;
  port_state st = port(0);
  logic [31:0] status;

  busy_layer = layout::conv_layer(16, 16, 32, 32, 3, 1, 1);
  place_layer(0, busy_layer, place_default());
  put_layer(0, 0, busy_layer);
  other_layer = layout::conv_layer(12, 12, 16, 16, 3, 1, 1);
  place_layer(1, other_layer, place_default());
  put_layer(1, 0, other_layer);

  fork
    begin
      longint start;

      start_job(0, 1);
      start = cycle;
      while (st.reads_outstanding < 3 && cycle - start < 5000) @(posedge clk);
      if (st.reads_outstanding < 3) fail("fewer than three reads outstanding before the reset");
      repeat ($urandom_range(20)) @(posedge clk);
      reset_instance(0, 10);
      resync_memory(0);
      setup_ring(0, region_base(0), 8);
      wait_init_done(0);
      check_reset_values(0);
      busy_layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
      place_layer(0, busy_layer, place_default());
      run_layer(0, busy_layer, "clean job after reset", outcome);
    end
    begin
      start_job(1, 1);
      wait_job(1, expect_model(), outcome, "other instance during the reset");
    end
  join
  reg_read(0, REG_STATUS, status);
endtask
