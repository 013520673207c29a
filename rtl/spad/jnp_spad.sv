// Scratchpad of sixteen SECDED-protected banks shared by ten client ports and the scrubber.
module jnp_spad
  import jnp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          jnp_csr_if.spad   csr,
          jnp_stats_if.spad stats,
          jnp_err_if.src    err,
          jnp_spad_if.spad  dma_wr0,
          jnp_spad_if.spad  dma_wr1,
          jnp_spad_if.spad  dma_rd,
          jnp_spad_if.spad  dma_rd1,
          jnp_spad_if.spad  fetch_row,
          jnp_spad_if.spad  fetch_word,
          jnp_spad_if.spad  vpu_rd,
          jnp_spad_if.spad  vpu_rd1,
          jnp_spad_if.spad  vpu_wr,
          jnp_spad_if.spad  vpu_wr1
);

  // Port numbers. The fetch ports come first because they have fixed priority.
  localparam int FETCH_ROW = 0;
  localparam int FETCH_WORD = 1;
  localparam int DMA_WR0 = 2;
  localparam int DMA_WR1 = 3;
  localparam int DMA_RD = 4;
  localparam int DMA_RD1 = 5;
  localparam int VPU_RD = 6;
  localparam int VPU_RD1 = 7;
  localparam int VPU_WR = 8;
  localparam int VPU_WR1 = 9;
  localparam int NUM_PORTS = 10;
  localparam int NUM_FIXED = 2;
  localparam int SCRUB = NUM_PORTS;  // requester number of the scrubber
  localparam int NUM_REQ = NUM_PORTS + 1;
  localparam int REQ_W = $clog2(NUM_REQ);

  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] PORT_AGE_LIMIT = 4'd8;  // waiting cycles before a client is urgent
  localparam logic [AGE_W-1:0] SCRUB_AGE_LIMIT = '1;  // waiting cycles before a scrub read is urgent
  localparam int EXTRA_W = 4;

  // CLIENT PORTS
  logic [   NUM_PORTS-1:0]                      port_valid;
  logic [   NUM_PORTS-1:0]                      port_write;
  logic [   NUM_PORTS-1:0][   SPAD_WADDR_W-1:0] port_addr;
  logic [   NUM_PORTS-1:0][    SPAD_WORD_W-1:0] port_wdata;
  logic [   NUM_PORTS-1:0][SPAD_WORD_BYTES-1:0] port_wmask;
  logic [   NUM_PORTS-1:0]                      port_grant;
  logic [   NUM_PORTS-1:0]                      port_ready;
  logic [   NUM_PORTS-1:0]                      rsp_valid_q;
  logic [   NUM_PORTS-1:0][    SPAD_WORD_W-1:0] rsp_rdata_q;
  logic [   NUM_PORTS-1:0]                      rsp_error_q;

  // INITIALIZATION
  logic                                         init_busy;
  logic [  SPAD_ROW_W-1:0]                      init_row;
  logic                                         accept_en;

  // AGING
  logic [   NUM_PORTS-1:0][          AGE_W-1:0] age;
  logic [   NUM_PORTS-1:0]                      urgent;

  // SCRUBBER
  logic                                         scrub_run;
  logic                                         scrub_pending;
  logic [SPAD_WADDR_W-1:0]                      scrub_addr;
  logic [            15:0]                      scrub_wait;
  logic [            15:0]                      scrub_reload;
  logic                                         scrub_grant;
  logic                                         scrub_request;
  logic [       AGE_W-1:0]                      scrub_age;
  logic                                         scrub_urgent;

  // REQUESTS
  logic [     NUM_REQ-1:0]                      req_valid;
  logic [     NUM_REQ-1:0]                      req_write;
  logic [     NUM_REQ-1:0]                      req_urgent;
  logic [     NUM_REQ-1:0][   SPAD_WADDR_W-1:0] req_addr;
  logic [     NUM_REQ-1:0][    SPAD_WORD_W-1:0] req_wdata;
  logic [     NUM_REQ-1:0][SPAD_WORD_BYTES-1:0] req_wmask;

  // BANKS
  logic [  SPAD_BANKS-1:0][        NUM_REQ-1:0] bank_req;
  logic [  SPAD_BANKS-1:0][        NUM_REQ-1:0] bank_grant;
  logic [  SPAD_BANKS-1:0]                      ram_read;
  logic [  SPAD_BANKS-1:0]                      ram_write;
  logic [  SPAD_BANKS-1:0]                      bank_rsp_valid;
  logic [  SPAD_BANKS-1:0][          REQ_W-1:0] bank_rsp_port;
  logic [  SPAD_BANKS-1:0][    SPAD_WORD_W-1:0] bank_rsp_rdata;
  logic [  SPAD_BANKS-1:0]                      bank_rsp_error;
  logic [  SPAD_BANKS-1:0]                      bank_corrected;
  logic [  SPAD_BANKS-1:0]                      bank_ded;
  logic [  SPAD_BANKS-1:0][   SPAD_WADDR_W-1:0] bank_ded_waddr;

  // ERRORS AND COUNTS
  logic [SPAD_WADDR_W-1:0]                      ded_waddr;
  logic [             4:0]                      ded_count;
  logic [     EXTRA_W-1:0]                      err_extra_q;
  logic [             4:0]                      ce_count;
  logic                                         err_valid_q;
  logic [SPAD_WADDR_W-1:0]                      err_waddr_q;
  logic [             4:0]                      spad_ce_q;

  // CLIENT PORTS
  assign port_valid[FETCH_ROW] = fetch_row.req_valid;
  assign port_write[FETCH_ROW] = fetch_row.req_write;
  assign port_addr[FETCH_ROW] = fetch_row.req_addr;
  assign port_wdata[FETCH_ROW] = fetch_row.req_wdata;
  assign port_wmask[FETCH_ROW] = fetch_row.req_wmask;
  assign fetch_row.req_ready = port_ready[FETCH_ROW];
  assign fetch_row.rsp_valid = rsp_valid_q[FETCH_ROW];
  assign fetch_row.rsp_rdata = rsp_rdata_q[FETCH_ROW];
  assign fetch_row.rsp_error = rsp_error_q[FETCH_ROW];

  assign port_valid[FETCH_WORD] = fetch_word.req_valid;
  assign port_write[FETCH_WORD] = fetch_word.req_write;
  assign port_addr[FETCH_WORD] = fetch_word.req_addr;
  assign port_wdata[FETCH_WORD] = fetch_word.req_wdata;
  assign port_wmask[FETCH_WORD] = fetch_word.req_wmask;
  assign fetch_word.req_ready = port_ready[FETCH_WORD];
  assign fetch_word.rsp_valid = rsp_valid_q[FETCH_WORD];
  assign fetch_word.rsp_rdata = rsp_rdata_q[FETCH_WORD];
  assign fetch_word.rsp_error = rsp_error_q[FETCH_WORD];

  assign port_valid[DMA_WR0] = dma_wr0.req_valid;
  assign port_write[DMA_WR0] = dma_wr0.req_write;
  assign port_addr[DMA_WR0] = dma_wr0.req_addr;
  assign port_wdata[DMA_WR0] = dma_wr0.req_wdata;
  assign port_wmask[DMA_WR0] = dma_wr0.req_wmask;
  assign dma_wr0.req_ready = port_ready[DMA_WR0];
  assign dma_wr0.rsp_valid = rsp_valid_q[DMA_WR0];
  assign dma_wr0.rsp_rdata = rsp_rdata_q[DMA_WR0];
  assign dma_wr0.rsp_error = rsp_error_q[DMA_WR0];

  assign port_valid[DMA_WR1] = dma_wr1.req_valid;
  assign port_write[DMA_WR1] = dma_wr1.req_write;
  assign port_addr[DMA_WR1] = dma_wr1.req_addr;
  assign port_wdata[DMA_WR1] = dma_wr1.req_wdata;
  assign port_wmask[DMA_WR1] = dma_wr1.req_wmask;
  assign dma_wr1.req_ready = port_ready[DMA_WR1];
  assign dma_wr1.rsp_valid = rsp_valid_q[DMA_WR1];
  assign dma_wr1.rsp_rdata = rsp_rdata_q[DMA_WR1];
  assign dma_wr1.rsp_error = rsp_error_q[DMA_WR1];

  assign port_valid[DMA_RD] = dma_rd.req_valid;
  assign port_write[DMA_RD] = dma_rd.req_write;
  assign port_addr[DMA_RD] = dma_rd.req_addr;
  assign port_wdata[DMA_RD] = dma_rd.req_wdata;
  assign port_wmask[DMA_RD] = dma_rd.req_wmask;
  assign dma_rd.req_ready = port_ready[DMA_RD];
  assign dma_rd.rsp_valid = rsp_valid_q[DMA_RD];
  assign dma_rd.rsp_rdata = rsp_rdata_q[DMA_RD];
  assign dma_rd.rsp_error = rsp_error_q[DMA_RD];

  assign port_valid[DMA_RD1] = dma_rd1.req_valid;
  assign port_write[DMA_RD1] = dma_rd1.req_write;
  assign port_addr[DMA_RD1] = dma_rd1.req_addr;
  assign port_wdata[DMA_RD1] = dma_rd1.req_wdata;
  assign port_wmask[DMA_RD1] = dma_rd1.req_wmask;
  assign dma_rd1.req_ready = port_ready[DMA_RD1];
  assign dma_rd1.rsp_valid = rsp_valid_q[DMA_RD1];
  assign dma_rd1.rsp_rdata = rsp_rdata_q[DMA_RD1];
  assign dma_rd1.rsp_error = rsp_error_q[DMA_RD1];

  assign port_valid[VPU_RD] = vpu_rd.req_valid;
  assign port_write[VPU_RD] = vpu_rd.req_write;
  assign port_addr[VPU_RD] = vpu_rd.req_addr;
  assign port_wdata[VPU_RD] = vpu_rd.req_wdata;
  assign port_wmask[VPU_RD] = vpu_rd.req_wmask;
  assign vpu_rd.req_ready = port_ready[VPU_RD];
  assign vpu_rd.rsp_valid = rsp_valid_q[VPU_RD];
  assign vpu_rd.rsp_rdata = rsp_rdata_q[VPU_RD];
  assign vpu_rd.rsp_error = rsp_error_q[VPU_RD];

  assign port_valid[VPU_RD1] = vpu_rd1.req_valid;
  assign port_write[VPU_RD1] = vpu_rd1.req_write;
  assign port_addr[VPU_RD1] = vpu_rd1.req_addr;
  assign port_wdata[VPU_RD1] = vpu_rd1.req_wdata;
  assign port_wmask[VPU_RD1] = vpu_rd1.req_wmask;
  assign vpu_rd1.req_ready = port_ready[VPU_RD1];
  assign vpu_rd1.rsp_valid = rsp_valid_q[VPU_RD1];
  assign vpu_rd1.rsp_rdata = rsp_rdata_q[VPU_RD1];
  assign vpu_rd1.rsp_error = rsp_error_q[VPU_RD1];

  assign port_valid[VPU_WR] = vpu_wr.req_valid;
  assign port_write[VPU_WR] = vpu_wr.req_write;
  assign port_addr[VPU_WR] = vpu_wr.req_addr;
  assign port_wdata[VPU_WR] = vpu_wr.req_wdata;
  assign port_wmask[VPU_WR] = vpu_wr.req_wmask;
  assign vpu_wr.req_ready = port_ready[VPU_WR];
  assign vpu_wr.rsp_valid = rsp_valid_q[VPU_WR];
  assign vpu_wr.rsp_rdata = rsp_rdata_q[VPU_WR];
  assign vpu_wr.rsp_error = rsp_error_q[VPU_WR];

  assign port_valid[VPU_WR1] = vpu_wr1.req_valid;
  assign port_write[VPU_WR1] = vpu_wr1.req_write;
  assign port_addr[VPU_WR1] = vpu_wr1.req_addr;
  assign port_wdata[VPU_WR1] = vpu_wr1.req_wdata;
  assign port_wmask[VPU_WR1] = vpu_wr1.req_wmask;
  assign vpu_wr1.req_ready = port_ready[VPU_WR1];
  assign vpu_wr1.rsp_valid = rsp_valid_q[VPU_WR1];
  assign vpu_wr1.rsp_rdata = rsp_rdata_q[VPU_WR1];
  assign vpu_wr1.rsp_error = rsp_error_q[VPU_WR1];

  // INITIALIZATION
  // Row 0 is also written while reset is held, which is harmless because it is written again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row  <= '0;
    end else if (init_busy) begin
      init_row <= init_row + 1'b1;
      if (&init_row) init_busy <= 1'b0;
    end
  end

  assign csr.spad_init_done = !init_busy;

  // The arbiters see init_busy alone, which is set from the first reset edge on, and rst_n only
  // masks the readies on their way out, to keep the late reset input out of the bank arbiters.
  // A bank may still grant in the first reset cycle, which is harmless because its valids are
  // reset at that edge.
  assign accept_en = !init_busy;

  // AGING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!port_valid[p] || port_grant[p] || init_busy) begin
          age[p] <= '0;
        end else if (age[p] != PORT_AGE_LIMIT) begin
          age[p] <= age[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_urgent
    assign urgent[p] = age[p] == PORT_AGE_LIMIT;
  end

  // SCRUBBER
  // The wait counts up from the last request and is compared with the interval, so a lower
  // SCRUB_INTERVAL takes effect at once. It starts full, so the first read goes at INIT_DONE.
  assign scrub_run = csr.scrub_en && !init_busy;
  assign scrub_reload = csr.scrub_interval == '0 ? '0 : csr.scrub_interval - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending <= 1'b0;
      scrub_addr    <= '0;
      scrub_wait    <= '1;
    end else begin
      if (scrub_grant) begin
        scrub_pending <= 1'b0;
        scrub_addr    <= scrub_addr + 1'b1;
      end
      if (scrub_run) begin
        if (scrub_wait < scrub_reload) begin
          scrub_wait <= scrub_wait + 1'b1;
        end else if (!scrub_pending || scrub_grant) begin
          scrub_pending <= 1'b1;
          scrub_wait    <= '0;
        end
      end
    end
  end

  // SCRUB AGING
  assign scrub_request = accept_en && scrub_pending && scrub_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_age <= '0;
    end else if (!scrub_request || scrub_grant) begin
      scrub_age <= '0;
    end else if (!scrub_urgent) begin
      scrub_age <= scrub_age + 1'b1;
    end
  end

  assign scrub_urgent = scrub_age == SCRUB_AGE_LIMIT;

  // REQUESTS
  always_comb begin
    req_valid = '0;
    if (accept_en) req_valid = {scrub_request, port_valid};
  end

  assign req_write = {1'b0, port_write};
  assign req_urgent = {scrub_urgent, urgent};
  assign req_addr[SCRUB] = scrub_addr;
  assign req_addr[NUM_PORTS-1:0] = port_addr;
  assign req_wdata[SCRUB] = '0;
  assign req_wdata[NUM_PORTS-1:0] = port_wdata;
  assign req_wmask[SCRUB] = '0;
  assign req_wmask[NUM_PORTS-1:0] = port_wmask;

  always_comb begin
    for (int b = 0; b < SPAD_BANKS; b++) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bank_req[b][r] = req_valid[r] && spad_bank(req_addr[r]) == SPAD_BANK_W'(b);
      end
    end
  end

  always_comb begin
    port_grant  = '0;
    scrub_grant = 1'b0;
    for (int b = 0; b < SPAD_BANKS; b++) begin
      port_grant |= bank_grant[b][NUM_PORTS-1:0];
      scrub_grant |= bank_grant[b][SCRUB];
    end
  end

  assign port_ready = rst_n ? port_grant : '0;

  // BANKS
  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    logic [ SPAD_ROW_W-1:0] ram_addr;
    logic [SPAD_CODE_W-1:0] ram_wdata;
    logic [SPAD_CODE_W-1:0] ram_rdata;

    jnp_spad_bank #(
        .NUM_REQ  (NUM_REQ),
        .NUM_FIXED(NUM_FIXED)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (bank_req[b]),
        .req_write (req_write),
        .req_urgent(req_urgent),
        .req_addr  (req_addr),
        .req_wdata (req_wdata),
        .req_wmask (req_wmask),
        .grant     (bank_grant[b]),
        .init_busy (init_busy),
        .init_row  (init_row),
        .ram_read  (ram_read[b]),
        .ram_write (ram_write[b]),
        .ram_addr  (ram_addr),
        .ram_wdata (ram_wdata),
        .ram_rdata (ram_rdata),
        .rsp_valid (bank_rsp_valid[b]),
        .rsp_port  (bank_rsp_port[b]),
        .rsp_rdata (bank_rsp_rdata[b]),
        .rsp_error (bank_rsp_error[b]),
        .corrected (bank_corrected[b]),
        .ded_valid (bank_ded[b]),
        .ded_waddr (bank_ded_waddr[b])
    );

    jnp_ram_sp #(
        .WIDTH(SPAD_CODE_W),
        .DEPTH(SPAD_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_read[b] || ram_write[b]),
        .we   (ram_write[b]),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );
  end

  // READ RESPONSES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rsp_valid_q[p] <= 1'b0;
        for (int b = 0; b < SPAD_BANKS; b++) begin
          if (bank_rsp_valid[b] && bank_rsp_port[b] == REQ_W'(p)) rsp_valid_q[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < SPAD_BANKS; b++) begin
        if (bank_rsp_valid[b] && bank_rsp_port[b] == REQ_W'(p)) begin
          rsp_rdata_q[p] <= bank_rsp_rdata[b];
          rsp_error_q[p] <= bank_rsp_error[b];
        end
      end
    end
  end

  // ERROR REPORT
  // The lowest bank is reported when several find an uncorrectable word in one cycle, and the
  // others are counted in extra. Sixteen banks leave at most fifteen, so extra never saturates.
  always_comb begin
    ded_waddr = '0;
    ded_count = '0;
    for (int b = SPAD_BANKS - 1; b >= 0; b--) begin
      if (bank_ded[b]) ded_waddr = bank_ded_waddr[b];
      ded_count += 5'(bank_ded[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_extra_q <= '0;
    end else begin
      err_valid_q <= |bank_ded;
      err_extra_q <= |bank_ded ? EXTRA_W'(ded_count - 1'b1) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|bank_ded) err_waddr_q <= ded_waddr;
  end

  assign err.valid = err_valid_q;
  assign err.code  = ERR_SPAD_DED;
  assign err.addr  = AXI_ADDR_W'({err_waddr_q, 4'b0000});
  assign err.extra = err_extra_q;

  // CORRECTION COUNT
  always_comb begin
    ce_count = '0;
    for (int b = 0; b < SPAD_BANKS; b++) ce_count += 5'(bank_corrected[b]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad_ce_q <= '0;
    end else begin
      spad_ce_q <= ce_count;
    end
  end

  assign stats.spad_ce = spad_ce_q;

  // BACKDOOR
  // A generate block cannot be indexed by a variable, so the bank is picked by a case.
