// AUTOMATIC SLICE ORDER IN MODE W
// A 3x3 INT8 ReLU layer of 32 to 32 channels with dense activations and half its weight slices zero. It
// holds its weights (64 * W * K = 1152), as the review's 64 to 64 layer does (2304), so the monitor weighs
// mode W by the same rule. Super-tile 0 runs mode A in merged order and the estimates of every block move
// the layer to mode W, which the order rule must keep merged. Forced mode A on the same data shows that the
// order rule does take high-first order for these super-tiles in mode A. +review_channels=64 runs the
// review's own channel count.
task automatic test_review_high_first_w();
  int channels = 32;
  layer_t layer;
  place_t place = place_default();
  mode_counts_t counts;
  int blocks;

  void'($value$plusargs("review_channels=%d", channels));
  layer = layout::conv_layer(16, 16, channels, channels, 3, 1, 1);
  cycle_limit = 1_000_000;
  layer.relu_en = 1'b1;
  layer.bias_en = 1'b1;
  layer.spec_en = 1'b1;
  check_value("review layer holds its weights", 64 * channel_words(layer.in_c, layer.wgt_prec
              ) * 9 <= 4096, 1);
  port(0).random_mode();
  place.act_style = STYLE_DENSE;
  place.wgt_style = STYLE_HALF_ZERO;
  load_operands(0, layer, place);
  port(0).fixed_mode(20);

  // automatic mode and order
  compute_mode_layer(0, with_modes(layer, SKIP_MODE_AUTO, ORDER_AUTO), "review case, auto", counts);
  blocks = pixel_blocks(layer, counts);
  check_value("review case, auto: pixel blocks", blocks, 4);
  check_value("review case, auto: TILES_MODE_A", counts.mode_a, block_tiles_a(layer));
  check_value("review case, auto: TILES_MODE_W", counts.mode_w, (blocks - 1) * block_tiles_w(layer
              ));
  check_value("review case, auto: TILES_HIGH_FIRST", counts.high_first, 0);
  check_value("review case, auto: GROUPS_DROPPED", counts.dropped, 0);

  // forced mode W, automatic order
  compute_mode_layer(0, with_modes(layer, SKIP_MODE_W, ORDER_AUTO), "review case, mode W", counts);
  check_value("review case, mode W: TILES_MODE_W", counts.mode_w, blocks * block_tiles_w(layer));
  check_value("review case, mode W: TILES_HIGH_FIRST", counts.high_first, 0);

  // forced mode A, automatic order
  compute_mode_layer(0, with_modes(layer, SKIP_MODE_A, ORDER_AUTO), "review case, mode A", counts);
  check_value("review case, mode A: TILES_MERGED", counts.merged, block_tiles_a(layer));
  check_value("review case, mode A: TILES_HIGH_FIRST", counts.high_first,
              (blocks - 1) * block_tiles_a(layer));
endtask

// DEPTHWISE STRIDE 2 WITH ODD PADDING
// Each axis is padded by one on a single side, the top rows and the right columns, so the windows start on
// odd input rows and even input columns. The rate is reported only.
task automatic test_review_depthwise_stride2();
  layer_t layer = layout::conv_layer(48, 48, 64, 64, 3, 2, 0);
  longint unsigned cycles;
  longint macs;

  cycle_limit = 1_000_000;
  layer.layer_type = TYPE_DEPTHWISE;
  layer.pad_top = 1;
  layer.pad_right = 1;
  layout::fix_out_shape(layer);
  check_value("depthwise stride 2: output rows", layer.out_h, 24);
  check_value("depthwise stride 2: output columns", layer.out_w, 24);
  macs = longint'(layer.out_h) * layer.out_w * layer.out_c * 9;
  layer.act_base = 19'h00000;
  layer.wgt_base = 19'h24000;
  layer.quant_base = 19'h25000;
  layer.out_base = 19'h26000;
  port(0).random_mode();
  perf_load(layer, STYLE_RANDOM, 1'b1);
  port(0).fixed_mode(20);
  perf_compute(layer, "depthwise 3x3 stride 2 compute", cycles);
  $display("PERF depthwise3x3_stride2_48x48x64_mac_utilization: %0.3f%% (%0d cycles, no target)",
           100.0 * real'(macs) / (512.0 * real'(cycles)), cycles);
endtask

// SCRUBBER DOUBLE-BIT ERROR IN A BANK UNDER ARRAY READS
// Every 64th word of the bank that holds the first activation word is damaged once the array runs, outside
// the layer's regions. A scrubber inside those regions then needs up to about 4,400 reads to reach the first
// damaged word, which the layer's 18,000 cycles allow at about one scrub read a cycle. The damaged words are
// written back whole afterwards, because the scrubber would keep reporting them.
function automatic int spad_bank(int word);
  return (word ^ (word >> 4) ^ (word >> 8) ^ (word >> 12)) & 15;
endfunction

