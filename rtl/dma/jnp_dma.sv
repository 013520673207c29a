// DMA engine: 4-D loads, stores and descriptor fetches over the AXI4 manager port.
module jnp_dma
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // AXI4 manager
    output logic              [  AXI_ID_W-1:0] m_axi_awid,
    output logic              [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic              [           7:0] m_axi_awlen,
    output logic              [           2:0] m_axi_awsize,
    output logic              [           1:0] m_axi_awburst,
    output logic              [           3:0] m_axi_awcache,
    output logic              [           2:0] m_axi_awprot,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic              [AXI_DATA_W-1:0] m_axi_wdata,
    output logic              [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                               m_axi_wlast,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    input  logic              [  AXI_ID_W-1:0] m_axi_bid,
    input  logic              [           1:0] m_axi_bresp,
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready,
    output logic              [  AXI_ID_W-1:0] m_axi_arid,
    output logic              [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic              [           7:0] m_axi_arlen,
    output logic              [           2:0] m_axi_arsize,
    output logic              [           1:0] m_axi_arburst,
    output logic              [           3:0] m_axi_arcache,
    output logic              [           2:0] m_axi_arprot,
    output logic                               m_axi_arvalid,
    input  logic                               m_axi_arready,
    input  logic              [  AXI_ID_W-1:0] m_axi_rid,
    input  logic              [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic              [           1:0] m_axi_rresp,
    // verilator lint_off UNUSEDSIGNAL
    // Beats are counted per ID, so RLAST is only checked by the bound checker.
    input  logic                               m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               m_axi_rvalid,
    output logic                               m_axi_rready,
    // command processor and scratchpad
           jnp_dma_if.dma                      dma,
           jnp_spad_if.client                  spad_wr0,
           jnp_spad_if.client                  spad_wr1,
           jnp_spad_if.client                  spad_rd,
           jnp_spad_if.client                  spad_rd1,
           jnp_err_if.src                      err
);

  typedef struct packed {
    xfer_t      xfer;
    logic [3:0] tag;
  } queued_t;

  // RESET AND DRAIN
  logic live;
  logic halted;  // own error reported, waiting for flush
  logic cleanup;  // drain still running after flush fell
  logic drain;
  logic stop;
  logic rd_err_detect;
  logic wr_err_detect;
  logic [AXI_ADDR_W-1:0] rd_err_addr;
  logic [AXI_ADDR_W-1:0] wr_err_addr;
  logic idle_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign drain = dma.flush || halted || cleanup;
  assign stop  = drain || rd_err_detect || wr_err_detect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted  <= 1'b0;
      cleanup <= 1'b0;
    end else begin
      if (dma.flush) begin
        halted <= 1'b0;
      end else if (rd_err_detect || wr_err_detect) begin
        halted <= 1'b1;
      end
      if (dma.flush || halted) begin
        cleanup <= 1'b1;
      end else if (idle_now) begin
        cleanup <= 1'b0;
      end
    end
  end

  // ERROR REPORT
  // Every error is reported, also while draining, so that the command processor counts the
  // later ones. Its address is read one cycle after detection, and a read wins over a write
  // found in the same cycle, which is counted in extra.
  logic report;
  logic report_read;
  logic report_both;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report <= 1'b0;
      err.valid <= 1'b0;
      err.extra <= '0;
    end else begin
      report <= rd_err_detect || wr_err_detect;
      err.valid <= report;
      err.extra <= {3'b000, report && report_both};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_err_detect || wr_err_detect) begin
      report_read <= rd_err_detect;
      report_both <= rd_err_detect && wr_err_detect;
    end
    if (report) begin
      err.code <= report_read ? ERR_AXI_READ : ERR_AXI_WRITE;
      err.addr <= report_read ? rd_err_addr : wr_err_addr;
    end
  end

  // TRANSFER QUEUES
  // While draining, transfers and fetches are taken and dropped.
  logic    accept_drop;
  logic    ld_in_ready;
  logic    st_in_ready;
  queued_t queued_in;
  logic    ld_q_valid;
  logic    ld_q_ready;
  queued_t ld_q;
  logic    st_q_valid;
  logic    st_q_ready;
  queued_t st_q;

  assign accept_drop = dma.flush || halted;
  assign queued_in = '{xfer: dma.xfer, tag: dma.xfer_tag};
  assign dma.xfer_ready = live && !(cleanup && !accept_drop) &&
      (accept_drop || (dma.xfer.store ? st_in_ready : ld_in_ready));

  jnp_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(2)
  ) u_ld_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain),
      .in_valid (dma.xfer_valid && dma.xfer_ready && !dma.xfer.store),
      .in_ready (ld_in_ready),
      .in_data  (queued_in),
      .out_valid(ld_q_valid),
      .out_ready(ld_q_ready),
      .out_data (ld_q),
      .count    ()
  );

  jnp_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(2)
  ) u_st_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drain),
      .in_valid (dma.xfer_valid && dma.xfer_ready && dma.xfer.store),
      .in_ready (st_in_ready),
      .in_data  (queued_in),
      .out_valid(st_q_valid),
      .out_ready(st_q_ready),
      .out_data (st_q),
      .count    ()
  );

  // DESCRIPTOR FETCH
  logic                  desc_pending;
  logic                  desc_taken;
  logic [AXI_ADDR_W-1:0] desc_addr;

  assign dma.desc_ready = live && !(cleanup && !accept_drop) && !desc_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      desc_pending <= 1'b0;
    end else if (dma.desc_valid && dma.desc_ready) begin
      desc_pending <= 1'b1;
    end else if (desc_taken) begin
      desc_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dma.desc_valid && dma.desc_ready) desc_addr <= dma.desc_addr;
  end

  // LOAD PATH
  localparam int LOAD_CREDITS = 4;

  logic                        ld_plan_valid;
  logic                        ld_plan_ready;
  row_plan_t                   ld_plan;
  logic                        ld_rows_busy;
  logic                        ld_burst_valid;
  logic                        ld_burst_ready;
  burst_t                      ld_burst;
  logic                        ld_bursts_busy;
  logic                        beat_valid;
  logic       [AXI_DATA_W-1:0] beat_data;
  logic                        beat_ok;
  beat_info_t                  beat_info;
  logic                        beat_release;
  logic                        rd_idle;
  logic                        ld_done_valid;
  logic                        ld_done_ready;
  logic       [           3:0] ld_done_tag;
  logic                        ld_idle;

  jnp_dma_rows #(
      .STORE(1'b0)
  ) u_ld_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .purge     (drain),
      .xfer_valid(ld_q_valid),
      .xfer_ready(ld_q_ready),
      .xfer      (ld_q.xfer),
      .xfer_tag  (ld_q.tag),
      .plan_valid(ld_plan_valid),
      .plan_ready(ld_plan_ready),
      .plan      (ld_plan),
      .busy      (ld_rows_busy)
  );

  jnp_dma_bursts u_ld_bursts (
      .clk        (clk),
      .rst_n      (rst_n),
      .purge      (drain),
      .plan_valid (ld_plan_valid),
      .plan_ready (ld_plan_ready),
      .plan       (ld_plan),
      .burst_valid(ld_burst_valid),
      .burst_ready(ld_burst_ready),
      .burst      (ld_burst),
      .busy       (ld_bursts_busy)
  );

  jnp_dma_rd #(
      .CREDITS(LOAD_CREDITS)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .stop           (stop),
      .drain          (drain),
      .flush          (dma.flush),
      .burst_valid    (ld_burst_valid),
      .burst_ready    (ld_burst_ready),
      .burst          (ld_burst),
      .desc_valid     (desc_pending),
      .desc_ready     (desc_taken),
      .desc_addr      (desc_addr),
      .desc_beat_valid(dma.desc_beat_valid),
      .desc_beat      (dma.desc_beat),
      .desc_beat_last (dma.desc_beat_last),
      .desc_beat_error(dma.desc_beat_error),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .beat_ok        (beat_ok),
      .beat_info      (beat_info),
      .beat_release   (beat_release),
      .err_detect     (rd_err_detect),
      .err_addr       (rd_err_addr),
      .idle           (rd_idle)
  );

  jnp_dma_ld #(
      .CREDITS(LOAD_CREDITS)
  ) u_ld (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain       (drain),
      .beat_valid  (beat_valid),
      .beat_data   (beat_data),
      .beat_ok     (beat_ok),
      .beat_info   (beat_info),
      .beat_release(beat_release),
      .done_valid  (ld_done_valid),
      .done_ready  (ld_done_ready),
      .done_tag    (ld_done_tag),
      .spad_wr0    (spad_wr0),
      .spad_wr1    (spad_wr1),
      .idle        (ld_idle)
  );

  // STORE PATH
  // Each store row goes both to the burst splitter and to the scratchpad reader.
  logic                       st_plan_valid;
  logic                       st_plan_ready;
  row_plan_t                  st_plan;
  logic                       st_rows_busy;
  logic                       aw_plan_ready;
  logic                       rd_plan_ready;
  logic                       aw_plan_taken;
  logic                       rd_plan_taken;
  logic                       st_burst_valid;
  logic                       st_burst_ready;
  burst_t                     st_burst;
  logic                       st_bursts_busy;
  logic                       wbeat_valid;
  logic                       wbeat_ready;
  logic      [AXI_DATA_W-1:0] wbeat_data;
  logic      [AXI_STRB_W-1:0] wbeat_strb;
  logic                       st_idle;
  logic                       st_done_valid;
  logic                       st_done_ready;
  logic      [           3:0] st_done_tag;
  logic                       wr_idle;

  jnp_dma_rows #(
      .STORE(1'b1)
  ) u_st_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .purge     (drain),
      .xfer_valid(st_q_valid),
      .xfer_ready(st_q_ready),
      .xfer      (st_q.xfer),
      .xfer_tag  (st_q.tag),
      .plan_valid(st_plan_valid),
      .plan_ready(st_plan_ready),
      .plan      (st_plan),
      .busy      (st_rows_busy)
  );

  assign st_plan_ready = (aw_plan_taken || aw_plan_ready) && (rd_plan_taken || rd_plan_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || drain || st_plan_ready) begin
      aw_plan_taken <= 1'b0;
      rd_plan_taken <= 1'b0;
    end else begin
      aw_plan_taken <= aw_plan_taken || (st_plan_valid && aw_plan_ready);
      rd_plan_taken <= rd_plan_taken || (st_plan_valid && rd_plan_ready);
    end
  end

  jnp_dma_bursts u_st_bursts (
      .clk        (clk),
      .rst_n      (rst_n),
      .purge      (drain),
      .plan_valid (st_plan_valid && !aw_plan_taken),
      .plan_ready (aw_plan_ready),
      .plan       (st_plan),
      .burst_valid(st_burst_valid),
      .burst_ready(st_burst_ready),
      .burst      (st_burst),
      .busy       (st_bursts_busy)
  );

  jnp_dma_st u_st (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain      (drain),
      .plan_valid (st_plan_valid && !rd_plan_taken),
      .plan_ready (rd_plan_ready),
      .plan       (st_plan),
      .spad_rd0   (spad_rd),
      .spad_rd1   (spad_rd1),
      .wbeat_valid(wbeat_valid),
      .wbeat_ready(wbeat_ready),
      .wbeat_data (wbeat_data),
      .wbeat_strb (wbeat_strb),
      .idle       (st_idle)
  );

  jnp_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .stop         (stop),
      .drain        (drain),
      .burst_valid  (st_burst_valid),
      .burst_ready  (st_burst_ready),
      .burst        (st_burst),
      .wbeat_valid  (wbeat_valid),
      .wbeat_ready  (wbeat_ready),
      .wbeat_data   (wbeat_data),
      .wbeat_strb   (wbeat_strb),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .done_valid   (st_done_valid),
      .done_ready   (st_done_ready),
      .done_tag     (st_done_tag),
      .err_detect   (wr_err_detect),
      .err_addr     (wr_err_addr),
      .idle         (wr_idle)
  );

  // CONSTANT AXI FIELDS
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot  = '0;
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot  = '0;

  // COMPLETION
  // Loads and stores finish in order within their own kind and take turns on the done port.
  logic prefer_store;
  logic grant_store;

  assign grant_store   = st_done_valid && (!ld_done_valid || prefer_store);
  assign ld_done_ready = drain || !grant_store;
  assign st_done_ready = drain || grant_store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_store  <= 1'b0;
      dma.xfer_done <= 1'b0;
    end else begin
      if (ld_done_valid && st_done_valid) prefer_store <= !grant_store;
      dma.xfer_done <= !drain && (ld_done_valid || st_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (ld_done_valid || st_done_valid) begin
      dma.xfer_done_tag <= grant_store ? st_done_tag : ld_done_tag;
    end
  end

  // IDLE
  assign idle_now = !ld_q_valid && !st_q_valid && !desc_pending && !ld_rows_busy &&
      !ld_bursts_busy && rd_idle && ld_idle && !st_rows_busy && !st_bursts_busy && st_idle &&
      wr_idle && !report && !err.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma.idle <= 1'b0;
    end else begin
      dma.idle <= idle_now;
    end
  end

endmodule