`ifndef SYNTHESIS
  task automatic bank_read(input logic [SPAD_WADDR_W-1:0] waddr,
                           output logic [SPAD_CODE_W-1:0] code);
    logic [SPAD_ROW_W-1:0] row;
    row = spad_row(waddr);
    case (spad_bank(
        waddr
    ))
      4'd0: g_bank[0].u_ram.backdoor_read(row, code);
      4'd1: g_bank[1].u_ram.backdoor_read(row, code);
      4'd2: g_bank[2].u_ram.backdoor_read(row, code);
      4'd3: g_bank[3].u_ram.backdoor_read(row, code);
      4'd4: g_bank[4].u_ram.backdoor_read(row, code);
      4'd5: g_bank[5].u_ram.backdoor_read(row, code);
      4'd6: g_bank[6].u_ram.backdoor_read(row, code);
      4'd7: g_bank[7].u_ram.backdoor_read(row, code);
      4'd8: g_bank[8].u_ram.backdoor_read(row, code);
      4'd9: g_bank[9].u_ram.backdoor_read(row, code);
      4'd10: g_bank[10].u_ram.backdoor_read(row, code);
      4'd11: g_bank[11].u_ram.backdoor_read(row, code);
      4'd12: g_bank[12].u_ram.backdoor_read(row, code);
      4'd13: g_bank[13].u_ram.backdoor_read(row, code);
      4'd14: g_bank[14].u_ram.backdoor_read(row, code);
      default: g_bank[15].u_ram.backdoor_read(row, code);
    endcase
  endtask

  task automatic bank_write(input logic [SPAD_WADDR_W-1:0] waddr,
                            input logic [SPAD_CODE_W-1:0] code);
    logic [SPAD_ROW_W-1:0] row;
    row = spad_row(waddr);
    case (spad_bank(
        waddr
    ))
      4'd0: g_bank[0].u_ram.backdoor_write(row, code);
      4'd1: g_bank[1].u_ram.backdoor_write(row, code);
      4'd2: g_bank[2].u_ram.backdoor_write(row, code);
      4'd3: g_bank[3].u_ram.backdoor_write(row, code);
      4'd4: g_bank[4].u_ram.backdoor_write(row, code);
      4'd5: g_bank[5].u_ram.backdoor_write(row, code);
      4'd6: g_bank[6].u_ram.backdoor_write(row, code);
      4'd7: g_bank[7].u_ram.backdoor_write(row, code);
      4'd8: g_bank[8].u_ram.backdoor_write(row, code);
      4'd9: g_bank[9].u_ram.backdoor_write(row, code);
      4'd10: g_bank[10].u_ram.backdoor_write(row, code);
      4'd11: g_bank[11].u_ram.backdoor_write(row, code);
      4'd12: g_bank[12].u_ram.backdoor_write(row, code);
      4'd13: g_bank[13].u_ram.backdoor_write(row, code);
      4'd14: g_bank[14].u_ram.backdoor_write(row, code);
      default: g_bank[15].u_ram.backdoor_write(row, code);
    endcase
  endtask

  // The stored data is returned as it is, without its check bits.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic backdoor_read(input logic [SPAD_WADDR_W-1:0] waddr,
                               output logic [SPAD_WORD_W-1:0] data);
    logic [SPAD_CODE_W-1:0] code;
    bank_read(waddr, code);
    data = code[SPAD_WORD_W-1:0];
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic backdoor_write(input logic [SPAD_WADDR_W-1:0] waddr,
                                input logic [SPAD_WORD_W-1:0] data);
    logic [ SPAD_CODE_W-1:0] code;
    logic [SPAD_CHECK_W-2:0] hamming;
    hamming = '0;
    for (int i = 0; i < SPAD_WORD_W; i++) begin
      if (data[i]) hamming ^= jnp_secded_pkg::SECDED137_COLUMN[i];
    end
    code = {^{hamming, data}, hamming, data};
    bank_write(waddr, code);
  endtask

  task automatic backdoor_flip(input logic [SPAD_WADDR_W-1:0] waddr, input logic [7:0] bit_index);
    logic [SPAD_CODE_W-1:0] code;
    bank_read(waddr, code);
    code[bit_index] = ~code[bit_index];
    bank_write(waddr, code);
  endtask
`endif

endmodule
