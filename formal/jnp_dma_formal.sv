// Burst, reorder-buffer and drain checks of jnp_dma against a free AXI memory for the proof.
module jnp_dma_formal
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter string CHECK = "reads"  // property group: reads, writes, drain or abort
) (
    input logic                    clk,
    input logic                    rst_n,
    // AXI4 memory
    input logic                    m_axi_awready,
    input logic                    m_axi_wready,
    input logic  [   AXI_ID_W-1:0] m_axi_bid,
    input logic  [            1:0] m_axi_bresp,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_arready,
    input logic  [   AXI_ID_W-1:0] m_axi_rid,
    input logic  [            1:0] m_axi_rresp,
    input logic                    m_axi_rvalid,
    // command processor
    input logic                    xfer_valid,
    input xfer_t                   xfer,
    input logic  [            3:0] xfer_tag,
    input logic                    desc_valid,
    input logic  [ AXI_ADDR_W-1:0] desc_addr,
    input logic                    flush,
    // scratchpad
    input logic  [            3:0] spad_ready,
    input logic  [SPAD_WORD_W-1:0] spad_rdata,
    input logic  [            1:0] spad_error,
    // tracked reorder buffer entry
    input logic  [ ROB_ADDR_W-1:0] rob_watch
);

  // AXI PORT
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic                  m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic                  m_axi_arvalid;
  logic                  m_axi_rready;
  logic                  m_axi_rlast;

  jnp_dma_if dma ();
  jnp_spad_if spad_wr0 ();
  jnp_spad_if spad_wr1 ();
  jnp_spad_if spad_rd ();
  jnp_spad_if spad_rd1 ();
  jnp_err_if err ();

  assign dma.xfer_valid = xfer_valid;
  assign dma.xfer = xfer;
  assign dma.xfer_tag = xfer_tag;
  assign dma.desc_valid = desc_valid;
  assign dma.desc_addr = desc_addr;
  assign dma.flush = flush;

  jnp_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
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
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .dma          (dma),
      .spad_wr0     (spad_wr0),
      .spad_wr1     (spad_wr1),
      .spad_rd      (spad_rd),
      .spad_rd1     (spad_rd1),
      .err          (err)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset :
  assume property (@(posedge clk) started || !rst_n);

  // FLUSH
  // The command processor holds flush for at least four cycles and until the engine reports idle.
  logic [1:0] flush_age;
  logic       flush_last;
  logic       idle_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_age  <= '0;
      flush_last <= 1'b0;
      idle_last  <= 1'b0;
    end else begin
      flush_age  <= !flush ? '0 : flush_age == 2'd3 ? flush_age : flush_age + 1'b1;
      flush_last <= flush;
      idle_last  <= dma.idle;
    end
  end

  m_flush_held :
  assume property (@(posedge clk) !rst_n || !flush_last || flush || idle_last && flush_age == 2'd3);

  // SCRATCHPAD
  // A port takes a request when it is ready, and a read returns SPAD_RD_LATENCY cycles later.
  logic [SPAD_RD_LATENCY-1:0] rd_pipe;
  logic [SPAD_RD_LATENCY-1:0] rd1_pipe;

  assign spad_wr0.req_ready = spad_ready[0] && spad_wr0.req_valid && rst_n;
  assign spad_wr1.req_ready = spad_ready[1] && spad_wr1.req_valid && rst_n;
  assign spad_rd.req_ready  = spad_ready[2] && spad_rd.req_valid && rst_n;
  assign spad_rd1.req_ready = spad_ready[3] && spad_rd1.req_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pipe  <= '0;
      rd1_pipe <= '0;
    end else begin
      rd_pipe  <= {rd_pipe[SPAD_RD_LATENCY-2:0], spad_rd.req_ready && !spad_rd.req_write};
      rd1_pipe <= {rd1_pipe[SPAD_RD_LATENCY-2:0], spad_rd1.req_ready && !spad_rd1.req_write};
    end
  end

  assign spad_rd.rsp_valid  = rd_pipe[SPAD_RD_LATENCY-1];
  assign spad_rd1.rsp_valid = rd1_pipe[SPAD_RD_LATENCY-1];
  assign spad_rd.rsp_rdata  = spad_rdata;
  assign spad_rd1.rsp_rdata = spad_rdata;
  assign spad_rd.rsp_error  = spad_error[0];
  assign spad_rd1.rsp_error = spad_error[1];
  assign spad_wr0.rsp_valid = 1'b0;
  assign spad_wr1.rsp_valid = 1'b0;
  assign spad_wr0.rsp_rdata = '0;
  assign spad_wr1.rsp_rdata = '0;
  assign spad_wr0.rsp_error = 1'b0;
  assign spad_wr1.rsp_error = 1'b0;

  // READ BURSTS
  // The memory returns the beats of each ID in order, ends each burst with RLAST, and answers
  // only an ID that has beats owed.
  logic [DMA_RD_BURSTS-1:0][4:0] beats_owed;
  logic                          ar_take;
  logic                          r_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign m_axi_rlast = beats_owed[RD_SLOT_W'(m_axi_rid)] == 5'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= '0;
    end else begin
      for (int id = 0; id < DMA_RD_BURSTS; id++) begin
        if (ar_take && m_axi_arid == AXI_ID_W'(id)) beats_owed[id] <= m_axi_arlen[4:0] + 1'b1;
        else if (r_take && m_axi_rid == AXI_ID_W'(id)) beats_owed[id] <= beats_owed[id] - 1'b1;
      end
    end
  end

  m_r_owed :
  assume property (@(posedge clk) !m_axi_rvalid || m_axi_rid < AXI_ID_W'(DMA_RD_BURSTS) &&
                   beats_owed[RD_SLOT_W'(m_axi_rid)] != '0);

  // WRITE BURSTS
  // A burst counts from its first cycle of AWVALID, because its W beats may go out before AWREADY.
  // The memory answers B only for a burst whose AW and last W beat it has both taken.
  localparam int AW_PTR_W = $clog2(DMA_WR_BURSTS);
  localparam logic [1:0] ID_IDLE = 2'd0, ID_ADDRESSED = 2'd1, ID_WRITTEN = 2'd2;

  logic [DMA_WR_BURSTS-1:0][        1:0] id_state;
  logic [DMA_WR_BURSTS-1:0][WR_ID_W-1:0] aw_order_id;
  logic [DMA_WR_BURSTS-1:0][        3:0] aw_order_len;
  logic [     AW_PTR_W-1:0]              aw_head;
  logic [       AW_PTR_W:0]              aw_count;
  logic [              3:0]              w_beat;
  logic                                  aw_waiting;
  logic                                  aw_issue;
  logic                                  w_take;
  logic                                  b_take;

  assign aw_issue = m_axi_awvalid && !aw_waiting;
  assign w_take   = m_axi_wvalid && m_axi_wready;
  assign b_take   = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_state   <= '0;
      aw_head    <= '0;
      aw_count   <= '0;
      w_beat     <= '0;
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (aw_issue) begin
        aw_order_id[AW_PTR_W'(aw_head+aw_count)] <= WR_ID_W'(m_axi_awid);
        aw_order_len[AW_PTR_W'(aw_head+aw_count)] <= m_axi_awlen[3:0];
        id_state[WR_ID_W'(m_axi_awid)] <= ID_ADDRESSED;
      end
      if (w_take && m_axi_wlast) begin
        id_state[aw_order_id[aw_head]] <= ID_WRITTEN;
        aw_head <= aw_head + 1'b1;
      end
      aw_count <= aw_count + (AW_PTR_W + 1)'(aw_issue) - (AW_PTR_W + 1)'(w_take && m_axi_wlast);
      if (w_take) w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
      if (b_take) id_state[WR_ID_W'(m_axi_bid)] <= ID_IDLE;
    end
  end

  m_b_written :
  assume property (@(posedge clk) !m_axi_bvalid || m_axi_bid < AXI_ID_W'(DMA_WR_BURSTS) &&
                   id_state[WR_ID_W'(m_axi_bid)] == ID_WRITTEN &&
                   !(m_axi_awvalid && m_axi_awid == m_axi_bid));

  // FAILED JOB
  // As in the bound checker, a drain starts with flush or with the engine's own error report and
  // ends when flush falls.
  logic draining;
  logic flush_q;
  logic aw_held;
  logic ar_held;
  logic w_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
      flush_q  <= 1'b0;
      aw_held  <= 1'b0;
      ar_held  <= 1'b0;
      w_held   <= 1'b0;
    end else begin
      flush_q <= flush;
      if (flush || err.valid) draining <= 1'b1;
      else if (flush_q) draining <= 1'b0;
      aw_held <= m_axi_awvalid && !m_axi_awready;
      ar_held <= m_axi_arvalid && !m_axi_arready;
      w_held  <= m_axi_wvalid && !m_axi_wready;
    end
  end

  // REORDER BUFFER ENTRY
  // One entry, picked freely at the start and kept, is full from the R beat that lands in it to
  // the read or drop that takes it out.
  logic [ROB_ADDR_W-1:0] last_watch;
  logic                  rob_full;
  logic                  rob_write;
  logic                  rob_read;
  logic                  rob_drop;
  logic                  rob_alloc;

  always_ff @(posedge clk) last_watch <= rob_watch;

  m_watch_kept :
  assume property (@(posedge clk) !started || rob_watch == last_watch);
  m_watch_range :
  assume property (@(posedge clk) rob_watch[ROB_ADDR_W-1:4] < RD_SLOT_W'(DMA_RD_BURSTS));

  assign rob_write = u_dma.u_rd.r_valid_q &&
      {u_dma.u_rd.r_slot_q, u_dma.u_rd.r_landed} == rob_watch;
  assign rob_read = u_dma.u_rd.rob_re && u_dma.u_rd.rob_raddr == rob_watch;
  // A landed burst is dropped whole, from the current beat to its last.
  assign rob_drop = u_dma.u_rd.go && u_dma.u_rd.drop &&
      u_dma.u_rd.meta.slot == rob_watch[ROB_ADDR_W-1:4] && rob_watch[3:0] >= u_dma.u_rd.beat &&
      rob_watch[3:0] <= (u_dma.u_rd.drop_whole ? u_dma.u_rd.meta.len_m1 : u_dma.u_rd.beat);
  assign rob_alloc = u_dma.u_rd.issue && u_dma.u_rd.alloc_slot == rob_watch[ROB_ADDR_W-1:4];

  always_ff @(posedge clk) begin
    if (!rst_n) rob_full <= 1'b0;
    else if (rob_write) rob_full <= 1'b1;
    else if (rob_read || rob_drop) rob_full <= 1'b0;
  end

  // IDLE
  // An idle engine owes nothing and is owed nothing.
  logic reads_owed;
  logic writes_open;

  always_comb begin
    reads_owed  = 1'b0;
    writes_open = aw_count != '0;
    for (int id = 0; id < DMA_RD_BURSTS; id++) reads_owed |= beats_owed[id] != '0;
    for (int id = 0; id < DMA_WR_BURSTS; id++) writes_open |= id_state[id] != ID_IDLE;
  end

  // DRAIN TIME
  // For the abort group the memory answers at once: an owed R beat or B response is offered in every
  // cycle, and AR, AW and W are always taken. Bursts are one or two beats long, no descriptor is
  // fetched, and the stand-ins upstream fall idle in the first cycle of a drain.
  localparam int DRAIN_LIMIT = 12;

  logic [3:0] flush_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !flush) flush_run <= '0;
    else if (flush_run != 4'(DRAIN_LIMIT)) flush_run <= flush_run + 1'b1;
  end

  if (CHECK == "abort") begin : g_prompt_memory
    logic any_owed;
    logic any_written;

    always_comb begin
      any_owed = 1'b0;
      any_written = 1'b0;
      for (int id = 0; id < DMA_RD_BURSTS; id++) any_owed |= beats_owed[id] != '0;
      for (int id = 0; id < DMA_WR_BURSTS; id++) any_written |= id_state[id] == ID_WRITTEN;
    end

    m_r_prompt :
    assume property (@(posedge clk) !rst_n || !any_owed || m_axi_rvalid);
    m_b_prompt :
    assume property (@(posedge clk) !rst_n || !any_written || m_axi_bvalid);
    m_taken :
    assume property (@(posedge clk) m_axi_arready && m_axi_awready && m_axi_wready);
    m_no_desc :
    assume property (@(posedge clk) !desc_valid);
    m_short_bursts :
    assume property (@(posedge clk) (!m_axi_arvalid || m_axi_arlen < 8'd2) &&
                     (!m_axi_awvalid || m_axi_awlen < 8'd2));
  end

  // Each task checks one group, because the groups close with different engines.
  if (CHECK == "reads") begin : g_reads
    a_ar_id_free :
    assert property (@(posedge clk) !rst_n || !ar_take ||
                     m_axi_arid < AXI_ID_W'(DMA_RD_BURSTS) &&
                     beats_owed[RD_SLOT_W'(m_axi_arid)] == '0);
    a_rob_no_overwrite :
    assert property (@(posedge clk) !rst_n || !rob_write || !rob_full);
    a_rob_read_full :
    assert property (@(posedge clk) !rst_n || !(rob_read || rob_drop) || rob_full);
    a_rob_fresh_slot :
    assert property (@(posedge clk) !rst_n || !rob_alloc || !rob_full);
    a_idle_reads :
    assert property (@(posedge clk) !rst_n || !dma.idle || !reads_owed && !rob_full);
  end

  if (CHECK == "writes") begin : g_writes
    a_aw_id_free :
    assert property (@(posedge clk) !rst_n || !aw_issue ||
                     m_axi_awid < AXI_ID_W'(DMA_WR_BURSTS) &&
                     id_state[WR_ID_W'(m_axi_awid)] == ID_IDLE);
    a_w_after_aw :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid || aw_count != '0);
    a_wlast :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid ||
                     m_axi_wlast == (w_beat == aw_order_len[aw_head]));
    a_idle_writes :
    assert property (@(posedge clk) !rst_n || !dma.idle || !writes_open);
  end

  if (CHECK == "abort") begin : g_abort
    a_drain_time :
    assert property (@(posedge clk) !rst_n || flush_run != 4'(DRAIN_LIMIT) || dma.idle);
  end

  if (CHECK == "drain") begin : g_drain
    a_ar_held :
    assert property (@(posedge clk) !rst_n || !ar_held || m_axi_arvalid);
    a_aw_held :
    assert property (@(posedge clk) !rst_n || !aw_held || m_axi_awvalid);
    a_w_held :
    assert property (@(posedge clk) !rst_n || !w_held || m_axi_wvalid);
    a_r_ready :
    assert property (@(posedge clk) !rst_n || !started || m_axi_rready || !u_dma.live);
    a_ar_in_drain :
    assert property (@(posedge clk) !rst_n || !m_axi_arvalid || ar_held || !draining && !err.valid);
    a_aw_in_drain :
    assert property (@(posedge clk) !rst_n || !m_axi_awvalid || aw_held || !draining && !err.valid);
    a_wstrb_in_drain :
    assert property (@(posedge clk) !rst_n || !m_axi_wvalid || w_held || !(draining || err.valid) ||
                     m_axi_wstrb == '0);
  end

endmodule
