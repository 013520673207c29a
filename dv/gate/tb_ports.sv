`timescale 1ns / 1ps

module tb_ports;
  import tb_pkg::*;
  import tb_mem_pkg::*;
  import tb_layer_pkg::*;

  import "DPI-C" function real tb_wall_seconds();
  import "DPI-C" function real tb_cpu_seconds();
  import "DPI-C" function int jnp_dpi_modes_check(
    input int inst,
    input int margin,
    input int threshold,
    input longint tiles_a,
    input longint tiles_w,
    input longint merged,
    input longint high_first,
    input longint skip_act,
    input longint skip_wgt,
    input longint zeros_act,
    input longint zeros_wgt,
    input longint estimate_a,
    input longint estimate_w,
    input longint super_tile,
    input longint dropped
  );
  import "DPI-C" function string jnp_dpi_modes_text();

  localparam int RESET_CYCLES = 4;
  localparam int INIT_LIMIT = 2_200;  // SPAD_INIT_CYCLES plus pipeline and margin
  localparam int JOB_LIMIT = 30_000;
  localparam int RING_ENTRIES = 8;
  localparam int JOB_TAIL = 1;
  localparam int FAILING_TAIL = 2;  // entries of the failing job
  localparam int SPAD_OFFSET = 'h10000;  // scratchpad regions of the failing job's second layer
  localparam int FAILED_LATENCY = 64;  // fixed memory latency of the failing job
  localparam int DRAIN_CYCLES = 786;  // detection to FAILED beyond the memory latency
  localparam int ISSUE_SLACK = 4;  // an AR already on its way when the error response arrives

  string test_name = "top_ports_conv";

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint cycle_limit = 60_000;
  int errors = 0;

  // CLOCK AND WATCHDOG
  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) $fatal(1, "watchdog: still running after %0d cycles", cycle);
  end

  // HOST SIDE
  logic [ 11:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 11:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  // MEMORY SIDE
  logic [  5:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  5:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  5:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  5:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic         irq;
  logic         fault;

  // The cell models update their flops in the same time step as the clock edge. The design is
  // clocked 0.2 ns after the testbench and its inputs arrive 0.5 ns after the testbench drives
  // them, so the testbench samples settled outputs and the design settled inputs, as in RTL.
  localparam time CLOCK_SKEW = 0.2ns;
  localparam time INPUT_DELAY = 0.5ns;

  wire         dut_clk;
  wire         dut_rst_n;
  wire [ 11:0] dut_awaddr;
  wire [  2:0] dut_awprot;
  wire         dut_awvalid;
  wire [ 31:0] dut_wdata;
  wire [  3:0] dut_wstrb;
  wire         dut_wvalid;
  wire         dut_bready;
  wire [ 11:0] dut_araddr;
  wire [  2:0] dut_arprot;
  wire         dut_arvalid;
  wire         dut_rready;
  wire         dut_m_awready;
  wire         dut_m_wready;
  wire [  5:0] dut_m_bid;
  wire [  1:0] dut_m_bresp;
  wire         dut_m_bvalid;
  wire         dut_m_arready;
  wire [  5:0] dut_m_rid;
  wire [255:0] dut_m_rdata;
  wire [  1:0] dut_m_rresp;
  wire         dut_m_rlast;
  wire         dut_m_rvalid;

  assign #CLOCK_SKEW dut_clk = clk;
  assign #INPUT_DELAY {dut_rst_n, dut_awaddr, dut_awprot, dut_awvalid, dut_wdata, dut_wstrb, dut_wvalid,
                       dut_bready, dut_araddr, dut_arprot, dut_arvalid, dut_rready} = {
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready
  };
  assign #INPUT_DELAY {dut_m_awready, dut_m_wready, dut_m_bid, dut_m_bresp, dut_m_bvalid, dut_m_arready,
                       dut_m_rid, dut_m_rdata, dut_m_rresp, dut_m_rlast, dut_m_rvalid} = {
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid
  };

  // DESIGN
  jnp_top u_dut (
      .clk           (dut_clk),
      .rst_n         (dut_rst_n),
      .s_axil_awaddr (dut_awaddr),
      .s_axil_awprot (dut_awprot),
      .s_axil_awvalid(dut_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (dut_wdata),
      .s_axil_wstrb  (dut_wstrb),
      .s_axil_wvalid (dut_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (dut_bready),
      .s_axil_araddr (dut_araddr),
      .s_axil_arprot (dut_arprot),
      .s_axil_arvalid(dut_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (dut_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (dut_m_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (dut_m_wready),
      .m_axi_bid     (dut_m_bid),
      .m_axi_bresp   (dut_m_bresp),
      .m_axi_bvalid  (dut_m_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (dut_m_arready),
      .m_axi_rid     (dut_m_rid),
      .m_axi_rdata   (dut_m_rdata),
      .m_axi_rresp   (dut_m_rresp),
      .m_axi_rlast   (dut_m_rlast),
      .m_axi_rvalid  (dut_m_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq),
      .fault         (fault)
  );

  // BUS MODELS
  tb_axil_host #(
      .HOST(0)
  ) u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  tb_axi_port #(
      .PORT(0)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // CONTROL OUTPUTS
  // The check runs through the whole job.
  tb_control_check #(
      .WIDTH(12)
  ) u_control (
      .clk(clk),
      .rst_n(dut_rst_n),
      .cycle(cycle),
      .control({
        irq,
        fault,
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_bready,
        m_axi_rready
      })
  );

  // INTERRUPT EDGE, FAILING READ BEATS AND FAULT
  // One process watches all three. Another process here would reseed the test's random stimulus.
  longint irq_rise_cycle = -1;
  int outstanding_at_irq = 0;
  logic irq_prev = 1'b0;
  int failing_responses = 0;  // R beats and B responses other than OKAY
  bit fault_seen = 1'b0;

  always @(posedge clk) begin
    irq_prev <= irq;
    if (rst_n && irq === 1'b1 && irq_prev !== 1'b1 && irq_rise_cycle < 0) begin
      irq_rise_cycle = cycle;
      outstanding_at_irq = u_mem.outstanding();
    end
    if (rst_n && m_axi_rvalid && m_axi_rready === 1'b1 && m_axi_rresp != 2'b00) failing_responses++;
    if (rst_n && m_axi_bvalid && m_axi_bready === 1'b1 && m_axi_bresp != 2'b00) failing_responses++;
    if (rst_n && fault === 1'b1) fault_seen = 1'b1;
  end

  // CHECKS
  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;

    u_host.reg_read(addr, data, resp);
    if (resp !== 2'b00) fail($sformatf("read 0x%03h answered %0d", addr, resp));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;

    read(addr, data);
    if (data !== expected)
      fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;

    u_host.reg_write(addr, data, 4'hF, resp);
    if (resp !== 2'b00) fail($sformatf("write 0x%03h answered %0d", addr, resp));
  endtask

  task automatic read_counter64(logic [11:0] low_addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;

    read(low_addr, low);
    read(low_addr + 12'h4, high);
    value = {high, low};
  endtask

  // Every beat that the design or the model stored must match byte for byte.
  function automatic void compare_memory();
    bit checked[longint unsigned];
    port_state st = port(0);
    int count = jnp_dpi_dirty_snapshot(0);
    int mismatches = 0;

    for (int k = 0; k < count; k++) checked[longint'(jnp_dpi_dirty_addr(k))>>5] = 1'b1;
    foreach (st.written[key]) checked[key] = 1'b1;
    if (count == 0) fail("the model stored nothing");
    foreach (checked[key]) begin
      bit [255:0] expected;
      bit [255:0] seen = memory::read_beat(key << 5);

      jnp_dpi_mem_read_beat(longint'(key << 5), expected);
      for (int b = 0; b < 32; b++) begin
        if (seen[8*b+:8] != expected[8*b+:8]) begin
          mismatches++;
          if (mismatches <= 8)
            fail($sformatf(
                 "memory byte 0x%0h is 0x%02h, expected 0x%02h",
                 (key << 5) + b,
                 seen[8*b+:8],
                 expected[8*b+:8]
                 ));
        end
      end
    end
    $display("OUTPUT %0d beats compared, %0d bytes differ", checked.num(), mismatches);
    if (mismatches) fail($sformatf("%0d stored bytes differ from the model", mismatches));
  endfunction

  // Skip, tile and monitor registers against the model's choices for the layer.
  task automatic check_mode_counters();
    logic [11:0] addresses[10] = '{
        REG_TILES_MODE_A,
        REG_TILES_MODE_W,
        REG_TILES_MERGED,
        REG_TILES_HIGH_FIRST,
        REG_MONITOR_ZEROS_ACT,
        REG_MONITOR_ZEROS_WGT,
        REG_MONITOR_ESTIMATE_A,
        REG_MONITOR_ESTIMATE_W,
        REG_MONITOR_SUPER_TILE,
        REG_GROUPS_DROPPED
    };
    logic [31:0] value[10];
    longint unsigned skip_act;
    longint unsigned skip_wgt;
    logic [31:0] margin;
    logic [31:0] threshold;
    int match;

    read(REG_MONITOR_MARGIN, margin);
    read(REG_MONITOR_THRESHOLD, threshold);
    read_counter64(REG_SKIP_ACT_LO, skip_act);
    read_counter64(REG_SKIP_WGT_LO, skip_wgt);
    foreach (addresses[i]) read(addresses[i], value[i]);
    match = jnp_dpi_modes_check(
        0,
        margin[7:0],
        threshold[15:0],
        value[0],
        value[1],
        value[2],
        value[3],
        skip_act,
        skip_wgt,
        value[4],
        value[5],
        value[6],
        value[7],
        value[8],
        value[9]
    );
    if (match <= 0)
      fail($sformatf(
           "tiles A %0d W %0d merged %0d high-first %0d, skipped %0d/%0d, monitor %0d/%0d/%0d/%0d/0x%0h, dropped %0d match no choice of the model, nearest %s",
           value[0],
           value[1],
           value[2],
           value[3],
           skip_act,
           skip_wgt,
           value[4],
           value[5],
           value[6],
           value[7],
           value[8],
           value[9],
           jnp_dpi_modes_text()
           ));
  endtask

  // JOB STEPS
  longint unsigned ring_base;
  longint doorbell_cycle;

  task automatic ring_doorbell(int tail);
    write(REG_RING_TAIL, tail);
    doorbell_cycle = u_host.last_write_cycle;
  endtask

  task automatic wait_interrupt();
    logic [31:0] status;

    while (irq_rise_cycle < 0) begin
      @(posedge clk);
      if (cycle - doorbell_cycle > JOB_LIMIT) begin
        read(REG_STATUS, status);
        $fatal(1, "no interrupt %0d cycles after the doorbell (STATUS 0x%0h)", JOB_LIMIT, status);
      end
    end
  endtask

  // JOB_CYCLES counts the cycles in which STATE reads BUSY.
  task automatic check_job_cycles(output longint unsigned job_cycles);
    read_counter64(REG_JOB_CYCLES_LO, job_cycles);
    if (job_cycles + 4 < longint'(irq_rise_cycle - doorbell_cycle) ||
        job_cycles > longint'(irq_rise_cycle - doorbell_cycle) + 4)
      fail($sformatf(
           "JOB_CYCLES %0d, interrupt %0d cycles after the doorbell",
           job_cycles,
           irq_rise_cycle - doorbell_cycle
           ));
  endtask

  // Only entries from the head up to the tail, in ring order, may be fetched.
  function automatic void check_ring_fetches(int head, int tail);
    port_state st = port(0);

    foreach (st.ar_log[i]) begin
      longint unsigned offset;
      int entry;

      offset = (longint'(st.ar_log[i]) - ring_base) & ADDR_MASK;
      entry  = int'(offset / 256);
      if (offset < 256 * RING_ENTRIES &&
          (entry - head + RING_ENTRIES) % RING_ENTRIES >= (tail - head + RING_ENTRIES) % RING_ENTRIES)
        fail($sformatf("ring entry %0d fetched past the tail", entry));
    end
  endfunction

  task automatic check_done_job(int job_head, int tail, int new_head,
                                output longint unsigned job_cycles);
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATE_DONE, "STATUS");
    expect_read(REG_ERR_CODE, 32'd0, "ERR_CODE");
    expect_read(REG_ERR_ADDR_LO, 32'd0, "ERR_ADDR_LO");
    expect_read(REG_ERR_ADDR_HI, 32'd0, "ERR_ADDR_HI");
    expect_read(REG_RING_HEAD, new_head, "RING_HEAD");
    expect_read(REG_RING_TAIL, tail, "RING_TAIL");
    expect_read(REG_IRQ_STATUS, IRQ_DONE, "IRQ_STATUS");
    expect_read(REG_FAULT_STATUS, 32'd0, "FAULT_STATUS");
    expect_read(REG_SPAD_CE_COUNT, 32'd0, "SPAD_CE_COUNT");
    expect_read(REG_ACC_CE_COUNT, 32'd0, "ACC_CE_COUNT");
    check_job_cycles(job_cycles);
    check_mode_counters();
    if (outstanding_at_irq != 0)
      fail($sformatf("%0d bursts outstanding at the interrupt", outstanding_at_irq));
    check_ring_fetches(job_head, tail);

    // interrupt pins
    if (irq !== 1'b1) fail("irq low with DONE set and enabled");
    if (fault !== 1'b0) fail("fault raised");
    write(REG_IRQ_STATUS, IRQ_DONE);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq still high after DONE was cleared");

    // results
    compare_memory();
  endtask

  // A load that meets SLVERR fails its job with AXI_READ and the burst's ARADDR, and a store with
  // AXI_WRITE and the AWADDR. Every further failing beat or response counts in LATER, and no fault flag
  // is set. Nothing of the second layer is stored, because its store follows the failing phase.
  task automatic check_failed_job(int head, int tail, bit store, longint unsigned second_low,
                                  longint unsigned second_high);
    port_state st = port(0);
    longint unsigned job_cycles;
    longint unsigned err_addr;
    longint drain;
    logic [31:0] value;
    int code = store ? ERR_AXI_WRITE : ERR_AXI_READ;
    int later;

    expect_read(REG_STATUS, STATUS_INIT_DONE | STATE_FAILED, "STATUS");
    read(REG_ERR_CODE, value);
    later = failing_responses > 65536 ? 65535 : failing_responses - 1;
    $display("JOB 1 ERR_CODE 0x%08h, %0d failing responses", value, failing_responses);
    if (failing_responses == 0 || st.first_error_write != store)
      fail("no response of the failing phase met the error window");
    if (value[3:0] != code) fail($sformatf("ERR_CODE.CODE %0d, expected %0d", value[3:0], code));
    if (value[31:16] != later)
      fail($sformatf(
           "ERR_CODE.LATER %0d after %0d failing responses, expected %0d",
           value[31:16],
           failing_responses,
           later
           ));
    read(REG_ERR_ADDR_LO, value);
    err_addr[31:0] = value;
    read(REG_ERR_ADDR_HI, value);
    err_addr[63:32] = value;
    if (err_addr != longint'(st.first_error_addr))
      fail($sformatf(
           "ERR_ADDR 0x%0h, expected 0x%0h, the address of the first failing burst",
           err_addr,
           st.first_error_addr
           ));
    expect_read(REG_RING_HEAD, tail, "RING_HEAD");
    expect_read(REG_RING_TAIL, tail, "RING_TAIL");
    expect_read(REG_IRQ_STATUS, IRQ_FAILED, "IRQ_STATUS");
    expect_read(REG_FAULT_STATUS, 32'd0, "FAULT_STATUS");
    check_job_cycles(job_cycles);
    check_ring_fetches(head, tail);

    // drain
    drain = irq_rise_cycle - st.first_error_cycle;
    $display(
        "JOB 1 failed with the interrupt %0d cycles after the doorbell and %0d after the failing response",
        irq_rise_cycle - doorbell_cycle, drain);
    if (drain > FAILED_LATENCY + DRAIN_CYCLES)
      fail($sformatf(
           "FAILED %0d cycles after the failing response, bound %0d",
           drain,
           FAILED_LATENCY + DRAIN_CYCLES
           ));
    if (outstanding_at_irq != 0)
      fail($sformatf("%0d bursts outstanding at the interrupt", outstanding_at_irq));
    if (st.last_ar_cycle > st.first_error_cycle + ISSUE_SLACK)
      fail($sformatf(
           "AR at cycle %0d after the error at %0d", st.last_ar_cycle, st.first_error_cycle));
    if (st.last_aw_cycle > st.first_error_cycle + ISSUE_SLACK)
      fail($sformatf(
           "AW at cycle %0d after the error at %0d", st.last_aw_cycle, st.first_error_cycle));
    else if (!store && st.last_aw_cycle >= 0)
      fail($sformatf(
           "the first layer stored from cycle %0d, so the error at %0d no longer falls in its compute",
           st.last_aw_cycle,
           st.first_error_cycle
           ));
    foreach (st.written[key])
      if (key >= second_low >> 5 && key <= second_high >> 5)
        fail($sformatf("the second layer stored the beat at 0x%0h", key << 5));
    if (st.last_data_cycle > st.first_error_cycle + ISSUE_SLACK)
      fail($sformatf(
           "strobed W beat at cycle %0d after the error at %0d",
           st.last_data_cycle,
           st.first_error_cycle
           ));
    st.failed = 1'b1;

    // interrupt pins
    if (irq !== 1'b1) fail("irq low with FAILED set and enabled");
    if (fault !== 1'b0 || fault_seen) fail("fault raised by an AXI error");
  endtask

  // TEST
  initial begin
    layer_t layer;
    place_t place;
    longint reset_exit;
    longint unsigned job_cycles;
    longint unsigned err_addr;
    longint unsigned window;
    logic [31:0] status;
    bit recovery;
    bit store_error;
    longint unsigned second_low;
    longint unsigned second_high;
    int head;
    int tail;
    int model_head;
    int layers;
    int code;
    int sub_code;
    int in_h;
    int in_w;
    int in_c;
    int out_c;
    real wall_start;
    real wall_seconds;
    real cpu_start;
    real cpu_seconds;
    port_state st;

    // job
    in_h  = 8;
    in_w  = 8;
    in_c  = 16;
    out_c = 16;
    void'($value$plusargs("in_h=%d", in_h));
    void'($value$plusargs("in_w=%d", in_w));
    void'($value$plusargs("in_c=%d", in_c));
    void'($value$plusargs("out_c=%d", out_c));
    recovery = $test$plusargs("recovery");
    store_error = $test$plusargs("store_error");
    if (recovery) test_name = store_error ? "top_ports_recovery_store" : "top_ports_recovery";
    jnp_dpi_init();
    st = port(0);
    layer = layout::conv_layer(in_h, in_w, in_c, out_c, 3, 1, 1);
    place = placement::defaults();
    place.act_style = STYLE_DENSE;
    place.wgt_style = STYLE_DENSE;
    placement::place_layer(0, layer, place);
    ring_base = placement::region_base(0);
    memory::init_words(ring_base, layout::desc_pack(layer));

    // The failing job runs the convolution at entry 0 and a copy of it at entry 1, whose weight load
    // meets SLVERR while the first layer computes. With +store_error the first layer's store meets
    // it instead, while the copy computes. The copy has operands and outputs of its own in memory and
    // other scratchpad regions. The job leaves the head at its tail, so the job that the model runs
    // repeats the convolution at entry 2.
    head = 0;
    tail = JOB_TAIL;
    if (recovery) begin
      layer_t first;
      layer_t second;
      place_t second_place;

      first = layer;
      first.last = 1'b0;
      second = layer;
      second.act_base += SPAD_OFFSET;
      second.wgt_base += SPAD_OFFSET;
      second.quant_base += SPAD_OFFSET;
      second.out_base += SPAD_OFFSET;
      second_place = place;
      second_place.auto_spad = 1'b0;
      placement::place_layer(0, second, second_place);
      memory::init_words(ring_base, layout::desc_pack(first));
      memory::init_words(ring_base + 256, layout::desc_pack(second));
      if (store_error) window = longint'(layer.xfer[3].ext_addr) + 8 * out_words(layer);
      else window = longint'(second.xfer[1].ext_addr) + 8 * wgt_words(second);
      window = window & ~longint'(31);
      second_low = second.xfer[3].ext_addr;
      second_high = second_low + 16 * out_words(second) - 1;
      head = FAILING_TAIL;
      tail = FAILING_TAIL + 1;
      memory::init_words(ring_base + 256 * head, layout::desc_pack(layer));
    end
    layers = jnp_dpi_run_job(0, longint'(ring_base), RING_ENTRIES, head, tail, code, sub_code,
                             err_addr, model_head);
    if (layers != 1 || code != 0 || model_head != tail)
      $fatal(1, "the model ran %0d layers with code %0d and head %0d", layers, code, model_head);
    $display("JOB conv %0dx%0dx%0d to %0d, 3x3, padding 1, INT8", in_h, in_w, in_c, out_c);

    // reset from unknown state
    wall_start = tb_wall_seconds();
    cpu_start = tb_cpu_seconds();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_exit = cycle;

    do begin
      read(REG_STATUS, status);
      if (cycle - reset_exit > INIT_LIMIT) $fatal(1, "INIT_DONE still 0 at cycle %0d", cycle);
    end while (status !== STATUS_INIT_DONE);
    $display("INIT_DONE after %0d cycles", cycle - reset_exit);

    // doorbell
    write(REG_RING_BASE_LO, ring_base[31:0]);
    write(REG_RING_BASE_HI, {24'd0, ring_base[39:32]});
    write(REG_RING_SIZE, RING_ENTRIES);
    write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAILED);

    // failing job and recovery without a reset
    if (recovery) begin
      windows.push_back('{low: window[39:0], high: 40'(window + 31), resp: 2'b10});
      st.fixed_mode(FAILED_LATENCY);
      $display("JOB 1 two layers, SLVERR on the %s beat at 0x%0h, memory latency %0d",
               store_error ? "first's output" : "second's weight", window, FAILED_LATENCY);
      ring_doorbell(FAILING_TAIL);
      wait_interrupt();
      check_failed_job(0, FAILING_TAIL, store_error, second_low, second_high);

      write(REG_IRQ_STATUS, IRQ_FAILED);
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) fail("irq still high after FAILED was cleared");
      windows.delete();
      st.random_mode();
      st.clear_job_state();
      irq_rise_cycle = -1;
    end

    ring_doorbell(tail);
    wait_interrupt();
    $display("JOB %sended with the interrupt %0d cycles after the doorbell", recovery ? "2 " : "",
             irq_rise_cycle - doorbell_cycle);
    check_done_job(head, tail, model_head, job_cycles);

    wall_seconds = tb_wall_seconds() - wall_start;
    cpu_seconds  = tb_cpu_seconds() - cpu_start;
    $display("JOB_CYCLES %0d", job_cycles);
    $display("TEST CYCLES %s: %0d", test_name, cycle);
    $display(
        "RATE %0d cycles from reset in %.1f s (%.1f s of CPU), %.1f cycles/s, %.1f cycles per CPU second",
        cycle, wall_seconds, cpu_seconds, cycle / wall_seconds, cycle / cpu_seconds);
    if (errors == 0 && u_host.protocol_errors == 0 && st.protocol_errors == 0
        && u_control.errors == 0)
      $display("TEST PASSED %s", test_name);
    else
      $fatal(
          1,
          "TEST FAILED %s with %0d errors",
          test_name,
          errors + u_host.protocol_errors + st.protocol_errors + u_control.errors
      );
    $finish;
  end
endmodule