task automatic test_review_scrub_busy_bank();
  layer_t layer = with_modes(
      layout::conv_layer(16, 16, 64, 64, 3, 1, 1), SKIP_MODE_A, ORDER_MERGED
  );
  place_t place = place_default();
  expect_t expected;
  outcome_t outcome;
  logic [31:0] tiles = 0;
  logic [127:0] saved[int];
  int bank;
  int region_end;
  int found;

  cycle_limit = 1_000_000;
  port(0).random_mode();
  load_operands(0, layer, place);
  region_end = (layer.out_base + 16 * out_words(layer)) / 16;
  bank = spad_bank(layer.act_base / 16);

  reg_write(0, REG_SCRUB_INTERVAL, 1);
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  expected = expect_error(ERR_SPAD_DED, 0, 1'b0);
  expected.detect_cycle = DETECT_FAULT;
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  while (tiles == 0 && irq_rise_cycle[0] <= doorbell_cycle[0]) reg_read(0, REG_TILES_MODE_A, tiles);
  if (tiles == 0) fail("scrubber under array reads: the job ended before its first tile");
  for (int word = 0; word < SPAD_WORDS; word++) begin
    if (word < region_end || word % 64 >= 16 || spad_bank(word) != bank) continue;
    spad_backdoor_read(0, word, saved[word]);
    spad_backdoor_flip(0, word, 7);
    spad_backdoor_flip(0, word, 131);
  end
  $display("REVIEW scrubber: %0d words of bank %0d damaged at cycle %0d, %0d tiles started",
           saved.num(), bank, cycle - doorbell_cycle[0], tiles);
  wait_job(0, expected, outcome, "scrubber double-bit error under array reads");
  found = int'(outcome.err_addr / 16);
  $display("REVIEW scrubber: word %0d of bank %0d reported %0d cycles after the doorbell", found,
           spad_bank(found), fault_rise_cycle[0] - doorbell_cycle[0]);
  if (!saved.exists(found))
    fail($sformatf("ERR_ADDR 0x%0h is not a damaged word of bank %0d", outcome.err_addr, bank));
  reg_expect(0, REG_FAULT_STATUS, FAULT_SPAD_DED, FAULT_SPAD_DED);

  // repair
  reg_write(0, REG_SCRUB_CONTROL, 0);
  foreach (saved[word]) spad_backdoor_write(0, word, saved[word]);
  reg_write(0, REG_FAULT_STATUS, '1);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);
  reg_write(0, REG_SCRUB_INTERVAL, 256);
  reg_write(0, REG_SCRUB_CONTROL, 1);
  clean_job(0, "clean job after the scrubber under array reads");
  reg_expect(0, REG_FAULT_STATUS, 0);
endtask

// RESET IN MID-TRAFFIC, THEN AN ACCESS IN ITS FIRST CYCLE
// The register write and read meet the first cycle after a reset that abandoned reads in flight. WATCHDOG
// is written because its reset value is known and a job does not change it.
localparam logic [31:0] REVIEW_WATCHDOG = 32'h0001_2345;

task automatic test_review_reset_first_access();
  layer_t layer = layout::conv_layer(16, 16, 32, 32, 3, 1, 1);
  port_state st = port(0);
  outcome_t outcome;
  bit accepted;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] read_data;
  longint start;

  st.fixed_mode(300);
  place_layer(0, layer, place_default());
  layer.last = 1'b1;
  put_layer(0, ring_head[0], layer);
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  start = cycle;
  while (st.reads_outstanding < 3 && cycle - start < 5000) @(posedge clk);
  if (st.reads_outstanding < 3) fail("fewer than three reads outstanding before the reset");

  @(posedge clk);
  rst_n[0] <= 1'b0;
  repeat (10) @(posedge clk);
  fork
    rst_n[0] <= 1'b1;
    g_inst[0].u_host.access_at_reset_exit(REG_WATCHDOG, REVIEW_WATCHDOG, REG_ID, accepted,
                                          write_resp, read_data, read_resp);
  join
  jnp_dpi_spad_clear(0);
  irq_rise_cycle[0]   = -1;
  fault_rise_cycle[0] = -1;
  st.clear_job_state();
  ring_head[0] = 0;
  resync_memory(0);
  if (!accepted)
    fail("write and read not both accepted in the first cycle after a mid-traffic reset");
  check_value("first-cycle write response after a mid-traffic reset", write_resp, 2'b00);
  check_value("first-cycle read response after a mid-traffic reset", read_resp, 2'b00);
  check_value("first-cycle ID read after a mid-traffic reset", read_data, 32'h0100_0001);

  setup_ring(0, region_base(0), 8);
  wait_init_done(0);
  reg_expect(0, REG_WATCHDOG, REVIEW_WATCHDOG);
  reg_write(0, REG_WATCHDOG, 0);
  check_reset_values(0);
  port(0).random_mode();
  layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  run_layer(0, layer, "clean job after a mid-traffic reset", outcome);
endtask
