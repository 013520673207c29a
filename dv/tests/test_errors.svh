// Pipeline allowance for an AR, AW or strobed W beat already on its way when an error response arrives.
localparam int ISSUE_SLACK = 4;

task automatic clean_job(int inst, string what);
  layer_t layer = layout::conv_layer(6, 6, 16, 16, 3, 1, 1);

  run_placed_layer(inst, layer, place_default(), what);
endtask

task automatic run_layer_expect(int inst, layer_t layer, expect_t expected, string what,
                                output outcome_t outcome);
  int entry = ring_head[inst];

  layer.last = 1'b1;
  put_layer(inst, entry, layer);
  run_job(inst, (entry + 1) % ring_size[inst], expected, outcome, what);
endtask

// DESCRIPTOR VALIDATION
task automatic desc_case(string name, layer_t layer, int word, logic [31:0] bits, int sub_code);
  desc_t words = layout::desc_pack(layer);
  int entry = ring_head[0];
  int tail = (entry + 1) % ring_size[0];
  expect_t expected = expect_error(ERR_DESC_INVALID, entry_addr(0, entry));
  outcome_t outcome;

  if (word >= 0) words[word] = words[word] | bits;
  if (sub_code != SUB_PAST_TAIL && jnp_dpi_desc_check(words) != sub_code)
    fail($sformatf(
         "%s: the model gives sub-code %0d, the case expects %0d",
         name,
         jnp_dpi_desc_check(
             words
         ),
         sub_code
         ));
  expected.sub_code = sub_code;
  expected.detect_cycle = DETECT_DESCRIPTOR;
  put_descriptor(0, entry, words);
  run_job(0, tail, expected, outcome, name);
endtask

