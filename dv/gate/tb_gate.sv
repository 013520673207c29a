// Gate-level testbench: reset from unknown state and the register file over AXI4-Lite.
`timescale 1ns / 1ps

module tb_gate;
  import tb_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int INIT_LIMIT = 2_200;  // SPAD_INIT_CYCLES plus pipeline and margin
  localparam logic [31:0] ID_VALUE = 32'h0100_0000;  // VERSION 0x0100, INSTANCE_ID 0

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint cycle_limit = 20_000;
  int errors = 0;

  // CLOCK AND WATCHDOG
  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) $fatal(1, "watchdog: still running after %0d cycles", cycle);
  end

  // DESIGN
  logic [11:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic        m_axi_awvalid;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic        m_axi_arvalid;
  logic        m_axi_rready;
  logic        irq;
  logic        fault;

  // The cell models update their flops in the same time step as the clock edge. The design is
  // clocked 0.2 ns after the testbench and its inputs arrive 0.5 ns after the testbench drives
  // them, so the testbench samples settled outputs and the design settled inputs, as in RTL.
  localparam time CLOCK_SKEW = 0.2ns;
  localparam time INPUT_DELAY = 0.5ns;

  wire        dut_clk;
  wire        dut_rst_n;
  wire [11:0] dut_awaddr;
  wire        dut_awvalid;
  wire [31:0] dut_wdata;
  wire [ 3:0] dut_wstrb;
  wire        dut_wvalid;
  wire        dut_bready;
  wire [11:0] dut_araddr;
  wire        dut_arvalid;
  wire        dut_rready;

  assign #CLOCK_SKEW dut_clk = clk;
  assign #INPUT_DELAY {dut_rst_n, dut_awaddr, dut_awvalid, dut_wdata, dut_wstrb, dut_wvalid, dut_bready,
                       dut_araddr, dut_arvalid, dut_rready} = {
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_rready
  };

  // The memory port stays idle, because no job is started.
  jnp_top u_dut (
      .clk           (dut_clk),
      .rst_n         (dut_rst_n),
      .s_axil_awaddr (dut_awaddr),
      .s_axil_awprot (3'd0),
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
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(dut_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (dut_rready),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (6'd0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     (6'd0),
      .m_axi_rdata   (256'd0),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq),
      .fault         (fault)
  );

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

  // CONTROL OUTPUTS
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

  // CHECKS
  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;

    u_host.reg_read(addr, data, resp);
    if (data !== expected || resp !== expected_resp)
      fail($sformatf(
           "read 0x%03h gave 0x%08h resp %0d, expected 0x%08h resp %0d",
           addr,
           data,
           resp,
           expected,
           expected_resp
           ));
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [1:0] resp;

    u_host.reg_write(addr, data, strb, resp);
    if (resp !== 2'b00) fail($sformatf("write 0x%03h answered %0d", addr, resp));
  endtask

  // TEST
  initial begin
    logic [31:0] status;
    logic [1:0] resp;
    longint reset_exit;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_exit = cycle;

    // reset values
    expect_read(REG_ID, ID_VALUE, 2'b00);
    expect_read(REG_SCRUB_CONTROL, 32'd1, 2'b00);
    expect_read(REG_SCRUB_INTERVAL, 32'd256, 2'b00);
    expect_read(REG_MONITOR_MARGIN, 32'd8, 2'b00);
    expect_read(REG_MONITOR_THRESHOLD, 32'd64, 2'b00);
    expect_read(REG_IRQ_STATUS, 32'd0, 2'b00);
    expect_read(REG_FAULT_STATUS, 32'd0, 2'b00);
    expect_read(12'h0E0, 32'd0, 2'b10);

    // scratchpad initialization
    do begin
      u_host.reg_read(REG_STATUS, status, resp);
      if (cycle - reset_exit > INIT_LIMIT) $fatal(1, "INIT_DONE still 0 at cycle %0d", cycle);
    end while (status !== STATUS_INIT_DONE);
    $display("INIT_DONE after %0d cycles", cycle - reset_exit);

    // byte lanes and write masks
    write(REG_WATCHDOG, 32'h1122_3344, 4'hF);
    write(REG_WATCHDOG, 32'hAABB_CCDD, 4'b1010);
    expect_read(REG_WATCHDOG, 32'hAA22_CC44, 2'b00);
    write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF);
    expect_read(REG_IRQ_ENABLE, 32'h0000_000F, 2'b00);
    write(REG_IRQ_ENABLE, 32'd0, 4'hF);

    // an ignored doorbell raises the interrupt once enabled
    write(REG_RING_TAIL, 32'h0000_1234, 4'hF);
    expect_read(REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, 2'b00);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    write(REG_IRQ_ENABLE, IRQ_DOORBELL_IGNORED, 4'hF);
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) fail("irq low with DOORBELL_IGNORED enabled");
    write(REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, 4'hF);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq still high after its status was cleared");
    if (fault !== 1'b0) fail("fault raised");

    if (errors == 0 && u_host.protocol_errors == 0 && u_control.errors == 0)
      $display("TEST PASSED gate_regs at cycle %0d", cycle);
    else
      $fatal(
          1,
          "TEST FAILED gate_regs with %0d errors",
          errors + u_host.protocol_errors + u_control.errors
      );
    $finish;
  end
endmodule
