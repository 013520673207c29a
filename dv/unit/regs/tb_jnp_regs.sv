// Unit testbench of the register file.
module tb_jnp_regs;
  import jnp_pkg::*;

  localparam logic [7:0] INSTANCE = 8'h5A;
  localparam int CYCLE_LIMIT = 400_000;
  localparam int STATS_LATENCY = 1;  // stats port to counter register

  // register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] ABORT = 12'h008;
  localparam logic [11:0] RING_BASE_LO = 12'h010;
  localparam logic [11:0] RING_BASE_HI = 12'h014;
  localparam logic [11:0] RING_SIZE = 12'h018;
  localparam logic [11:0] RING_HEAD = 12'h01C;
  localparam logic [11:0] RING_TAIL = 12'h020;
  localparam logic [11:0] ERR_CODE = 12'h030;
  localparam logic [11:0] ERR_ADDR_LO = 12'h034;
  localparam logic [11:0] ERR_ADDR_HI = 12'h038;
  localparam logic [11:0] FAULT_STATUS = 12'h040;
  localparam logic [11:0] IRQ_STATUS = 12'h044;
  localparam logic [11:0] IRQ_ENABLE = 12'h048;
  localparam logic [11:0] SPAD_CE_COUNT = 12'h050;
  localparam logic [11:0] ACC_CE_COUNT = 12'h054;
  localparam logic [11:0] JOB_CYCLES_LO = 12'h060;
  localparam logic [11:0] JOB_CYCLES_HI = 12'h064;
  localparam logic [11:0] SKIP_ACT_LO = 12'h068;
  localparam logic [11:0] SKIP_ACT_HI = 12'h06C;
  localparam logic [11:0] SKIP_WGT_LO = 12'h070;
  localparam logic [11:0] SKIP_WGT_HI = 12'h074;
  localparam logic [11:0] TILES_MODE_A = 12'h078;
  localparam logic [11:0] TILES_MODE_W = 12'h07C;
  localparam logic [11:0] TILES_MERGED = 12'h080;
  localparam logic [11:0] TILES_HIGH_FIRST = 12'h084;
  localparam logic [11:0] GROUPS_DROPPED = 12'h088;
  localparam logic [11:0] WATCHDOG = 12'h0A0;
  localparam logic [11:0] SCRUB_CONTROL = 12'h0A4;
  localparam logic [11:0] SCRUB_INTERVAL = 12'h0A8;
  localparam logic [11:0] MONITOR_MARGIN = 12'h0B0;
  localparam logic [11:0] MONITOR_THRESHOLD = 12'h0B4;
  localparam logic [11:0] MONITOR_ZEROS_ACT = 12'h0C0;
  localparam logic [11:0] MONITOR_ZEROS_WGT = 12'h0C4;
  localparam logic [11:0] MONITOR_ESTIMATE_A = 12'h0C8;
  localparam logic [11:0] MONITOR_ESTIMATE_W = 12'h0CC;
  localparam logic [11:0] MONITOR_SUPER_TILE = 12'h0D0;

  typedef enum {
    KIND_RO,
    KIND_RW,
    KIND_WO,
    KIND_W1C,
    KIND_RC,
    KIND_TAIL
  } kind_e;

  typedef struct {
    logic [11:0] offset;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;    // defined bits
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(input logic [11:0] offset, input kind_e kind,
                                  input logic [31:0] reset, input logic [31:0] mask);
    reg_t entry;
    entry.offset = offset;
    entry.kind   = kind;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endfunction

  initial begin
    add_reg(ID, KIND_RO, {16'h0100, 8'h00, INSTANCE}, 32'hFFFF_00FF);
    add_reg(STATUS, KIND_RO, 32'h0, 32'h0000_000F);
    add_reg(ABORT, KIND_WO, 32'h0, 32'h0000_0001);
    add_reg(RING_BASE_LO, KIND_RW, 32'h0, 32'hFFFF_FF00);
    add_reg(RING_BASE_HI, KIND_RW, 32'h0, 32'h0000_00FF);
    add_reg(RING_SIZE, KIND_RW, 32'h0, 32'h0000_FFFF);
    add_reg(RING_HEAD, KIND_RO, 32'h0, 32'h0000_FFFF);
    add_reg(RING_TAIL, KIND_TAIL, 32'h0, 32'h0000_FFFF);
    add_reg(ERR_CODE, KIND_RO, 32'h0, 32'hFFFF_FF0F);
    add_reg(ERR_ADDR_LO, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(ERR_ADDR_HI, KIND_RO, 32'h0, 32'h0000_00FF);
    add_reg(FAULT_STATUS, KIND_W1C, 32'h0, 32'h0000_0007);
    add_reg(IRQ_STATUS, KIND_W1C, 32'h0, 32'h0000_000F);
    add_reg(IRQ_ENABLE, KIND_RW, 32'h0, 32'h0000_000F);
    add_reg(SPAD_CE_COUNT, KIND_RC, 32'h0, 32'hFFFF_FFFF);
    add_reg(ACC_CE_COUNT, KIND_RC, 32'h0, 32'hFFFF_FFFF);
    add_reg(JOB_CYCLES_LO, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(JOB_CYCLES_HI, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(SKIP_ACT_LO, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(SKIP_ACT_HI, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(SKIP_WGT_LO, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(SKIP_WGT_HI, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(TILES_MODE_A, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(TILES_MODE_W, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(TILES_MERGED, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(TILES_HIGH_FIRST, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(GROUPS_DROPPED, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(WATCHDOG, KIND_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(SCRUB_CONTROL, KIND_RW, 32'h1, 32'h0000_0001);
    add_reg(SCRUB_INTERVAL, KIND_RW, 32'd256, 32'h0000_FFFF);
    add_reg(MONITOR_MARGIN, KIND_RW, 32'd8, 32'h0000_00FF);
    add_reg(MONITOR_THRESHOLD, KIND_RW, 32'd64, 32'h0000_FFFF);
    add_reg(MONITOR_ZEROS_ACT, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(MONITOR_ZEROS_WGT, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(MONITOR_ESTIMATE_A, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(MONITOR_ESTIMATE_W, KIND_RO, 32'h0, 32'hFFFF_FFFF);
    add_reg(MONITOR_SUPER_TILE, KIND_RO, 32'h0, 32'h0001_FFFF);
  end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "cycle limit reached");
  end

  // DUT
  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;
  logic fault;

  jnp_job_if job ();
  jnp_csr_if csr ();
  jnp_stats_if stats ();
  jnp_err_if err_dma ();
  jnp_err_if err_spad ();
  jnp_err_if err_acc ();

  jnp_regs #(
      .INSTANCE_ID(INSTANCE)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b010),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b010),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .irq           (irq),
      .fault         (fault),
      .job           (job.regs),
      .csr           (csr.regs),
      .stats         (stats.regs),
      .err_dma       (err_dma.dst),
      .err_spad      (err_spad.dst),
      .err_acc       (err_acc.dst)
  );

  // UNIT STUBS
  initial begin
    job.busy = 1'b0;
    job.done = 1'b0;
    job.failed = 1'b0;
    job.err_code = ERR_NONE;
    job.err_sub = '0;
    job.err_addr = '0;
    job.err_later = '0;
    job.new_head = '0;
    csr.spad_init_done = 1'b0;
    stats.spad_ce = '0;
    stats.acc_ce = '0;
    stats.skip_act = '0;
    stats.skip_wgt = '0;
    stats.tile_mode_a = 1'b0;
    stats.tile_mode_w = 1'b0;
    stats.tile_merged = 1'b0;
    stats.tile_high_first = 1'b0;
    stats.groups_dropped = '0;
    stats.monitor_report = 1'b0;
    stats.monitor_super_tile = '0;
    stats.monitor_zeros_act = '0;
    stats.monitor_zeros_wgt = '0;
    stats.monitor_estimate_a = '0;
    stats.monitor_estimate_w = '0;
    err_dma.valid = 1'b0;
    err_dma.code = ERR_NONE;
    err_dma.addr = '0;
    err_spad.valid = 1'b0;
    err_spad.code = ERR_NONE;
    err_spad.addr = '0;
    err_acc.valid = 1'b0;
    err_acc.code = ERR_NONE;
    err_acc.addr = '0;
  end

  // The stub is busy from the cycle after the start pulse to its done, as the command
  // processor is.
  always @(posedge clk) begin
    if (!rst_n) job.busy <= 1'b0;
    else if (job.start) job.busy <= 1'b1;
    else if (job.done) job.busy <= 1'b0;
  end

  // job monitor
  int starts = 0;
  int aborts = 0;
  logic [39:0] start_base;
  logic [15:0] start_size;
  logic [15:0] start_head;
  logic [15:0] start_tail;

  always @(posedge clk) begin
    if (rst_n && job.start) begin
      starts <= starts + 1;
      start_base <= job.ring_base;
      start_size <= job.ring_size;
      start_head <= job.ring_head;
      start_tail <= job.ring_tail;
    end
    if (rst_n && job.abort) aborts <= aborts + 1;
  end

  // CHECKS
  int errors = 0;
  int checks = 0;

  task automatic expect_equal(input logic [63:0] got, input logic [63:0] want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // AXI4-LITE HOST
  int stall_percent = 30;
  int max_delay = 3;

  function automatic int delay();
    return ($urandom_range(0, 99) < stall_percent) ? $urandom_range(1, max_delay) : 0;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Returns the cycle of the edge that accepted both address and data.
  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          output logic [1:0] resp, output int unsigned accepted);
    int unsigned aw_edge;
    int unsigned w_edge;
    fork
      begin
        repeat (delay()) @(posedge clk);
        awaddr  <= addr;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        aw_edge = cycle;
        awvalid <= 1'b0;
      end
      begin
        repeat (delay()) @(posedge clk);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        w_edge = cycle;
        wvalid <= 1'b0;
      end
      begin
        do begin
          bready <= delay() == 0;
          @(posedge clk);
        end while (!(bvalid && bready));
        resp = bresp;
        bready <= 1'b0;
      end
    join
    accepted = aw_edge > w_edge ? aw_edge : w_edge;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    int unsigned accepted;
    write_at(addr, data, strb, resp, accepted);
    expect_equal(resp, AXI_RESP_OKAY, $sformatf("write response at 0x%03h", addr));
  endtask

  task automatic read_at(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                         output int unsigned accepted);
    fork
      begin
        repeat (delay()) @(posedge clk);
        araddr  <= addr;
        arvalid <= 1'b1;
        do @(posedge clk); while (!arready);
        accepted = cycle;
        arvalid <= 1'b0;
      end
      begin
        do begin
          rready <= delay() == 0;
          @(posedge clk);
        end while (!(rvalid && rready));
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
      end
    join
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    int unsigned accepted;
    read_at(addr, data, resp, accepted);
    expect_equal(resp, AXI_RESP_OKAY, $sformatf("read response at 0x%03h", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read(addr, data);
    expect_equal(data, want, what);
  endtask

  // Presents address and data together with no delay and returns the cycle in which the
  // write takes effect, so that an event can be lined up with it.
  task automatic write_now(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
  endtask

  task automatic finish_write_now();
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
  endtask

  // STUB DRIVERS
  task automatic end_job(input logic failed, input logic [15:0] new_head,
                         input err_code_e code = ERR_NONE, input logic [7:0] sub = '0,
                         input logic [39:0] addr = '0, input logic [15:0] later = '0);
    job.done <= 1'b1;
    job.failed <= failed;
    job.new_head <= new_head;
    job.err_code <= code;
    job.err_sub <= sub;
    job.err_addr <= addr;
    job.err_later <= later;
    @(posedge clk);
    job.done <= 1'b0;
    job.failed <= 1'b0;
    job.err_code <= ERR_NONE;
    job.err_sub <= '0;
    job.err_addr <= '0;
    job.err_later <= '0;
  endtask

  task automatic report_error(input int port, input err_code_e code, input logic [39:0] addr);
    case (port)
      0: begin
        err_dma.valid <= 1'b1;
        err_dma.code  <= code;
        err_dma.addr  <= addr;
      end
      1: begin
        err_spad.valid <= 1'b1;
        err_spad.code  <= code;
        err_spad.addr  <= addr;
      end
      default: begin
        err_acc.valid <= 1'b1;
        err_acc.code  <= code;
        err_acc.addr  <= addr;
      end
    endcase
    @(posedge clk);
    err_dma.valid  <= 1'b0;
    err_spad.valid <= 1'b0;
    err_acc.valid  <= 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    idle(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic logic [31:0] random_strobe_data(output logic [3:0] strb);
    strb = 4'($urandom());
    return $urandom();
  endfunction

  // TESTS
  // accesses presented during reset are taken in the first cycle after it
  task automatic test_first_cycle();
    int unsigned released;
    int unsigned read_edge;
    int unsigned write_edge;
    logic [31:0] data;
    rst_n <= 1'b0;
    idle(3);
    araddr  <= ID;
    arvalid <= 1'b1;
    awaddr  <= WATCHDOG;
    awvalid <= 1'b1;
    wdata   <= 32'hCAFE_0001;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    idle(3);
    rst_n <= 1'b1;
    released = cycle;
    fork
      begin
        do @(posedge clk); while (!arready);
        read_edge = cycle;
        arvalid <= 1'b0;
        rready  <= 1'b1;
        do @(posedge clk); while (!rvalid);
        data = rdata;
        rready <= 1'b0;
      end
      begin
        do @(posedge clk); while (!(awready && wready));
        write_edge = cycle;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b1;
        do @(posedge clk); while (!bvalid);
        bready <= 1'b0;
      end
    join
    expect_equal(read_edge, released + 1, "read accepted in the first cycle after reset");
    expect_equal(write_edge, released + 1, "write accepted in the first cycle after reset");
    expect_equal(data, {16'h0100, 8'h00, INSTANCE}, "ID in the first cycle after reset");
    expect_read(WATCHDOG, 32'hCAFE_0001, "write in the first cycle after reset");
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned accepted;
    foreach (regs[i]) begin
      read_at(regs[i].offset, data, resp, accepted);
      expect_equal(resp, AXI_RESP_OKAY, $sformatf("response at 0x%03h", regs[i].offset));
      expect_equal(data, regs[i].reset, $sformatf("reset value at 0x%03h", regs[i].offset));
    end
    expect_equal(irq, 1'b0, "irq after reset");
    expect_equal(fault, 1'b0, "fault after reset");
    expect_equal(csr.watchdog_limit, 32'h0, "watchdog limit after reset");
    expect_equal(csr.scrub_en, 1'b1, "scrub enable after reset");
    expect_equal(csr.scrub_interval, 16'd256, "scrub interval after reset");
    expect_equal(csr.monitor_margin, 8'd8, "monitor margin after reset");
    expect_equal(csr.monitor_threshold, 16'd64, "monitor threshold after reset");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned accepted;
    int tried = 0;
    while (tried < 40) begin
      logic [11:0] offset;
      bit known;
      offset = 12'($urandom_range(0, 1023) * 4 + $urandom_range(0, 3));
      known  = 0;
      foreach (regs[i]) if (regs[i].offset == {offset[11:2], 2'b00}) known = 1;
      if (known) continue;
      tried++;
      read_at(offset, data, resp, accepted);
      expect_equal(resp, AXI_RESP_SLVERR, $sformatf("read response at unmapped 0x%03h", offset));
      expect_equal(data, 32'h0, $sformatf("read data at unmapped 0x%03h", offset));
      write_at(offset, $urandom(), 4'hF, resp, accepted);
      expect_equal(resp, AXI_RESP_SLVERR, $sformatf("write response at unmapped 0x%03h", offset));
    end
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_RW) begin
        expect_read(regs[i].offset, regs[i].reset, $sformatf(
                    "0x%03h after unmapped writes", regs[i].offset));
      end
    end
  endtask

  // read-write registers with random data and strobes, through any byte offset
  task automatic test_read_write();
    logic [31:0] model[int];
    foreach (regs[i]) if (regs[i].kind == KIND_RW) model[i] = regs[i].reset;
    repeat (150) begin
      int i;
      logic [31:0] data;
      logic [3:0] strb;
      logic [11:0] offset;
      do i = $urandom_range(0, regs.size() - 1); while (regs[i].kind != KIND_RW);
      offset = regs[i].offset | 12'($urandom_range(0, 3));
      data   = random_strobe_data(strb);
      if ($urandom_range(0, 1)) begin
        write(offset, data, strb);
        model[i] = (model[i] & ~(strobe_mask(strb) & regs[i].mask)) |
            (data & strobe_mask(strb) & regs[i].mask);
      end else begin
        expect_read(offset, model[i], $sformatf("read-write register 0x%03h", regs[i].offset));
      end
    end
    foreach (model[i]) begin
      logic [31:0] data;
      read(regs[i].offset, data);
      expect_equal(data, model[i], $sformatf("read-write register 0x%03h", regs[i].offset));
      case (regs[i].offset)
        WATCHDOG: expect_equal(csr.watchdog_limit, data, "csr watchdog limit");
        SCRUB_CONTROL: expect_equal(csr.scrub_en, data[0], "csr scrub enable");
        SCRUB_INTERVAL: expect_equal(csr.scrub_interval, data[15:0], "csr scrub interval");
        MONITOR_MARGIN: expect_equal(csr.monitor_margin, data[7:0], "csr monitor margin");
        MONITOR_THRESHOLD: expect_equal(csr.monitor_threshold, data[15:0], "csr threshold");
        default: ;
      endcase
      write(regs[i].offset, regs[i].reset);
    end
  endtask

  // read-only registers ignore writes, ABORT reads 0
  task automatic test_read_only();
    csr.spad_init_done <= 1'b1;
    idle(2);
    foreach (regs[i]) begin
      logic [31:0] prior;
      logic [31:0] after;
      if (regs[i].kind != KIND_RO && regs[i].kind != KIND_WO) continue;
      read(regs[i].offset, prior);
      if (regs[i].kind == KIND_WO) begin
        write(regs[i].offset, $urandom() & 32'hFFFF_FFFE);
      end else begin
        write(regs[i].offset, $urandom());
      end
      read(regs[i].offset, after);
      expect_equal(after, prior, $sformatf("read-only register 0x%03h after a write", regs[i].offset
                   ));
      if (regs[i].kind == KIND_WO) expect_equal(after, 32'h0, "ABORT reads 0");
    end
    expect_read(STATUS, 32'h4, "STATUS.INIT_DONE follows the scratchpad");
    expect_equal(aborts, 0, "abort pulses while idle");
  endtask

  task automatic clear_irq();
    write(IRQ_STATUS, 32'hF);
    write(FAULT_STATUS, 32'h7);
  endtask

  // every code on every port, fault flags and interrupt levels
  task automatic test_faults();
    for (int port = 0; port < 3; port++) begin
      for (int code = 1; code <= 8; code++) begin
        logic [2:0] flag;
        flag = code == ERR_SPAD_DED ? 3'b001 : code == ERR_ACC_DED ? 3'b010 :
            code == ERR_RESIDUE ? 3'b100 : 3'b000;
        report_error(port, err_code_e'(code), 40'($urandom()));
        @(posedge clk);
        expect_equal(fault, |flag, $sformatf("fault after code %0d on port %0d", code, port));
        expect_read(FAULT_STATUS, {29'h0, flag}, $sformatf(
                    "FAULT_STATUS after code %0d on port %0d", code, port));
        expect_read(IRQ_STATUS, {29'h0, |flag, 2'b00}, $sformatf(
                    "IRQ_STATUS after code %0d on port %0d", code, port));
        clear_irq();
        @(posedge clk);
        expect_equal(fault, 1'b0, "fault after clearing");
      end
    end

    // partial clears with strobes
    report_error(1, ERR_SPAD_DED, '0);
    report_error(2, ERR_ACC_DED, '0);
    report_error(2, ERR_RESIDUE, '0);
    write(FAULT_STATUS, 32'h2, 4'h0);
    expect_read(FAULT_STATUS, 32'h7, "FAULT_STATUS after a write without strobes");
    write(FAULT_STATUS, 32'h2, 4'h1);
    expect_read(FAULT_STATUS, 32'h5, "FAULT_STATUS after clearing ACC_DED");
    @(posedge clk);
    expect_equal(fault, 1'b1, "fault with flags left");

    // irq follows IRQ_STATUS and IRQ_ENABLE
    write(IRQ_ENABLE, 32'h3);
    @(posedge clk);
    expect_equal(irq, 1'b0, "irq with FAULT masked");
    write(IRQ_ENABLE, 32'h4);
    @(posedge clk);
    expect_equal(irq, 1'b1, "irq with FAULT enabled");
    write(IRQ_STATUS, 32'h4);
    @(posedge clk);
    expect_equal(irq, 1'b0, "irq after clearing FAULT");
    report_error(0, ERR_RESIDUE, '0);
    @(posedge clk);
    expect_equal(irq, 1'b1, "irq on a detection while a flag is already set");
    clear_irq();
    write(IRQ_ENABLE, 32'h0);
  endtask

  // Drives one event in the cycle offset cycles after the write takes effect, or prior it
  // for a negative offset.
  typedef enum {
    EVENT_SPAD_DED,
    EVENT_SPAD_CE,
    EVENT_JOB_DONE
  } event_e;

  task automatic fire(input event_e kind);
    case (kind)
      EVENT_SPAD_DED: report_error(1, ERR_SPAD_DED, '0);
      EVENT_SPAD_CE: begin
        stats.spad_ce <= 5'd7;
        @(posedge clk);
        stats.spad_ce <= 5'd0;
      end
      default: end_job(1'b0, start_tail);
    endcase
  endtask

  task automatic race(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                      input int offset, input event_e kind);
    if (offset >= 0) begin
      write_now(addr, data, strb);
      repeat (offset) @(posedge clk);
      fire(kind);
    end else begin
      fork
        fire(kind);
        begin
          repeat (-offset - 1) @(posedge clk);
          write_now(addr, data, strb);
        end
      join
    end
    finish_write_now();
    idle(3);
  endtask

  // a hardware set and a W1C clear of the same bit
  task automatic test_w1c_race();
    clear_irq();
    for (int offset = -2; offset <= 2; offset++) begin
      report_error(1, ERR_SPAD_DED, '0);
      race(FAULT_STATUS, 32'h1, 4'hF, offset, EVENT_SPAD_DED);
      expect_read(FAULT_STATUS, offset >= 0 ? 32'h1 : 32'h0, $sformatf(
                  "SPAD_DED detected %0d cycles from its clear", offset));
      clear_irq();
    end
    start_next_job();
    race(IRQ_STATUS, 32'h1, 4'hF, 0, EVENT_JOB_DONE);
    expect_read(IRQ_STATUS, 32'h1, "DONE set in the cycle it is cleared");
    clear_irq();
  endtask

  // an RC write in the cycle the counter increments keeps that increment
  task automatic test_rc_race();
    for (int offset = -2; offset <= 2; offset++) begin
      write(SPAD_CE_COUNT, 32'h0);
      write(ACC_CE_COUNT, 32'h0);
      stats.spad_ce <= 5'd9;
      stats.acc_ce  <= 4'd3;
      @(posedge clk);
      stats.spad_ce <= 5'd0;
      stats.acc_ce  <= 4'd0;
      idle(3);
      race(SPAD_CE_COUNT, 32'h0, 4'h0, offset - STATS_LATENCY, EVENT_SPAD_CE);
      expect_read(SPAD_CE_COUNT, offset >= 0 ? 32'd7 : 32'd0, $sformatf(
                  "SPAD_CE_COUNT incremented %0d cycles from its clear", offset));
      expect_read(ACC_CE_COUNT, 32'd3, "ACC_CE_COUNT untouched by a SPAD_CE_COUNT write");
    end
    write(ACC_CE_COUNT, 32'hFFFF_FFFF, 4'h2);
    expect_read(ACC_CE_COUNT, 32'd0, "ACC_CE_COUNT after a write of ones");
  endtask

  // doorbell and abort in the cycle a job ends
  task automatic test_end_race();
    int starts_then;
    int aborts_then;
    logic [31:0] tail;
    clear_irq();
    start_next_job();
    tail = {16'h0, start_tail};
    starts_then = starts;
    race(RING_TAIL, tail + 1, 4'hF, 0, EVENT_JOB_DONE);
    expect_equal(starts, starts_then, "doorbell in the cycle the job ends");
    expect_read(STATUS, 32'h6, "STATE after the doorbell race");
    expect_read(RING_TAIL, tail, "RING_TAIL after the doorbell race");
    expect_read(IRQ_STATUS, 32'h9, "DONE and DOORBELL_IGNORED after the doorbell race");
    clear_irq();

    start_next_job();
    aborts_then = aborts;
    race(ABORT, 32'h1, 4'hF, 0, EVENT_JOB_DONE);
    expect_equal(aborts, aborts_then, "abort in the cycle the job ends");
    expect_read(STATUS, 32'h6, "STATUS after the abort race");

    // The command processor ends this job as a success, but the abort was written while STATE
    // read BUSY and before the last cycle, so the job fails ABORTED and RING_HEAD takes the tail.
    clear_irq();
    start_next_job();
    read(RING_TAIL, tail);
    race(ABORT, 32'h1, 4'hF, 1, EVENT_JOB_DONE);
    expect_equal(aborts, aborts_then + 1, "abort in the cycle prior the job ends");
    expect_read(STATUS, 32'h7, "late abort fails the job and clears ABORTING");
    expect_read(ERR_CODE, 32'h8, "ERR_CODE after a late abort");
    expect_read(RING_HEAD, tail, "RING_HEAD after a late abort");
    expect_read(IRQ_STATUS, 32'h2, "FAILED after a late abort");
    clear_irq();
  endtask

  // counts, saturation and clear by any write
  task automatic test_ce_counts();
    int unsigned spad_total = 0;
    int unsigned acc_total = 0;
    write(SPAD_CE_COUNT, 32'h0);
    write(ACC_CE_COUNT, 32'h0);
    repeat (200) begin
      logic [4:0] spad;
      logic [3:0] acc;
      spad = ($urandom_range(0, 3) == 0) ? 5'($urandom()) : 5'd0;
      acc  = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'd0;
      stats.spad_ce <= spad;
      stats.acc_ce  <= acc;
      spad_total += spad;
      acc_total += acc;
      @(posedge clk);
    end
    stats.spad_ce <= '0;
    stats.acc_ce  <= '0;
    idle(3);
    expect_read(SPAD_CE_COUNT, spad_total, "SPAD_CE_COUNT total");
    expect_read(ACC_CE_COUNT, acc_total, "ACC_CE_COUNT total");

    // saturation, from a value placed just below the limit
    @(negedge clk);
    force u_dut.spad_ce_count_q = 32'hFFFF_FFF0;
    force u_dut.acc_ce_count_q = 32'hFFFF_FFF8;
    @(negedge clk);
    release u_dut.spad_ce_count_q;
    release u_dut.acc_ce_count_q;
    repeat (3) begin
      stats.spad_ce <= 5'd31;
      stats.acc_ce  <= 4'd15;
      @(posedge clk);
    end
    stats.spad_ce <= '0;
    stats.acc_ce  <= '0;
    idle(3);
    expect_read(SPAD_CE_COUNT, 32'hFFFF_FFFF, "SPAD_CE_COUNT saturates");
    expect_read(ACC_CE_COUNT, 32'hFFFF_FFFF, "ACC_CE_COUNT saturates");
    write(SPAD_CE_COUNT, 32'h0, 4'h0);
    write(ACC_CE_COUNT, 32'h1234_5678);
    expect_read(SPAD_CE_COUNT, 32'h0, "SPAD_CE_COUNT cleared by a write without strobes");
    expect_read(ACC_CE_COUNT, 32'h0, "ACC_CE_COUNT cleared by a write");
  endtask

  // JOBS
  // Starts a job at the entry after RING_HEAD in a ring of 64.
  task automatic start_next_job();
    logic [31:0] head;
    int prior;
    prior = starts;
    read(RING_HEAD, head);
    write(RING_SIZE, 32'd64);
    write(RING_TAIL, (head + 1) % 64);
    idle(2);
    expect_equal(starts, prior + 1, "job started");
  endtask

  task automatic test_doorbell();
    logic [31:0] data;
    int prior;

    clear_irq();
    write(RING_BASE_LO, 32'h1234_56FF);
    write(RING_BASE_HI, 32'hFFFF_FFA5);
    write(RING_SIZE, 32'd8);
    prior = starts;

    // tail equal to head
    write(RING_TAIL, 32'd0);
    idle(2);
    expect_equal(starts, prior, "doorbell with tail equal to head");
    expect_read(IRQ_STATUS, 32'h8, "DOORBELL_IGNORED with tail equal to head");
    expect_read(STATUS, 32'h4, "STATE after an ignored doorbell");
    clear_irq();

    // tail not below the size
    write(RING_TAIL, 32'd8);
    idle(2);
    expect_equal(starts, prior, "doorbell with tail at the size");
    expect_read(RING_TAIL, 32'd8, "RING_TAIL stores an ignored value while idle");
    expect_read(IRQ_STATUS, 32'h8, "DOORBELL_IGNORED with tail at the size");
    clear_irq();

    // a job starts
    write(RING_TAIL, 32'hFFFF_0003, 4'h3);
    idle(2);
    expect_equal(starts, prior + 1, "doorbell starts a job");
    expect_equal(start_base, 40'hA5_1234_5600, "ring base taken by the job");
    expect_equal(start_size, 16'd8, "ring size taken by the job");
    expect_equal(start_head, 16'd0, "ring head taken by the job");
    expect_equal(start_tail, 16'd3, "ring tail taken by the job");
    expect_read(STATUS, 32'h5, "STATE BUSY");
    expect_read(IRQ_STATUS, 32'h0, "no interrupt at the start");

    // while busy
    write(RING_TAIL, 32'd5);
    idle(2);
    expect_equal(starts, prior + 1, "doorbell while busy");
    expect_read(RING_TAIL, 32'd3, "RING_TAIL keeps its value while busy");
    expect_read(IRQ_STATUS, 32'h8, "DOORBELL_IGNORED while busy");
    write(RING_SIZE, 32'd6);
    expect_read(RING_SIZE, 32'd6, "RING_SIZE written while busy");
    clear_irq();

    // success
    end_job(1'b0, 16'd3);
    expect_read(STATUS, 32'h6, "STATE DONE");
    expect_read(RING_HEAD, 32'd3, "RING_HEAD after success");
    expect_read(IRQ_STATUS, 32'h1, "IRQ_STATUS.DONE");
    expect_read(ERR_CODE, 32'h0, "ERR_CODE after success");
    clear_irq();

    // failure
    write(RING_TAIL, 32'd3);
    idle(2);
    expect_equal(starts, prior + 1, "doorbell with tail equal to the new head");
    clear_irq();
    write(RING_TAIL, 32'd5);
    idle(2);
    expect_equal(starts, prior + 2, "second job");
    expect_equal(start_size, 16'd6, "second job takes the new size");
    expect_equal(start_head, 16'd3, "second job starts at the head");
    end_job(1'b1, 16'd5, ERR_AXI_WRITE, 8'h00, 40'hC3_8765_4321, 16'd300);
    expect_read(STATUS, 32'h7, "STATE FAILED");
    expect_read(RING_HEAD, 32'd5, "RING_HEAD after failure");
    expect_read(IRQ_STATUS, 32'h2, "IRQ_STATUS.FAILED");
    expect_read(ERR_CODE, {16'd300, 8'h00, 8'h03}, "ERR_CODE after failure");
    expect_read(ERR_ADDR_LO, 32'h8765_4321, "ERR_ADDR_LO after failure");
    expect_read(ERR_ADDR_HI, 32'h0000_00C3, "ERR_ADDR_HI after failure");
    clear_irq();

    // the next job clears the syndrome
    write(RING_TAIL, 32'd1);
    idle(2);
    expect_equal(starts, prior + 3, "third job");
    expect_read(ERR_CODE, 32'h0, "ERR_CODE cleared at the start");
    expect_read(ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO cleared at the start");
    expect_read(ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI cleared at the start");
    end_job(1'b1, 16'd1, ERR_DESC_INVALID, 8'd14, 40'h12_0000_0100, 16'd0);
    expect_read(ERR_CODE, {16'd0, 8'd14, 8'h01}, "ERR_CODE with a sub-code");
    clear_irq();

  endtask

  task automatic test_abort();
    int prior;
    prior = aborts;
    clear_irq();

    // not busy
    write(ABORT, 32'h1);
    idle(2);
    expect_equal(aborts, prior, "abort while idle");
    expect_read(STATUS, 32'h7, "STATUS after an abort while idle");

    // busy
    write(RING_TAIL, 32'd5);
    idle(2);
    write(ABORT, 32'h1, 4'hE);
    write(ABORT, 32'hFFFF_FFFE);
    idle(2);
    expect_equal(aborts, prior, "abort writes without bit 0");
    write(ABORT, 32'h1);
    idle(2);
    expect_equal(aborts, prior + 1, "abort while busy");
    expect_read(STATUS, 32'hD, "STATUS.ABORTING");
    end_job(1'b1, 16'd5, ERR_ABORTED, 8'h0, 40'h0, 16'd0);
    expect_read(STATUS, 32'h7, "ABORTING clears at the end");
    clear_irq();

  endtask

  // per-job counters and 64-bit reads
  task automatic test_counters();
    int unsigned doorbell_edge;
    int unsigned end_cycle;
    int unsigned stream_start;
    logic [1:0] resp;
    logic [31:0] head;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned skip_act_total = 0;
    longint unsigned skip_wgt_total = 0;
    longint unsigned final_value;
    int unsigned tiles[4] = '{0, 0, 0, 0};
    int unsigned dropped = 0;

    // JOB_CYCLES counts the cycles STATE is BUSY
    read(RING_HEAD, head);
    write(RING_SIZE, 32'd64);
    write_at(RING_TAIL, (head + 40) % 64, 4'hF, resp, doorbell_edge);
    repeat (200) begin
      logic [15:0] act;
      logic [15:0] wgt;
      logic [ 6:0] drop;
      logic [ 3:0] tile;
      act  = 16'($urandom());
      wgt  = ($urandom_range(0, 1) == 0) ? 16'($urandom()) : 16'd0;
      drop = 7'($urandom());
      tile = 4'($urandom());
      stats.skip_act <= act;
      stats.skip_wgt <= wgt;
      stats.groups_dropped <= drop;
      stats.tile_mode_a <= tile[0];
      stats.tile_mode_w <= tile[1];
      stats.tile_merged <= tile[2];
      stats.tile_high_first <= tile[3];
      skip_act_total += act;
      skip_wgt_total += wgt;
      dropped += drop;
      for (int k = 0; k < 4; k++) tiles[k] += tile[k];
      @(posedge clk);
    end
    stats.skip_act <= '0;
    stats.skip_wgt <= '0;
    stats.groups_dropped <= '0;
    stats.tile_mode_a <= 1'b0;
    stats.tile_mode_w <= 1'b0;
    stats.tile_merged <= 1'b0;
    stats.tile_high_first <= 1'b0;
    idle(5);
    end_cycle = cycle;
    end_job(1'b0, start_tail);
    idle(4);
    expect_read(JOB_CYCLES_LO, end_cycle - doorbell_edge, "JOB_CYCLES_LO");
    expect_read(JOB_CYCLES_HI, 32'h0, "JOB_CYCLES_HI");
    expect_read(SKIP_ACT_LO, skip_act_total[31:0], "SKIP_ACT_LO");
    expect_read(SKIP_ACT_HI, skip_act_total[63:32], "SKIP_ACT_HI");
    expect_read(SKIP_WGT_LO, skip_wgt_total[31:0], "SKIP_WGT_LO");
    expect_read(SKIP_WGT_HI, skip_wgt_total[63:32], "SKIP_WGT_HI");
    expect_read(TILES_MODE_A, tiles[0], "TILES_MODE_A");
    expect_read(TILES_MODE_W, tiles[1], "TILES_MODE_W");
    expect_read(TILES_MERGED, tiles[2], "TILES_MERGED");
    expect_read(TILES_HIGH_FIRST, tiles[3], "TILES_HIGH_FIRST");
    expect_read(GROUPS_DROPPED, dropped, "GROUPS_DROPPED");
    idle(20);
    expect_read(JOB_CYCLES_LO, end_cycle - doorbell_edge, "JOB_CYCLES holds after the job");
    clear_irq();

    // the next doorbell clears them
    start_next_job();
    expect_read(SKIP_ACT_LO, 32'h0, "SKIP_ACT cleared at the start");
    expect_read(SKIP_WGT_LO, 32'h0, "SKIP_WGT cleared at the start");
    expect_read(TILES_MODE_A, 32'h0, "TILES_MODE_A cleared at the start");
    expect_read(GROUPS_DROPPED, 32'h0, "GROUPS_DROPPED cleared at the start");

    // A low-word read captures the high word. The low word wraps during these reads, so a
    // torn pair would be 2^32 away from the count of the stream.
    fork
      begin
        stream_start = cycle;
        repeat (65_600) begin
          stats.skip_act <= 16'hFFFF;
          @(posedge clk);
        end
        stats.skip_act <= '0;
      end
      begin
        idle(65_520);
        repeat (4) begin
          longint unsigned value;
          longint unsigned expected;
          int unsigned accepted;
          read_at(SKIP_ACT_LO, low, resp, accepted);
          read(SKIP_ACT_HI, high);
          value = {high, low};
          expected = 64'(accepted - stream_start) * 64'hFFFF;
          checks++;
          if (value > expected || value + 64'd4 * 64'hFFFF < expected) begin
            errors++;
            $error("SKIP_ACT read 0x%0h, stream at 0x%0h", value, expected);
          end
          idle($urandom_range(1, 20));
        end
      end
    join
    idle(3);
    final_value = 64'd65_600 * 64'hFFFF;
    read(SKIP_ACT_LO, low);
    read(SKIP_ACT_HI, high);
    expect_equal({high, low}, final_value, "SKIP_ACT after the stream");
    read(JOB_CYCLES_LO, low);
    read(SKIP_ACT_HI, high);
    expect_equal(high, final_value[63:32], "SKIP_ACT_HI keeps its own capture");
    read(SKIP_WGT_HI, high);
    expect_equal(high, 32'h0, "SKIP_WGT_HI without a low-word read");

    // JOB_CYCLES carries into the high word
    @(negedge clk);
    force u_dut.job_cycles_q = 64'h0000_0000_FFFF_FF00;
    @(negedge clk);
    release u_dut.job_cycles_q;
    idle(300);
    read(JOB_CYCLES_LO, low);
    read(JOB_CYCLES_HI, high);
    checks++;
    if (high != 32'h1 || low > 32'd200) begin
      errors++;
      $error("JOB_CYCLES after the carry: 0x%08h_%08h", high, low);
    end
    end_job(1'b0, start_tail);
    clear_irq();
  endtask

  // MONITOR REPORTS
  typedef struct {
    logic [15:0] index;
    logic [31:0] zeros_act;
    logic [31:0] zeros_wgt;
    logic [31:0] estimate_a;
    logic [31:0] estimate_w;
  } report_t;

  function automatic report_t random_report();
    report_t report;
    report.index = 16'($urandom());
    report.zeros_act = $urandom();
    report.zeros_wgt = $urandom();
    report.estimate_a = $urandom();
    report.estimate_w = $urandom();
    return report;
  endfunction

  // Sets the fields for the next cycle and pulses the report when asked to.
  task automatic send_report(input report_t report, input bit pulse);
    stats.monitor_report <= pulse;
    stats.monitor_super_tile <= report.index;
    stats.monitor_zeros_act <= report.zeros_act;
    stats.monitor_zeros_wgt <= report.zeros_wgt;
    stats.monitor_estimate_a <= report.estimate_a;
    stats.monitor_estimate_w <= report.estimate_w;
    @(posedge clk);
    stats.monitor_report <= 1'b0;
  endtask

  task automatic expect_report(input bit valid, input report_t report, input string what);
    expect_read(MONITOR_ZEROS_ACT, report.zeros_act, {"MONITOR_ZEROS_ACT ", what});
    expect_read(MONITOR_ZEROS_WGT, report.zeros_wgt, {"MONITOR_ZEROS_WGT ", what});
    expect_read(MONITOR_ESTIMATE_A, report.estimate_a, {"MONITOR_ESTIMATE_A ", what});
    expect_read(MONITOR_ESTIMATE_W, report.estimate_w, {"MONITOR_ESTIMATE_W ", what});
    expect_read(MONITOR_SUPER_TILE, {15'h0, valid, report.index}, {"MONITOR_SUPER_TILE ", what});
  endtask

  task automatic test_monitor();
    report_t none;
    report_t first;
    report_t second;
    logic [31:0] head;
    int prior;
    none = '{default: '0};
    clear_irq();
    start_next_job();
    expect_report(0, none, "at the start of a job");

    // fields without the pulse are ignored
    first = random_report();
    send_report(random_report(), 0);
    send_report(first, 1);
    send_report(random_report(), 0);
    idle(2);
    expect_report(1, first, "after a report");

    // writes are ignored
    foreach (regs[i]) begin
      if (regs[i].offset >= MONITOR_ZEROS_ACT && regs[i].offset <= MONITOR_SUPER_TILE) begin
        write(regs[i].offset, $urandom());
      end
    end
    expect_report(1, first, "after writes");

    second = random_report();
    send_report(second, 1);
    idle(2);
    expect_report(1, second, "after a second report");
    end_job(1'b0, start_tail);
    idle(4);
    expect_report(1, second, "after the job ends");
    clear_irq();

    // the next doorbell clears them, also when a report arrives in its cycle
    prior = starts;
    read(RING_HEAD, head);
    write_now(RING_TAIL, (head + 1) % 64);
    send_report(random_report(), 1);
    finish_write_now();
    idle(2);
    expect_equal(starts, prior + 1, "job started with a report in its cycle");
    expect_report(0, none, "cleared by a doorbell that meets a report");
    send_report(first, 1);
    idle(2);
    expect_report(1, first, "after a report in the new job");
    end_job(1'b0, start_tail);
    clear_irq();

    // reset clears them
    apply_reset(2);
    expect_report(0, none, "after reset");
  endtask

  // reset with a write half accepted and a response waiting
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    write(WATCHDOG, 32'h55);
    write(IRQ_ENABLE, 32'hF);
    awaddr  <= WATCHDOG;
    awvalid <= 1'b1;
    @(posedge clk);
    while (!awready) @(posedge clk);
    awvalid <= 1'b0;
    araddr  <= ID;
    arvalid <= 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    arvalid <= 1'b0;
    idle(2);
    expect_equal(rvalid, 1'b1, "read response waiting prior reset");
    apply_reset(4);
    expect_equal(rvalid, 1'b0, "no read response after reset");
    expect_equal(bvalid, 1'b0, "no write response after reset");
    wdata  <= 32'h77;
    wstrb  <= 4'hF;
    wvalid <= 1'b1;
    bready <= 1'b1;
    idle(4);
    expect_equal(bvalid, 1'b0, "data alone after reset gives no response");
    wvalid <= 1'b0;
    bready <= 1'b0;
    apply_reset(2);
    expect_read(WATCHDOG, 32'h0, "WATCHDOG after reset in traffic");
    expect_read(IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset in traffic");
    write(WATCHDOG, 32'h66);
    expect_read(WATCHDOG, 32'h66, "write after reset in traffic");
    read(STATUS, data);
    expect_equal(data[1:0], 2'd0, "STATE after reset in traffic");
  endtask

  initial begin
    test_first_cycle();
    apply_reset(3);
    test_reset_values();
    test_unmapped();
    test_read_write();
    test_read_only();
    test_faults();
    test_doorbell();
    test_abort();
    test_w1c_race();
    test_rc_race();
    test_end_race();
    test_ce_counts();
    stall_percent = 60;
    test_counters();
    test_monitor();
    test_reset_in_traffic();
    idle(5);
    $display("%0d checks", checks);
    if (errors == 0 && checks > 0 && jnp_sva_pkg::failures == 0) begin
      $display("TEST PASSED regs");
    end else begin
      $error("%0d of %0d checks and %0d assertions failed", errors, checks, jnp_sva_pkg::failures);
    end
    $finish;
  end

endmodule
