// REGISTER MAP
typedef struct {
  logic [11:0] offset;
  logic [31:0] reset_value;
  logic [31:0] write_mask;   // bits that read back what was written
} reg_info_t;

function automatic bit reg_lookup(int inst, logic [11:0] offset, output reg_info_t info);
  info.offset = offset;
  info.write_mask = 0;
  case (offset)
    REG_ID: info.reset_value = 32'h0100_0000 | (inst + 1);
    REG_STATUS: info.reset_value = STATUS_INIT_DONE;
    REG_ABORT, REG_RING_HEAD, REG_ERR_CODE, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_FAULT_STATUS,
      REG_IRQ_STATUS, REG_SPAD_CE_COUNT, REG_ACC_CE_COUNT, REG_JOB_CYCLES_LO, REG_JOB_CYCLES_HI,
      REG_SKIP_ACT_LO, REG_SKIP_ACT_HI, REG_SKIP_WGT_LO, REG_SKIP_WGT_HI, REG_TILES_MODE_A, REG_TILES_MODE_W,
      REG_TILES_MERGED, REG_TILES_HIGH_FIRST, REG_GROUPS_DROPPED, REG_MONITOR_ZEROS_ACT, REG_MONITOR_ZEROS_WGT,
      REG_MONITOR_ESTIMATE_A, REG_MONITOR_ESTIMATE_W, REG_MONITOR_SUPER_TILE:
    info.reset_value = 0;
    REG_RING_BASE_LO: begin
      info.reset_value = 0;
      info.write_mask  = 32'hFFFF_FF00;
    end
    REG_RING_BASE_HI: begin
      info.reset_value = 0;
      info.write_mask  = 32'h0000_00FF;
    end
    REG_RING_SIZE, REG_RING_TAIL: begin
      info.reset_value = 0;
      info.write_mask  = 32'h0000_FFFF;
    end
    REG_IRQ_ENABLE: begin
      info.reset_value = 0;
      info.write_mask  = 32'h0000_000F;
    end
    REG_WATCHDOG: begin
      info.reset_value = 0;
      info.write_mask  = 32'hFFFF_FFFF;
    end
    REG_SCRUB_CONTROL: begin
      info.reset_value = 1;
      info.write_mask  = 32'h0000_0001;
    end
    REG_SCRUB_INTERVAL: begin
      info.reset_value = 256;
      info.write_mask  = 32'h0000_FFFF;
    end
    REG_MONITOR_MARGIN: begin
      info.reset_value = 8;
      info.write_mask  = 32'h0000_00FF;
    end
    REG_MONITOR_THRESHOLD: begin
      info.reset_value = 64;
      info.write_mask  = 32'h0000_FFFF;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