task automatic test_err_desc();
  layer_t   base = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  layer_t   layer;
  outcome_t outcome;

  port(0).fixed_mode(300);
  place_layer(0, base, place_default());

  desc_case("reserved bit in word 0", base, 0, 32'h20, SUB_RESERVED);
  desc_case("reserved word 13", base, 13, 32'h1, SUB_RESERVED);
  layer = base;
  layer.xfer[3] = '0;
  desc_case("field of a disabled slot", layer, 53, 32'h100, SUB_RESERVED);
  desc_case("reserved bit before a shape error", base, 4, 32'h400, SUB_RESERVED);
  desc_case("layer type 4", base, 0, 32'h4, SUB_LAYER_TYPE);
  desc_case("precision code 3", base, 0, 32'h300, SUB_PRECISION);
  layer = base;
  layer.in_c = 0;
  desc_case("IN_C zero", layer, -1, 0, SUB_SHAPE);
  layer = base;
  layer.kernel_w = 8;
  layer.pad_left = 0;
  layer.pad_right = 0;
  desc_case("kernel width 8", layer, -1, 0, SUB_KERNEL);
  layer = base;
  layer.stride = 3;
  desc_case("stride 3", layer, -1, 0, SUB_KERNEL);
  layer = base;
  layer.pad_bottom = 3;
  desc_case("padding equal to the kernel", layer, -1, 0, SUB_KERNEL);
  layer = base;
  layer.out_h = 5;
  desc_case("OUT_H wrong", layer, -1, 0, SUB_OUT_SHAPE);
  layer = base;
  layer.layer_type = TYPE_DEPTHWISE;
  layer.out_c = 32;
  desc_case("depthwise with OUT_C not IN_C", layer, -1, 0, SUB_TYPE_RULE);
  layer = base;
  layer.layer_type = TYPE_MATMUL;
  desc_case("matrix multiply with a 3x3 kernel", layer, -1, 0, SUB_TYPE_RULE);
  layer = layout::conv_layer(4, 4, 16, 16, 1, 1, 0);
  layer.xfer = base.xfer;
  layer.layer_type = TYPE_ADD;
  layer.pool_mode = POOL_MAX;
  layer.pool_size = 2;
  layer.pool_stride = 2;
  desc_case("elementwise add with pooling", layer, -1, 0, SUB_TYPE_RULE);
  layer = base;
  layer.pool_mode = 3;
  desc_case("pool mode 3", layer, -1, 0, SUB_POOL);
  layer = base;
  layer.pool_mode = POOL_MAX;
  layer.pool_size = 1;
  layer.pool_stride = 1;
  desc_case("pool size 1", layer, -1, 0, SUB_POOL);
  desc_case("skip mode 3", base, 1, 32'h3, SUB_OPTION);
  desc_case("slice order 3", base, 1, 32'hC, SUB_OPTION);
  layer = base;
  layer.act_base = 8;
  desc_case("ACT_BASE not aligned", layer, -1, 0, SUB_ALIGN);
  layer = base;
  layer.out_base = SPAD_BYTES - 16 * 16 + 16;
  desc_case("output region past the scratchpad", layer, -1, 0, SUB_SPAD_BOUNDS);
  layer = base;
  layer.xfer[1].count2 = 0;
  desc_case("transfer with COUNT2 zero", layer, -1, 0, SUB_XFER);
  layer = base;
  layer.xfer[0].spad_addr = SPAD_BYTES - 100;
  desc_case("transfer past the scratchpad", layer, -1, 0, SUB_XFER_BOUNDS);
  layer = base;
  layer.last = 1'b0;
  desc_case("entry before the tail without LAST", layer, -1, 0, SUB_PAST_TAIL);

  // a valid first layer followed by an invalid one
  begin
    int entry = ring_head[0];
    expect_t expected = expect_error(ERR_DESC_INVALID, entry_addr(0, (entry + 1) % ring_size[0]));

    layer = base;
    layer.last = 1'b0;
    put_layer(0, entry, layer);
    layer = base;
    layer.in_h = 0;
    put_layer(0, (entry + 1) % ring_size[0], layer);
    expected.sub_code = SUB_SHAPE;
    expected.detect_cycle = DETECT_DESCRIPTOR;
    run_job(0, (entry + 2) % ring_size[0], expected, outcome, "invalid second layer");
  end

  clean_job(0, "clean job after validation failures");
endtask

// SLVERR AND DECERR
task automatic test_err_axi(bit store, logic [1:0] resp);
  layer_t layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);
  expect_t expected = expect_error(store ? ERR_AXI_WRITE : ERR_AXI_READ, 0, 1'b0);
  outcome_t outcome;
  port_state st = port(0);
  longint unsigned low;
  string what = $sformatf("%s %s", store ? "store" : "load", resp == 2'b10 ? "SLVERR" : "DECERR");

  st.fixed_mode(300);
  place_layer(0, layer, place_default());
  if (store) low = (layer.xfer[3].ext_addr + 1000) & ~longint'(31);
  else low = (layer.xfer[1].ext_addr + 4096) & ~longint'(31);
  windows.push_back('{low: low[39:0], high: 40'(low + 31), resp: resp});
  expected.detect_cycle = DETECT_AXI;
  run_layer_expect(0, layer, expected, what, outcome);
  windows.delete();

  check_value({what, ": ERR_ADDR against the first failing burst"}, outcome.err_addr,
              st.first_error_addr);
  check_value({what, ": failing channel"}, st.first_error_write, store);
  if (st.last_ar_cycle > st.first_error_cycle + ISSUE_SLACK)
    fail($sformatf(
         "%s: AR at cycle %0d after the error at %0d", what, st.last_ar_cycle, st.first_error_cycle
         ));
  if (st.last_aw_cycle > st.first_error_cycle + ISSUE_SLACK)
    fail($sformatf(
         "%s: AW at cycle %0d after the error at %0d", what, st.last_aw_cycle, st.first_error_cycle
         ));
  if (store && st.last_data_cycle > st.first_error_cycle + ISSUE_SLACK)
    fail($sformatf(
         "%s: strobed W beat at cycle %0d after the error at %0d",
         what,
         st.last_data_cycle,
         st.first_error_cycle
         ));

  clean_job(0, {"clean job after ", what});
endtask

// ABORT
task automatic test_err_abort();
  layer_t layer = layout::conv_layer(16, 16, 32, 32, 3, 1, 1);
  expect_t expected;
  outcome_t outcome;
  port_state st = port(0);
  longint start;

  // abort with reads outstanding on several IDs
  st.fixed_mode(300);
  place_layer(0, layer, place_default());
  st.hold_low = layer.xfer[0].ext_addr & ~longint'(31);
  st.hold_high = layer.xfer[0].ext_addr + 16 * act_words(layer);
  st.hold = 1'b1;
  expected = expect_error(ERR_ABORTED, entry_addr(0, ring_head[0]));
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  start = cycle;
  while (st.reads_outstanding < 4 && cycle - start < 5000) @(posedge clk);
  if (st.reads_outstanding < 4)
    fail($sformatf("only %0d reads outstanding before the abort", st.reads_outstanding));
  reg_write(0, REG_ABORT, 1);
  expected.detect_cycle = last_write_cycle(0) + 1;
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE | STATUS_ABORTING | STATE_BUSY);
  st.hold = 1'b0;
  wait_job(0, expected, outcome, "abort with reads outstanding");

  // an abort after an error keeps the first error
  layer = layout::conv_layer(16, 16, 32, 32, 3, 1, 1);
  place_layer(0, layer, place_default());
  begin
    longint unsigned first = layer.xfer[0].ext_addr & ~longint'(31);

    windows.push_back('{low: first[39:0], high: 40'(first + 31), resp: 2'b10});
    st.hold_low  = first + 1024;
    st.hold_high = layer.xfer[0].ext_addr + 16 * act_words(layer);
  end
  st.hold = 1'b1;
  expected = expect_error(ERR_AXI_READ, 0, 1'b0);
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  start = cycle;
  while (st.first_error_cycle < 0 && cycle - start < 5000) @(posedge clk);
  repeat (10) @(posedge clk);
  reg_write(0, REG_ABORT, 1);
  st.hold = 1'b0;
  wait_job(0, expected, outcome, "abort after an error");
  windows.delete();
  check_value("abort after an error: ERR_ADDR", outcome.err_addr, st.first_error_addr);

  clean_job(0, "clean job after aborts");
endtask

// WATCHDOG
task automatic test_err_watchdog();
  localparam int LIMIT = 1500;
  layer_t   layer = layout::conv_layer(64, 64, 32, 16, 1, 1, 0);
  expect_t  expected;
  outcome_t outcome;

  // a 128 KiB activation load from a 300-cycle memory outlasts the limit
  port(0).fixed_mode(300);
  reg_write(0, REG_WATCHDOG, LIMIT);
  place_layer(0, layer, place_default());
  expected   = expect_error(ERR_WATCHDOG, entry_addr(0, ring_head[0]));
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  expected.detect_cycle = doorbell_cycle[0] + LIMIT;
  wait_job(0, expected, outcome, "watchdog");
  if (outcome.end_cycle < doorbell_cycle[0] + LIMIT)
    fail($sformatf(
         "watchdog failure %0d cycles after the doorbell, limit %0d",
         outcome.end_cycle - doorbell_cycle[0],
         LIMIT
         ));

  // a job whose layers each finish within the limit
  reg_write(0, REG_WATCHDOG, 100_000);
  clean_job(0, "clean job with the watchdog on");
  reg_write(0, REG_WATCHDOG, 0);
endtask

// DOUBLE-BIT ERRORS IN THE SCRATCHPAD
task automatic test_err_spad_ded();
  layer_t layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  place_t place = place_default();
  expect_t expected;
  outcome_t outcome;
  int word;

  port(0).fixed_mode(300);
  reg_write(0, REG_SCRUB_CONTROL, 0);
  place_layer(0, layer, place);
  run_layer(0, layer, "load before the double-bit error", outcome);

  // the layer again without loads reads the damaged activation word
  word = layer.act_base / 16 + 3;
  spad_backdoor_flip(0, word, 5);
  spad_backdoor_flip(0, word, 100);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;
  expected = expect_error(ERR_SPAD_DED, 16 * word);
  expected.detect_cycle = DETECT_FAULT;
  run_layer_expect(0, layer, expected, "double-bit error in an activation word", outcome);
  reg_expect(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_expect(0, REG_IRQ_STATUS, IRQ_FAULT, IRQ_FAULT);
  if (fault[0] !== 1'b1) fail("fault low after a double-bit error");
  reg_write(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);
  repeat (2) @(posedge clk);
  if (fault[0] !== 1'b0) fail("fault still high after FAULT_STATUS was cleared");

  reg_write(0, REG_SCRUB_CONTROL, 1);
  clean_job(0, "clean job after a double-bit error");
endtask

task automatic wait_fault(int inst, int limit, string what);
  longint start = cycle;

  while (fault[inst] !== 1'b1 && cycle - start < limit) @(posedge clk);
  if (fault[inst] !== 1'b1) fail($sformatf("%s: no fault within %0d cycles", what, limit));
endtask

// Damages an unused word and lets the scrubber find it.
task automatic scrub_poison(int inst, int word, string what);
  reg_write(inst, REG_SCRUB_INTERVAL, 1);
  spad_backdoor_flip(inst, word, 3);
  spad_backdoor_flip(inst, word, 77);
  wait_fault(inst, 70_000, what);
  reg_expect(inst, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_expect(inst, REG_IRQ_STATUS, IRQ_FAULT, IRQ_FAULT);
  reg_write(inst, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_write(inst, REG_IRQ_STATUS, IRQ_FAULT);
  repeat (2) @(posedge clk);
  if (fault[inst] !== 1'b0)
    fail($sformatf("%s: fault still high after FAULT_STATUS was cleared", what));
endtask

task automatic test_err_scrub_ded();
  layer_t layer;
  expect_t expected;
  outcome_t outcome;
  port_state st = port(0);
  logic [31:0] status;
  longint found_cycle;
  int word;

  // idle: reported once as a fault, and never again once poisoned
  reg_read(0, REG_STATUS, status);
  scrub_poison(0, 30000, "scrubber while idle");
  found_cycle = fault_rise_cycle[0];
  reg_expect(0, REG_STATUS, status);
  reg_expect(0, REG_ERR_CODE, 0);
  repeat (36_000) @(posedge clk);
  if (fault[0] !== 1'b0) fail("the scrubber reported a poisoned word again");
  reg_expect(0, REG_FAULT_STATUS, 0);

  // during a job: the running job fails with the word's address
  st.fixed_mode(300);
  layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  st.hold_low = layer.xfer[0].ext_addr & ~longint'(31);
  st.hold_high = layer.xfer[0].ext_addr + 16 * act_words(layer);
  st.hold = 1'b1;
  // the scrubber walks upwards from the first word, so the second word is placed a little ahead of it
  word = (30000 + int'(cycle - found_cycle) + 2000) % SPAD_WORDS;
  if (word < 4096) word += 4096;
  expected = expect_error(ERR_SPAD_DED, 16 * word);
  expected.detect_cycle = DETECT_FAULT;
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  spad_backdoor_flip(0, word, 9);
  spad_backdoor_flip(0, word, 136);
  wait_fault(0, 70_000, "scrubber during a job");
  st.hold = 1'b0;
  wait_job(0, expected, outcome, "scrubber during a job");
  reg_expect(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_write(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);

  reg_write(0, REG_SCRUB_INTERVAL, 256);
  clean_job(0, "clean job after the scrubber");
endtask

// POISONED WORDS
task automatic test_err_poison();
  localparam int WORD = 20000;
  layer_t layer;
  expect_t expected;
  outcome_t outcome;
  longint unsigned source;
  longint unsigned target;

  port(0).fixed_mode(300);
  scrub_poison(0, WORD, "poisoning scrub");
  reg_write(0, REG_SCRUB_INTERVAL, 256);

  // a store that reads the poisoned word
  layer  = carrier_layer();
  target = ext_alloc(0, 64);
  put_random(target, 64);
  layer.xfer[0] = layout::contiguous_xfer(1'b1, target, 16 * WORD - 16, 48);
  expected = expect_error(ERR_SPAD_DED, 16 * WORD);
  run_layer_expect(0, layer, expected, "store of a poisoned word", outcome);
  reg_write(0, REG_FAULT_STATUS, '1);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);

  // a full-word load clears the poison
  layer  = carrier_layer();
  source = ext_alloc(0, 64);
  put_random(source, 64);
  target = ext_alloc(0, 64);
  put_random(target, 64);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, source, 16 * WORD - 16, 48);
  layer.xfer[1] = layout::contiguous_xfer(1'b1, target, 16 * WORD - 16, 48);
  run_layer(0, layer, "load over a poisoned word", outcome);
  reg_expect(0, REG_FAULT_STATUS, 0);
endtask

// SINGLE-BIT ERRORS
task automatic test_ecc_correct();
  layer_t layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  outcome_t outcome;
  logic [31:0] count;

  reg_write(0, REG_SCRUB_CONTROL, 0);
  place_layer(0, layer, place_default());
  run_layer(0, layer, "load before single-bit errors", outcome);
  spad_backdoor_flip(0, layer.act_base / 16 + 2, 17);
  spad_backdoor_flip(0, layer.wgt_base / 16 + 5, 130);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;
  run_layer(0, layer, "single-bit errors in operands", outcome);
  reg_read(0, REG_SPAD_CE_COUNT, count);
  if (count < 2) fail($sformatf("SPAD_CE_COUNT %0d after two single-bit errors", count));
  reg_write(0, REG_SPAD_CE_COUNT, 0);
  reg_expect(0, REG_SPAD_CE_COUNT, 0);

  // single-bit errors in accumulator words while a layer computes
  layer = layout::conv_layer(12, 12, 32, 32, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_layer(0, layer, "load before accumulator errors", outcome);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  fork
    begin
      for (int row = 0; row < 2048 && irq_rise_cycle[0] <= doorbell_cycle[0]; row += 3) begin
        repeat (5) @(posedge clk);
        acc_backdoor_flip(0, row, row % 39);
      end
    end
    wait_job(0, expect_model(), outcome, "single-bit accumulator errors");
  join
  reg_read(0, REG_ACC_CE_COUNT, count);
  $display("ACC_CE_COUNT after accumulator flips: %0d", count);
  reg_expect(0, REG_FAULT_STATUS, 0);
  reg_write(0, REG_SCRUB_CONTROL, 1);
endtask

// DOUBLE-BIT ERRORS IN THE ACCUMULATORS
localparam int ACC_WORDS = 8 * 2048;

// The post-processor keeps up with the accumulator unit, so merged-order tiles take the bypass and never wait
// in the accumulator SRAM. To put them there, the testbench forces the ready of the output beats low on every
// other cycle of a window, as a post-processor at half rate would. A ready held low throughout only stalls the
// bypass, and no tile enters the SRAM.
bit acc_hold[2];
bit acc_held[2];

always @(negedge clk) begin
  if (acc_hold[0] && !acc_held[0]) force g_inst[0].u_dut.out_if.ready = 1'b0;
  else if (acc_held[0]) release g_inst[0].u_dut.out_if.ready;
  acc_held[0] = acc_hold[0] && !acc_held[0];
  if (acc_hold[1] && !acc_held[1]) g_second.hold_output();
  else if (acc_held[1]) g_second.release_output();
  acc_held[1] = acc_hold[1] && !acc_held[1];
end

task automatic hold_acc_output(int inst);
  acc_hold[inst] = 1'b1;
endtask

task automatic release_acc_output(int inst);
  acc_hold[inst] = 1'b0;
  repeat (2) @(negedge clk);
endtask

// Flips a different bit of every accumulator word on each cycle of a window, so a word that lives two cycles
// or more between its write and its read carries at least a double-bit error. The window falls inside a hold
// of the output beats, and the hold ends early when the error is found.
task automatic test_err_acc_ded();
  localparam int HOLD_START = 200;
  localparam int FLIP_START = 100;
  localparam int FLIP_STEPS = 300;
  layer_t   layer = layout::conv_layer(32, 32, 16, 32, 1, 1, 0);
  expect_t  expected = expect_error(ERR_ACC_DED, 0, 1'b0);
  outcome_t outcome;

  layer.out_prec = PREC_INT16;
  place_layer(0, layer, place_default());
  run_layer(0, layer, "load before accumulator double-bit errors", outcome);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;
  layer.last = 1'b1;

  // the hold alone leaves the results intact
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  fork
    begin
      repeat (HOLD_START) @(posedge clk);
      hold_acc_output(0);
      repeat (FLIP_START + FLIP_STEPS) @(posedge clk);
      release_acc_output(0);
    end
    wait_job(0, expect_model(), outcome, "accumulator output held");
  join

  // flips while the output is held
  put_layer(0, ring_head[0], layer);
  expected.detect_cycle = DETECT_FAULT;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  repeat (HOLD_START) @(posedge clk);
  if (irq_rise_cycle[0] > doorbell_cycle[0])
    fail("the job ended before the accumulator output was held");
  hold_acc_output(0);
  repeat (FLIP_START) @(posedge clk);
  for (
      int step = 0;
      step < FLIP_STEPS && fault[0] !== 1'b1 && irq_rise_cycle[0] <= doorbell_cycle[0];
      step++
  ) begin
    for (int word = 0; word < ACC_WORDS; word++) acc_backdoor_flip(0, word, step % 39);
    @(posedge clk);
  end
  release_acc_output(0);
  wait_job(0, expected, outcome, "accumulator double-bit errors");
  if (outcome.err_addr >= ACC_WORDS)
    fail($sformatf("ACC_DED address %0d outside the accumulators", outcome.err_addr));
  reg_expect(0, REG_FAULT_STATUS, FAULT_ACC_DED, FAULT_ACC_DED);
  reg_write(0, REG_FAULT_STATUS, '1);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);
  clean_job(0, "clean job after accumulator errors");
endtask
