// A job that hangs on a memory order ends here rather than at the default timeout.
localparam int ORDER_TIMEOUT = 40_000;
localparam int SLOW_READ_GAP = 4;
localparam int LATE_B_DELAY = 1500;

function automatic expect_t expect_order(int code = 0, longint unsigned err_addr = 0,
                                         bit check_addr = 1'b0);
  expect_t expected = code != 0 ? expect_error(code, err_addr, check_addr) : expect_model();

  expected.timeout = ORDER_TIMEOUT;
  return expected;
endfunction

task automatic run_order_layer(layer_t layer, expect_t expected, string what,
                               output outcome_t outcome);
  int entry = ring_head[0];

  layer.last = 1'b1;
  put_layer(0, entry, layer);
  run_job(0, (entry + 1) % ring_size[0], expected, outcome, what);
  $display("LAYER %s: %s, %0d cycles", what, layer_text(layer), outcome.job_cycles);
endtask

// AWREADY HELD FOR THE W BEATS
task automatic test_axi_aw_after_w();
  port_state st = port(0);
  layer_t layer;
  expect_t expected;
  outcome_t outcome;
  longint bursts;
  longint unsigned low;

  // first W beat of every burst before its AWREADY, with random latency, order and backpressure
  st.random_mode();
  st.aw_wait = AW_AFTER_FIRST_W;
  layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);
  place_layer(0, layer, place_default());
  bursts = st.writes_done;
  run_order_layer(layer, expect_order(), "AWREADY after the first W beat", outcome);
  bursts = st.writes_done - bursts;
  $display("ORDER AWREADY after the first W beat: %0d bursts, %0d W beats taken ahead", bursts,
           st.early_w_beats);
  check_value("AWREADY after the first W beat: W beats taken ahead of their AW", st.early_w_beats,
              bursts);

  // every W beat of a burst before its AWREADY
  st.aw_wait = AW_AFTER_LAST_W;
  layer = layout::conv_layer(12, 10, 16, 48, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_order_layer(layer, expect_order(), "AWREADY after the last W beat", outcome);
  $display("ORDER AWREADY after the last W beat: %0d of %0d W beats taken ahead", st.early_w_beats,
           st.w_beats);
  check_value("AWREADY after the last W beat: W beats taken ahead of their AW", st.early_w_beats,
              st.w_beats);

  // a store SLVERR while later bursts wait for their data, then the drain sends their beats unstrobed
  st.fixed_mode(300);
  st.aw_wait = AW_AFTER_LAST_W;
  layer = layout::conv_layer(16, 16, 16, 64, 1, 1, 0);
  place_layer(0, layer, place_default());
  low = (layer.xfer[3].ext_addr + 3000) & ~longint'(31);
  windows.push_back('{low: low[39:0], high: 40'(low + 31), resp: 2'b10});
  expected = expect_order(ERR_AXI_WRITE);
  expected.detect_cycle = DETECT_AXI;
  run_order_layer(layer, expected, "store SLVERR, AWREADY after the last W beat", outcome);
  windows.delete();
  check_value("store SLVERR after W: ERR_ADDR against the first failing burst", outcome.err_addr,
              st.first_error_addr);
  check_value("store SLVERR after W: failing channel", st.first_error_write, 1);
  if (st.last_aw_offer_cycle > st.first_error_cycle + ISSUE_SLACK)
    fail($sformatf(
         "store SLVERR after W: AW offered at cycle %0d after the error at %0d",
         st.last_aw_offer_cycle,
         st.first_error_cycle
         ));
  if (st.last_data_cycle > st.first_error_cycle + ISSUE_SLACK)
    fail($sformatf(
         "store SLVERR after W: strobed W beat at cycle %0d after the error at %0d",
         st.last_data_cycle,
         st.first_error_cycle
         ));
  $display("ORDER store SLVERR after W: %0d W beats, %0d taken ahead of their AW", st.w_beats,
           st.early_w_beats);

  st.random_mode();
  st.aw_wait = AW_AFTER_LAST_W;
  layer = layout::conv_layer(6, 6, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_order_layer(layer, expect_order(), "clean job after the store SLVERR", outcome);
endtask

// READ BEATS EVERY FOURTH CYCLE
// A load of 32 KiB keeps the 24 read IDs busy, so 384 beats are open when the error or abort is seen.
localparam int SLOW_LOAD_BYTES = 32768;

function automatic layer_t slow_load_layer();
  layer_t layer = carrier_layer();
  longint unsigned source = ext_alloc(0, SLOW_LOAD_BYTES, 1'b0);

  put_random(source, SLOW_LOAD_BYTES);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, source, 0, SLOW_LOAD_BYTES);
  return layer;
endfunction

task automatic test_axi_slow_read_error();
  port_state st = port(0);
  layer_t layer = slow_load_layer();
  longint unsigned source = layer.xfer[0].ext_addr;
  expect_t expected;
  outcome_t outcome;

  // SLVERR on the first beat, the open bursts returned oldest first
  st.fixed_mode(300);
  st.r_gap = SLOW_READ_GAP;
  windows.push_back('{low: source[39:0], high: 40'(source + 31), resp: 2'b10});
  expected = expect_order(ERR_AXI_READ, source, 1'b1);
  expected.detect_cycle = DETECT_AXI;
  run_order_layer(layer, expected, "load SLVERR, slow reads oldest first", outcome);
  windows.delete();
  $display("ORDER load SLVERR, slow reads oldest first: %0d reads open at the error",
           st.reads_at_first_error);
  if (st.reads_at_first_error < 20)
    fail($sformatf("only %0d reads open at the load SLVERR", st.reads_at_first_error));

  // a clean job behind the same memory
  layer = layout::conv_layer(6, 6, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_order_layer(layer, expect_order(), "clean job, slow reads", outcome);
endtask

// The abort comes while all 24 bursts wait out their latency, and the youngest burst is returned first,
// so the oldest one arrives last.
task automatic test_axi_drain_youngest_first();
  port_state st = port(0);
  layer_t layer = slow_load_layer();
  expect_t expected;
  outcome_t outcome;
  longint start;
  longint last_beat = -1;

  st.fixed_mode(300);
  st.r_gap = SLOW_READ_GAP;
  st.r_newest_first = 1'b1;
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  expected = expect_order(ERR_ABORTED, entry_addr(0, ring_head[0]), 1'b1);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  start = cycle;
  while (st.reads_outstanding < 24 && cycle - start < 5000) @(posedge clk);
  if (st.reads_outstanding < 24)
    fail($sformatf("only %0d reads open before the abort", st.reads_outstanding));
  reg_write(0, REG_ABORT, 1);
  expected.detect_cycle = last_write_cycle(0) + 1;
  $display("ORDER abort, slow reads youngest first: ABORT written at cycle %0d, %0d reads open",
           expected.detect_cycle - 1, st.reads_outstanding);
  wait_job(0, expected, outcome, "abort, slow reads youngest first");
  foreach (st.read_end_cycle[addr])
    if (st.read_end_cycle[addr] > last_beat) last_beat = st.read_end_cycle[addr];
  $display(
      "ORDER abort, slow reads youngest first: last R beat %0d cycles after the abort, FAILED %0d cycles after that beat",
      last_beat - expected.detect_cycle, outcome.end_cycle - last_beat);

  st.fixed_mode(300);
  clean_job(0, "clean job after the slow drain");
endtask

// B RESPONSES LONG AFTER THE LAST W BEAT
// Stored bytes reach memory only with their B response, so a load that the fence lets through early reads
// the old bytes, and the port counts it as well.
task automatic test_axi_late_b_fence();
  port_state st = port(0);
  layer_t first = layout::conv_layer(8, 8, 16, 32, 3, 1, 1);
  layer_t second = layout::conv_layer(8, 8, 32, 16, 1, 1, 0);
  place_t place = place_default();
  outcome_t outcome;
  int entry = ring_head[0];
  longint unsigned stored;

  st.random_mode();
  st.b_delay = LATE_B_DELAY;
  st.commit_at_b = 1'b1;

  // first layer stores its outputs, which the second loads behind FENCE_LOAD_AFTER_STORE
  first.last = 1'b0;
  place_layer(0, first, place);
  stored = first.xfer[3].ext_addr;
  second.act_base = 19'h40000;
  second.wgt_base = 19'h41000;
  second.quant_base = 19'h42000;
  second.out_base = 19'h43000;
  second.fence_load_store = 1'b1;
  place.auto_spad = 1'b0;
  place.load_act = 1'b0;
  place_layer(0, second, place);
  second.xfer[0] = layout::contiguous_xfer(1'b0, stored, second.act_base, 16 * act_words(second));
  put_layer(0, entry, first);
  put_layer(0, (entry + 1) % ring_size[0], second);
  run_job(0, (entry + 2) % ring_size[0], expect_order(), outcome, "stores with late B responses");
  check_value("layers run by the model", model_layers[0], 2);

  $display(
      "ORDER stores with late B responses: last B at cycle %0d, interrupt at %0d, JOB_CYCLES %0d",
      st.last_b_cycle, outcome.end_cycle, outcome.job_cycles);
  if (st.last_b_cycle < 0 || outcome.end_cycle <= st.last_b_cycle)
    fail($sformatf(
         "stores with late B responses: job ended at cycle %0d, last B response at %0d",
         outcome.end_cycle,
         st.last_b_cycle
         ));
  check_value("stores with late B responses: loads over a store whose B was outstanding",
              st.reads_over_open_writes, 0);
  if (st.reads_over_open_writes != 0)
    $display("first such load at cycle %0d", st.first_read_over_open_write);
endtask

// FETCHES PAST THE LAST ENTRY ANSWERED LATE
// A job of one add layer at entry h has RING_TAIL h + 3, so entries h + 1 and h + 2 are fetched ahead of the
// LAST entry, and the memory answers those two fetches 1,500 cycles late. Once the layer's last B response
// has returned, the job only waits for them, and an abort or a watchdog expiry in that wait must give the
// address of entry h + 1 in ERR_ADDR.
localparam int LATE_FETCH_DELAY = 1500;
localparam int LATE_FETCH_RING = 16;
localparam int LATE_FETCH_LATENCY = 20;
localparam int LATE_FETCH_WATCHDOG = 700;
localparam int ABORT_AFTER_B = 50;

task automatic late_fetch_job(layer_t layer, int code, string what);
  port_state st = port(0);
  int entry = ring_head[0];
  int next = (entry + 1) % ring_size[0];
  int tail = (entry + 3) % ring_size[0];
  expect_t expected = expect_order(code, entry_addr(0, next), 1'b1);
  outcome_t outcome;
  longint start;
  longint stop = -1;

  st.fixed_mode(LATE_FETCH_LATENCY);
  st.read_delay = LATE_FETCH_DELAY;
  st.delay_low = entry_addr(0, next);
  st.delay_high = entry_addr(0, (entry + 2) % ring_size[0]) + 255;
  layer.last = 1'b1;
  put_layer(0, entry, layer);
  put_layer(0, next, layer);
  put_layer(0, (entry + 2) % ring_size[0], layer);
  if (code == ERR_WATCHDOG) reg_write(0, REG_WATCHDOG, LATE_FETCH_WATCHDOG);
  start_job(0, tail);
  start = cycle;

  // the layer's last B response, then the wait for the late fetches
  while ((st.last_b_cycle < 0 || cycle < st.last_b_cycle + ABORT_AFTER_B) &&
         irq_rise_cycle[0] <= doorbell_cycle[0] && cycle - start < ORDER_TIMEOUT)
    @(posedge clk);
  $display("ORDER %s: last B at cycle %0d, %0d reads open %0d cycles later", what, st.last_b_cycle,
           st.reads_outstanding, cycle - st.last_b_cycle);
  if (irq_rise_cycle[0] > doorbell_cycle[0])
    fail($sformatf("%s: the job ended before the fetches past LAST returned", what));
  else if (st.reads_outstanding != 2)
    fail($sformatf(
         "%s: %0d reads open after the last B response, expected the 2 late fetches",
         what,
         st.reads_outstanding
         ));
  if (code == ERR_ABORTED) begin
    reg_write(0, REG_ABORT, 1);
    stop = last_write_cycle(0) + 1;
  end
  wait_job(0, expected, outcome, what);
  if (code == ERR_WATCHDOG) begin
    stop = st.last_b_cycle + LATE_FETCH_WATCHDOG;
    reg_write(0, REG_WATCHDOG, 0);
  end
  $display("ORDER %s: ERR_ADDR 0x%0h, entry %0d at 0x%0h, FAILED %0d cycles after the last B",
           what, outcome.err_addr, next, entry_addr(0, next), outcome.end_cycle - st.last_b_cycle);
  if (outcome.end_cycle - stop > LATE_FETCH_LATENCY + LATE_FETCH_DELAY + 786)
    fail($sformatf(
         "%s: FAILED %0d cycles after the abort or expiry, above L + 786",
         what,
         outcome.end_cycle - stop
         ));
  st.fixed_mode(LATE_FETCH_LATENCY);
endtask

task automatic test_err_addr_after_last();
  layer_t   layer = layout::conv_layer(2, 4, 16, 16, 1, 1, 0);
  layer_t   loader = carrier_layer();
  outcome_t outcome;

  setup_ring(0, region_base(0), LATE_FETCH_RING);
  port(0).fixed_mode(LATE_FETCH_LATENCY);
  layer.layer_type = TYPE_ADD;
  place_layer(0, layer, place_default());

  // operands made resident by a job of their own, the output stored by the layer
  loader.xfer = layer.xfer;
  loader.xfer[3] = '0;
  run_layer(0, loader, "operand load", outcome);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;

  late_fetch_job(layer, ERR_ABORTED, "abort while fetches past LAST are late");
  late_fetch_job(layer, ERR_WATCHDOG, "watchdog while fetches past LAST are late");
endtask

// ABORT BEHIND A MEMORY OF LONG LATENCY
// Any latency is legal AXI, so the drain must take no more than L + 786 cycles at a read latency L of 2,500.
localparam int LONG_READ_LATENCY = 2500;
localparam int LONG_LOAD_BYTES = 4096;

task automatic test_axi_long_latency_abort();
  port_state st = port(0);
  layer_t layer = carrier_layer();
  longint unsigned source = ext_alloc(0, LONG_LOAD_BYTES, 1'b0);
  expect_t expected;
  outcome_t outcome;
  longint start;
  longint abort_cycle;
  longint reads_before = st.reads_done;
  int accepted = 0;

  put_random(source, LONG_LOAD_BYTES);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, source, 0, LONG_LOAD_BYTES);
  st.fixed_mode(LONG_READ_LATENCY);
  st.b_latency = 20;
  layer.last   = 1'b1;
  put_layer(0, ring_head[0], layer);
  expected = expect_order(ERR_ABORTED, entry_addr(0, ring_head[0]), 1'b1);
  expected.timeout = 4 * LONG_READ_LATENCY + ORDER_TIMEOUT;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  start = cycle;

  // three load bursts accepted
  while (accepted < 3 && cycle - start < 4 * LONG_READ_LATENCY) begin
    @(posedge clk);
    accepted = 0;
    foreach (st.ar_log[i])
    if (st.ar_log[i] >= source && st.ar_log[i] < source + LONG_LOAD_BYTES) accepted++;
  end
  if (accepted < 3) fail($sformatf("only %0d load bursts accepted before the abort", accepted));
  reg_write(0, REG_ABORT, 1);
  abort_cycle = last_write_cycle(0) + 1;
  $display("ORDER abort behind a %0d-cycle memory: ABORT written at cycle %0d, %0d reads open",
           LONG_READ_LATENCY, abort_cycle - 1, st.reads_outstanding);
  wait_job(0, expected, outcome, "abort behind a long read latency");

  $display("ORDER abort behind a %0d-cycle memory: FAILED %0d cycles after the write, limit %0d",
           LONG_READ_LATENCY, outcome.end_cycle - abort_cycle, LONG_READ_LATENCY + 786);
  if (outcome.end_cycle - abort_cycle > LONG_READ_LATENCY + 786)
    fail($sformatf(
         "abort behind a long read latency: FAILED %0d cycles after the write, above L + 786",
         outcome.end_cycle - abort_cycle
         ));
  check_value("abort behind a long read latency: read bursts completed against accepted",
              st.reads_done - reads_before, st.ar_log.size());
  st.fixed_mode(300);
endtask

function automatic bit axi_order_test(string name);
  case (name)
    "top_axi_aw_after_w", "top_axi_slow_responses", "top_axi_drain_youngest_first",
        "top_err_addr_after_last", "top_axi_long_latency_abort":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_axi_order_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  case (name)
    "top_axi_aw_after_w": test_axi_aw_after_w();
    "top_axi_slow_responses": begin
      test_axi_slow_read_error();
      test_axi_late_b_fence();
    end
    "top_err_addr_after_last": test_err_addr_after_last();
    "top_axi_long_latency_abort": test_axi_long_latency_abort();
    default: test_axi_drain_youngest_first();
  endcase
endtask
