// W BEATS AND SCRATCHPAD READS OF INSTANCE 0
longint store_beats;
longint store_first_aw;
longint store_last_w;
longint bus_errors;
longint bad_reads;
longint bad_first_cycle;
int     bad_first_word;
bit     bad_word        [int];

always @(posedge clk) begin
  if (g_inst[0].m_axi_awvalid && g_inst[0].m_axi_awready && store_first_aw < 0)
    store_first_aw <= cycle;
  if (g_inst[0].m_axi_wvalid && g_inst[0].m_axi_wready && g_inst[0].m_axi_wstrb != '0) begin
    store_beats  <= store_beats + 1;
    store_last_w <= cycle;
  end
  if (g_inst[0].m_axi_rvalid && g_inst[0].m_axi_rready && g_inst[0].m_axi_rresp != 2'b00)
    bus_errors <= bus_errors + 1;
  if (g_inst[0].m_axi_bvalid && g_inst[0].m_axi_bready && g_inst[0].m_axi_bresp != 2'b00)
    bus_errors <= bus_errors + 1;
end

// Reads of damaged words by the two store read ports. Of the words read in the first cycle that finds
// any, the one in the lowest bank is reported.
function automatic void note_bad_read(int word);
  if (!bad_word.exists(word)) return;
  bad_reads++;
  if (bad_first_cycle < 0 || bad_first_cycle == cycle) begin
    if (bad_first_cycle < 0 || jnp_pkg::spad_bank(
            15'(word)
        ) < jnp_pkg::spad_bank(
            15'(bad_first_word)
        ))
      bad_first_word = word;
    bad_first_cycle = cycle;
  end
endfunction

always @(posedge clk) begin
  if (g_inst[0].u_dut.spad_dma_rd_if.req_valid && g_inst[0].u_dut.spad_dma_rd_if.req_ready)
    note_bad_read(int'(g_inst[0].u_dut.spad_dma_rd_if.req_addr));
  if (g_inst[0].u_dut.spad_dma_rd1_if.req_valid && g_inst[0].u_dut.spad_dma_rd1_if.req_ready)
    note_bad_read(int'(g_inst[0].u_dut.spad_dma_rd1_if.req_addr));
end

function automatic void data_path_reset();
  store_beats = 0;
  store_first_aw = -1;
  store_last_w = -1;
  bus_errors = 0;
  bad_reads = 0;
  bad_first_cycle = -1;
  bad_first_word = -1;
endfunction

// DMA STORE BANDWIDTH
// A contiguous load fills the scratchpad, and a second job stores it back from the first AW to the last W beat.
task automatic test_perf_dma_store();
  localparam int BYTES = 393216;
  layer_t layer = carrier_layer();
  outcome_t outcome;
  port_state st = port(0);
  longint unsigned source;
  longint unsigned target;
  real bandwidth;

  st.fixed_mode(300);
  source = ext_alloc(0, BYTES, 1'b0);
  target = ext_alloc(0, BYTES, 1'b0);
  put_random(source, BYTES);
  layer.xfer[0] = layout::contiguous_xfer(1'b0, source, 0, BYTES);
  run_layer(0, layer, "store source load", outcome);

  layer = carrier_layer();
  layer.xfer[3] = layout::contiguous_xfer(1'b1, target, 0, BYTES);
  data_path_reset();
  run_layer(0, layer, "long contiguous store", outcome);
  check_value("strobed W beats of the long store", store_beats, BYTES / 32);
  bandwidth = 32.0 * real'(store_beats) / real'(store_last_w - store_first_aw + 1) * 0.4;
  $display("PERF dma_store_bandwidth: %0.3f GB/s (reported only, %0d beats in %0d cycles)",
           bandwidth, store_beats, store_last_w - store_first_aw + 1);
endtask

// FETCH GAPS OF A RING OF SHORT LAYERS
// For every pair of consecutive layers, the cycles from the end of one compute to the start of the next,
// and the part of them in which the next descriptor had not yet reached the layer pipeline.
int     gap_layers;
int     gap_takes;
int     gap_done_count;
longint gap_compute;
longint gap_fetch;
longint gap_max;
longint gap_now;
bit     gap_idle;

always @(posedge clk) begin
  if (g_inst[0].u_dut.u_cmd.desc_take) gap_takes <= gap_takes + 1;
  if (g_inst[0].u_dut.ctl_if.done) begin
    gap_done_count <= gap_done_count + 1;
    gap_idle <= 1'b1;
    gap_now <= 0;
  end else if (g_inst[0].u_dut.ctl_if.start) begin
    if (gap_idle) begin
      gap_compute <= gap_compute + gap_now;
      if (gap_now > gap_max) gap_max <= gap_now;
    end
    gap_idle <= 1'b0;
  end else if (gap_idle && gap_done_count < gap_layers && g_inst[0].u_dut.job_if.busy) begin
    gap_now <= gap_now + 1;
    if (gap_takes <= gap_done_count) gap_fetch <= gap_fetch + 1;
  end
end

task automatic test_ring_gap();
  localparam int LAYERS = 24;
  layer_t layer = layout::conv_layer(8, 8, 16, 16, 1, 1, 0);
  expect_t expected = expect_model();
  outcome_t outcome;
  place_t place = place_default();
  int head;

  port(0).fixed_mode(300);
  setup_ring(0, region_base(0), 32);
  place_layer(0, layer, place);
  layer.xfer = '0;
  head = ring_head[0];
  for (int n = 0; n < LAYERS; n++) begin
    layer.last = n == LAYERS - 1;
    put_layer(0, (head + n) % ring_size[0], layer);
  end
  gap_layers = LAYERS;
  gap_takes = 0;
  gap_done_count = 0;
  gap_compute = 0;
  gap_fetch = 0;
  gap_max = 0;
  gap_idle = 1'b0;
  run_job(0, (head + LAYERS) % ring_size[0], expected, outcome, "ring of short layers");
  check_value("layers computed", gap_done_count, LAYERS);
  $display("PERF ring_gap_compute: %0d cycles between %0d computes, %0d at most, job %0d cycles",
           gap_compute, LAYERS, gap_max, outcome.job_cycles);
  $display("PERF ring_gap_fetch: %0d cycles waiting for a descriptor", gap_fetch);
  if (gap_fetch != 0) fail($sformatf("%0d compute cycles lost to descriptor fetches", gap_fetch));
endtask

// ERRORS IN THE DRAIN
// Every failing R beat or B response after the first counts in ERR_CODE.LATER.
task automatic test_err_drain_count(bit store);
  layer_t layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);
  expect_t expected = expect_error(store ? ERR_AXI_WRITE : ERR_AXI_READ, 0, 1'b0);
  outcome_t outcome;
  port_state st = port(0);
  longint unsigned low;
  string what = store ? "store errors in the drain" : "load errors in the drain";

  st.fixed_mode(300);
  place_layer(0, layer, place_default());
  if (store) low = (layer.xfer[3].ext_addr + 600) & ~longint'(31);
  else low = (layer.xfer[1].ext_addr + 2048) & ~longint'(31);
  windows.push_back('{low: low[39:0], high: 40'(low + (store ? 1200 : 300)), resp: 2'b10});
  expected.detect_cycle = DETECT_AXI;
  data_path_reset();
  run_layer_expect(0, layer, expected, what, outcome);
  windows.delete();
  check_value({what, ": ERR_ADDR against the first failing burst"}, outcome.err_addr,
              st.first_error_addr);
  $display("%s: %0d failing responses, ERR_CODE.LATER %0d", what, bus_errors, outcome.later);
  if (bus_errors < 2) fail($sformatf("%s: only %0d failing responses", what, bus_errors));
  check_value({what, ": ERR_CODE.LATER"}, outcome.later, bus_errors - 1);
  clean_job(0, {"clean job after ", what});
endtask

// Damaged words read by both store ports in one cycle give one report, and the rest count in LATER.
task automatic test_err_spad_extra();
  localparam int WORDS = 24;
  layer_t layer = carrier_layer();
  expect_t expected;
  outcome_t outcome;
  longint unsigned target;
  int first;

  port(0).fixed_mode(300);
  reg_write(0, REG_SCRUB_CONTROL, 0);
  target = ext_alloc(0, 4096, 1'b0);
  first  = 1024;
  bad_word.delete();
  for (int w = first; w < first + WORDS; w++) begin
    spad_backdoor_flip(0, w, 7);
    spad_backdoor_flip(0, w, 90);
    bad_word[w] = 1'b1;
  end
  layer.xfer[3] = layout::contiguous_xfer(1'b1, target, 16 * first, 16 * WORDS);
  expected = expect_error(ERR_SPAD_DED, 0, 1'b0);
  expected.detect_cycle = DETECT_FAULT;
  data_path_reset();
  run_layer_expect(0, layer, expected, "store of damaged words", outcome);
  bad_word.delete();
  $display("store of damaged words: %0d read, ERR_CODE.LATER %0d", bad_reads, outcome.later);
  if (bad_reads < 2) fail($sformatf("only %0d damaged words read", bad_reads));
  check_value("store of damaged words: ERR_ADDR", outcome.err_addr, 16 * bad_first_word);
  check_value("store of damaged words: ERR_CODE.LATER", outcome.later, bad_reads - 1);
  reg_write(0, REG_FAULT_STATUS, FAULT_SPAD_DED);
  reg_write(0, REG_IRQ_STATUS, IRQ_FAULT);
  for (int w = first; w < first + WORDS; w++) spad_backdoor_write(0, w, '0);
  reg_write(0, REG_SCRUB_CONTROL, 1);
  clean_job(0, "clean job after damaged words");
endtask

// DISPATCH
function automatic bit data_path_test(string name);
  case (name)
    "top_perf_dma_store", "top_ring_gap", "top_err_drain_load", "top_err_drain_store", "top_err_spad_extra":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_data_path_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  case (name)
    "top_perf_dma_store": test_perf_dma_store();
    "top_ring_gap": test_ring_gap();
    "top_err_drain_load": test_err_drain_count(1'b0);
    "top_err_drain_store": test_err_drain_count(1'b1);
    default: test_err_spad_extra();
  endcase
endtask