task automatic check_reset_values(int inst);
  for (int offset = 0; offset < 4096; offset += 4) begin
    reg_info_t info;
    logic [31:0] data;
    logic [1:0] resp;
    bit mapped = reg_lookup(inst, offset[11:0], info);

    reg_read_resp(inst, offset[11:0], data, resp);
    if (mapped) begin
      if (resp !== 2'b00)
        fail($sformatf("instance %0d: read of 0x%03h answered %0d", inst + 1, offset, resp));
      if (data !== info.reset_value)
        fail($sformatf(
             "instance %0d: 0x%03h resets to 0x%08h, expected 0x%08h",
             inst + 1,
             offset,
             data,
             info.reset_value
             ));
    end else begin
      if (resp !== 2'b10)
        fail($sformatf(
             "instance %0d: unmapped read of 0x%03h answered %0d, expected SLVERR",
             inst + 1,
             offset,
             resp
             ));
      if (data !== 0)
        fail($sformatf("instance %0d: unmapped 0x%03h reads 0x%08h", inst + 1, offset, data));
    end
  end
endtask

task automatic test_regs_reset();
  logic [31:0] data;
  logic [1:0] resp;
  logic [11:0] read_only[$] = '{
      REG_ID,
      REG_STATUS,
      REG_RING_HEAD,
      REG_ERR_CODE,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_JOB_CYCLES_LO,
      REG_JOB_CYCLES_HI,
      REG_SKIP_ACT_LO,
      REG_SKIP_WGT_LO,
      REG_TILES_MODE_A,
      REG_TILES_MERGED,
      REG_GROUPS_DROPPED,
      REG_MONITOR_ZEROS_ACT,
      REG_MONITOR_ESTIMATE_W,
      REG_MONITOR_SUPER_TILE
  };
  logic [11:0] read_write[$] = '{
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_IRQ_ENABLE,
      REG_WATCHDOG,
      REG_SCRUB_CONTROL,
      REG_SCRUB_INTERVAL,
      REG_MONITOR_MARGIN,
      REG_MONITOR_THRESHOLD
  };

  for (int inst = 0; inst < INSTANCES; inst++) begin
    // reset values and unmapped offsets
    check_reset_values(inst);

    // read-write fields
    foreach (read_write[i]) begin
      reg_info_t info;

      void'(reg_lookup(inst, read_write[i], info));
      reg_write(inst, read_write[i], 32'hFFFF_FFFF);
      reg_expect(inst, read_write[i], info.write_mask);
      reg_write(inst, read_write[i], 32'h0000_0000);
      reg_expect(inst, read_write[i], 0);
      reg_write(inst, read_write[i], 32'hA5C3_96F0);
      reg_expect(inst, read_write[i], 32'hA5C3_96F0 & info.write_mask);
      reg_write(inst, read_write[i], info.reset_value);
    end

    // byte lanes and ignored address bits
    reg_write(inst, REG_WATCHDOG, 32'h1122_3344);
    reg_write_resp(inst, REG_WATCHDOG, 32'hAABB_CCDD, 4'b1010, resp);
    reg_expect(inst, REG_WATCHDOG, 32'hAA22_CC44);
    reg_write_resp(inst, REG_WATCHDOG | 12'h3, 32'h0000_0055, 4'b0001, resp);
    reg_expect(inst, REG_WATCHDOG | 12'h2, 32'hAA22_CC55);
    reg_expect(inst, REG_ID | 12'h1, 32'h0100_0000 | (inst + 1));
    reg_write(inst, REG_WATCHDOG, 0);

    // writes to read-only, unmapped and write-only offsets
    foreach (read_only[i]) begin
      reg_info_t info;

      void'(reg_lookup(inst, read_only[i], info));
      reg_write(inst, read_only[i], 32'hFFFF_FFFF);
      reg_expect(inst, read_only[i], info.reset_value);
    end
    reg_write_resp(inst, 12'h0E0, 32'hFFFF_FFFF, 4'hF, resp);
    check_value($sformatf("instance %0d: unmapped write response", inst + 1), resp, 2'b10);
    reg_write_resp(inst, 12'hFFC, 32'hFFFF_FFFF, 4'hF, resp);
    check_value($sformatf("instance %0d: unmapped write response", inst + 1), resp, 2'b10);
    foreach (read_write[i]) begin
      reg_info_t info;

      void'(reg_lookup(inst, read_write[i], info));
      reg_expect(inst, read_write[i], info.reset_value);
    end
    reg_write(inst, REG_ABORT, 1);
    reg_expect(inst, REG_ABORT, 0);
    reg_expect(inst, REG_STATUS, STATUS_INIT_DONE);
    reg_expect(inst, REG_IRQ_STATUS, 0);

    // read-clear counters
    reg_write(inst, REG_SPAD_CE_COUNT, 32'hFFFF_FFFF);
    reg_expect(inst, REG_SPAD_CE_COUNT, 0);
    reg_write_resp(inst, REG_ACC_CE_COUNT, 32'h1, 4'h0, resp);
    reg_expect(inst, REG_ACC_CE_COUNT, 0);

    // an ignored doorbell stores the tail and raises DOORBELL_IGNORED
    reg_write(inst, REG_RING_TAIL, 32'h0001_1234);
    reg_expect(inst, REG_RING_TAIL, 32'h1234);
    reg_write_resp(inst, REG_RING_TAIL, 32'h0000_5600, 4'b0010, resp);
    reg_expect(inst, REG_RING_TAIL, 32'h5634);
    reg_expect(inst, REG_STATUS, STATUS_INIT_DONE);
    reg_expect(inst, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
    if (irq[inst] !== 1'b0)
      fail($sformatf("instance %0d: irq high with IRQ_ENABLE clear", inst + 1));
    reg_write(inst, REG_IRQ_ENABLE, IRQ_DOORBELL_IGNORED);
    repeat (2) @(posedge clk);
    if (irq[inst] !== 1'b1)
      fail($sformatf("instance %0d: irq low with DOORBELL_IGNORED enabled", inst + 1));
    reg_write(inst, REG_IRQ_STATUS, IRQ_DONE | IRQ_FAILED | IRQ_FAULT);
    reg_expect(inst, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
    reg_write(inst, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
    reg_expect(inst, REG_IRQ_STATUS, 0);
    repeat (2) @(posedge clk);
    if (irq[inst] !== 1'b0) fail($sformatf("instance %0d: irq high after W1C", inst + 1));
    reg_write(inst, REG_IRQ_ENABLE, 0);
    if (fault[inst] !== 1'b0) fail($sformatf("instance %0d: fault high", inst + 1));

    // 64-bit counters read as pairs
    reg_expect(inst, REG_JOB_CYCLES_HI, 0);
    reg_read(inst, REG_JOB_CYCLES_LO, data);
    reg_expect(inst, REG_JOB_CYCLES_HI, 0);
  end
endtask

// Presents a doorbell and a read in the first cycle after reset, then starts a job before INIT_DONE.
task automatic test_regs_first_cycle();
  bit accepted;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [31:0] read_data;
  logic [31:0] status;
  longint reset_exit;
  layer_t layer;
  outcome_t outcome;
  port_state st = port(0);

  @(posedge clk);
  rst_n[0] <= 1'b0;
  repeat (8) @(posedge clk);
  fork
    rst_n[0] <= 1'b1;
    g_inst[0].u_host.access_at_reset_exit(REG_RING_TAIL, 32'h1, REG_ID, accepted, write_resp,
                                          read_data, read_resp);
  join
  reset_exit = g_inst[0].u_host.last_read_cycle - 1;
  jnp_dpi_spad_clear(0);
  irq_rise_cycle[0] = -1;
  ring_head[0] = 0;
  if (!accepted) fail("AXI4-Lite write and read not all accepted in the first cycle after reset");
  check_value("first-cycle write response", write_resp, 2'b00);
  check_value("first-cycle read response", read_resp, 2'b00);
  check_value("first-cycle ID read", read_data, 32'h0100_0001);

  // the doorbell met RING_SIZE 0
  reg_expect(0, REG_RING_TAIL, 1);
  reg_expect(0, REG_STATUS, 0);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);

  // a job rung before INIT_DONE waits for it; the ring sits at its reset base 0
  setup_ring(0, 0, 4);
  layer = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  place_layer(0, layer, place_default());
  put_layer(0, 0, layer);
  st.measure_low = 0;
  st.measure_high = 64'hFF_FFFF_FFFF;
  st.measure_first_ar = -1;
  start_job(0, 1);
  reg_read(0, REG_STATUS, status);
  if (cycle - reset_exit >= SPAD_INIT_CYCLES)
    fail("setup took longer than the scratchpad initialization");
  check_value("STATE after an early doorbell", status[1:0], STATE_BUSY);
  check_value("INIT_DONE after an early doorbell", status[2], 0);
  wait_job(0, expect_model(), outcome, "early job");
  if (st.measure_first_ar >= 0 && st.measure_first_ar - reset_exit < SPAD_INIT_CYCLES)
    fail($sformatf(
         "first descriptor fetch %0d cycles after reset, before INIT_DONE",
         st.measure_first_ar - reset_exit
         ));
  st.measure_high = 0;
endtask
