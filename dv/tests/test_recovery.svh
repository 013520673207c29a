// RESIDUE MISMATCH FROM A FORCED PRODUCT
logic [383:0] forced_product[INSTANCES];

// Adds one to the lane 0 pair sum of a PE for one cycle. The force is placed after the pair register has
// loaded and released before the next edge, so the next stage takes the wrong value exactly once.
task automatic force_product(int inst, int limit, output bit done);
  longint start = cycle;

  done = 1'b0;
  while (!done && cycle - start < limit) begin
    @(negedge clk);
    if (inst == 0 && g_inst[0].u_dut.u_pe_array.g_pe[0].u_pe.u_mac.s2_valid === 1'b1) begin
      forced_product[0] = g_inst[0].u_dut.u_pe_array.g_pe[0].u_pe.u_mac.s2_lane;
      forced_product[0][11:0] = forced_product[0][11:0] + 12'd1;
      force g_inst[0].u_dut.u_pe_array.g_pe[0].u_pe.u_mac.s2_lane = forced_product[0];
      #1.0;
      release g_inst[0].u_dut.u_pe_array.g_pe[0].u_pe.u_mac.s2_lane;
      done = 1'b1;
    end
    if (inst == 1 && g_second.product_valid() === 1'b1) begin
      forced_product[1] = g_second.product();
      forced_product[1][11:0] = forced_product[1][11:0] + 12'd1;
      g_second.force_product();
      #1.0;
      g_second.release_product();
      done = 1'b1;
    end
  end
endtask

task automatic clear_faults(int inst);
  reg_write(inst, REG_FAULT_STATUS, '1);
  reg_write(inst, REG_IRQ_STATUS, IRQ_FAULT);
  repeat (2) @(posedge clk);
  if (fault[inst] !== 1'b0)
    fail($sformatf("instance %0d: fault still high after FAULT_STATUS was cleared", inst + 1));
endtask

// A layer with one output pixel and one group of output channels runs as exactly one array tile in mode A, so
// the tile's first output is the first word of the output region.
task automatic residue_case(int inst, layer_t layer, string what);
  expect_t expected;
  outcome_t outcome;
  bit forced;

  layer.skip_mode   = SKIP_MODE_A;
  layer.slice_order = ORDER_MERGED;
  place_layer(inst, layer, place_default());
  expected = expect_error(ERR_RESIDUE, layer.out_base);
  expected.detect_cycle = DETECT_FAULT;
  expected.later = 0;
  layer.last = 1'b1;
  put_layer(inst, ring_head[inst], layer);
  start_job(inst, (ring_head[inst] + 1) % ring_size[inst]);
  fork
    begin
      force_product(inst, 100_000, forced);
      if (!forced) fail({what, ": PE 0 never held a valid product"});
    end
    wait_job(inst, expected, outcome, what);
  join
  reg_expect(inst, REG_FAULT_STATUS, FAULT_RESIDUE);
  reg_expect(inst, REG_IRQ_STATUS, IRQ_FAULT, IRQ_FAULT);
  if (fault[inst] !== 1'b1) fail({what, ": fault low after a residue mismatch"});
  clear_faults(inst);
endtask

task automatic test_err_residue();
  layer_t   layer;
  outcome_t outcome;

  port(0).random_mode();
  port(1).random_mode();

  // the other instance runs a clean job meanwhile and must see nothing
  fork
    begin
      layer = layout::conv_layer(3, 3, 64, 16, 3, 1, 0);
      residue_case(0, layer, "residue mismatch in a 3x3 conv");
      layer = layout::conv_layer(1, 1, 48, 16, 1, 1, 0);
      layer.layer_type = TYPE_MATMUL;
      layer.act_prec = PREC_INT16;
      layer.out_prec = PREC_INT16;
      residue_case(0, layer, "residue mismatch in an int16 matmul");
    end
    begin
      layer_t other = layout::conv_layer(10, 10, 32, 32, 3, 1, 1);

      place_layer(1, other, place_default());
      run_layer(1, other, "other instance during the residue mismatches", outcome);
    end
  join
  reg_expect(1, REG_FAULT_STATUS, 0);
  if (fault[1] !== 1'b0) fail("fault of the other instance high");

  clean_job(0, "clean job after residue mismatches");
endtask

// WATCHDOG EXPIRY FOLLOWED BY AN ACCUMULATOR DOUBLE-BIT ERROR
function automatic bit drain_started(int inst);
  return inst == 0 ? g_inst[0].u_dut.ctl_if.flush === 1'b1 : g_second.flush() === 1'b1;
endfunction

// Flips a different bit of every accumulator word on each cycle from the given cycle on, until the job ends.
task automatic acc_flip_from(int inst, longint from_cycle, int steps = 300);
  while (cycle < from_cycle) @(posedge clk);
  for (int step = 0; step < steps && irq_rise_cycle[inst] <= doorbell_cycle[inst]; step++) begin
    for (int word = 0; word < ACC_WORDS; word++) acc_backdoor_flip(inst, word, step % 39);
    @(posedge clk);
  end
endtask

// For each limit the first job measures when the compute units start to drain after the expiry. The later jobs
// start flipping accumulator bits a little earlier each time, until a double-bit error is seen after the expiry
// or, once the flips start too early, before it. The output beats are held from HOLD_LEAD cycles before the
// flips until the flips end, so finished tiles wait in the SRAM.
task automatic test_err_watchdog_acc();
  localparam int HOLD_LEAD = 200;
  layer_t layer = layout::conv_layer(32, 32, 16, 32, 1, 1, 0);
  expect_t expected;
  outcome_t outcome;
  longint drain_offset;
  bit reached = 1'b0;

  port(0).fixed_mode(40);
  layer.out_prec = PREC_INT16;
  layer.skip_mode = SKIP_MODE_A;
  layer.slice_order = ORDER_MERGED;
  place_layer(0, layer, place_default());
  run_layer(0, layer, "load before the watchdog", outcome);
  for (int slot = 0; slot < 4; slot++) layer.xfer[slot] = '0;
  layer.last = 1'b1;

  for (int limit = 600; limit <= 1000 && !reached; limit += 200) begin
    bit passed = 1'b0;

    reg_write(0, REG_WATCHDOG, limit);
    for (int lead = -1; lead < 10 && !reached && !passed; lead += (lead < 0 ? 3 : 1)) begin
      string what = $sformatf("watchdog %0d, flips from %0d cycles before the drain", limit, lead);

      // Set the label before the fork. A conditional string argument of the timed call in the fork
      // below was freed twice in the C++ of a Verilator build.
      if (lead < 0) what = $sformatf("watchdog %0d alone", limit);

      expected = expect_error(ERR_WATCHDOG, entry_addr(0, ring_head[0]));
      expected.other_code = ERR_ACC_DED;
      put_layer(0, ring_head[0], layer);
      start_job(0, (ring_head[0] + 1) % ring_size[0]);
      fork
        begin
          if (lead < 0) begin
            while (!drain_started(0) && irq_rise_cycle[0] <= doorbell_cycle[0]) @(posedge clk);
            drain_offset = cycle - doorbell_cycle[0];
          end else begin
            while (cycle < doorbell_cycle[0] + drain_offset - lead - HOLD_LEAD) @(posedge clk);
            hold_acc_output(0);
            acc_flip_from(0, doorbell_cycle[0] + drain_offset - lead, 64);
            release_acc_output(0);
          end
        end
        wait_job(0, expected, outcome, what);
      join
      if (lead < 0) begin
        if (outcome.code != ERR_WATCHDOG)
          fail($sformatf("watchdog %0d alone: code %0d", limit, outcome.code));
        if (outcome.end_cycle - doorbell_cycle[0] < limit)
          fail($sformatf(
               "watchdog failure %0d cycles after the doorbell, limit %0d",
               outcome.end_cycle - doorbell_cycle[0],
               limit
               ));
        continue;
      end
      if (fault_rise_cycle[0] <= doorbell_cycle[0]) continue;
      passed  = outcome.code == ERR_ACC_DED;
      reached = outcome.code == ERR_WATCHDOG;
      $display("WATCHDOG %s: code %0d, LATER %0d, double-bit error at %0d, drain at %0d", what,
               outcome.code, outcome.later, fault_rise_cycle[0] - doorbell_cycle[0], drain_offset);
      reg_expect(0, REG_FAULT_STATUS, FAULT_ACC_DED, FAULT_ACC_DED);
      reg_expect(0, REG_IRQ_STATUS, IRQ_FAULT, IRQ_FAULT);
      if (fault[0] !== 1'b1) fail({what, ": fault low after an accumulator double-bit error"});
      if (reached && fault_rise_cycle[0] < outcome.end_cycle && outcome.later == 0)
        fail({what, ": ERR_CODE.LATER is 0 after a double-bit error in the drain"});
      clear_faults(0);
    end
  end
  if (!reached) fail("no accumulator double-bit error was detected after a watchdog expiry");

  reg_write(0, REG_WATCHDOG, 0);
  clean_job(0, "clean job after the watchdog and accumulator errors");
endtask

// TWO SCRUBBER FINDINGS IN ONE JOB
// Two neighbouring words are damaged ahead of the scrubber while a job waits on its loads, so the second
// finding lands in the drain of the first and counts in ERR_CODE.LATER.
task automatic test_err_later();
  localparam int PROBE = 30000;
  layer_t layer;
  expect_t expected;
  outcome_t outcome;
  port_state st = port(0);
  longint found_cycle;
  int word;

  scrub_poison(0, PROBE, "scrubber position probe");
  found_cycle = fault_rise_cycle[0];

  st.fixed_mode(300);
  layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  st.hold_low = layer.xfer[0].ext_addr & ~longint'(31);
  st.hold_high = layer.xfer[0].ext_addr + 16 * act_words(layer);
  st.hold = 1'b1;
  word = (PROBE + int'(cycle - found_cycle) + 2000) % SPAD_WORDS;
  if (word < 4096 || word > SPAD_WORDS - 2) word = 4096;
  expected = expect_error(ERR_SPAD_DED, 16 * word);
  expected.detect_cycle = DETECT_FAULT;
  expected.later = 1;
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  spad_backdoor_flip(0, word, 11);
  spad_backdoor_flip(0, word, 60);
  spad_backdoor_flip(0, word + 1, 2);
  spad_backdoor_flip(0, word + 1, 129);
  wait_fault(0, 70_000, "two scrubber findings");
  st.hold = 1'b0;
  wait_job(0, expected, outcome, "two scrubber findings in one job");
  reg_expect(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  clear_faults(0);

  reg_write(0, REG_SCRUB_INTERVAL, 256);
  clean_job(0, "clean job after two scrubber findings");
endtask
