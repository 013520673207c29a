// Read side: AR issue, reorder buffer and in-order drain of loads and descriptor fetches.
module jnp_dma_rd
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        live,
    input  logic                        stop,             // no new AR
    input  logic                        drain,            // drop load beats
    input  logic                        flush,            // drop descriptor beats
    // load bursts
    input  logic                        burst_valid,
    output logic                        burst_ready,
    input  burst_t                      burst,
    // descriptor fetch
    input  logic                        desc_valid,
    output logic                        desc_ready,
    input  logic       [AXI_ADDR_W-1:0] desc_addr,
    output logic                        desc_beat_valid,
    output logic       [AXI_DATA_W-1:0] desc_beat,
    output logic                        desc_beat_last,
    output logic                        desc_beat_error,
    // AXI read channels
    output logic       [  AXI_ID_W-1:0] m_axi_arid,
    output logic       [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic       [           7:0] m_axi_arlen,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    // verilator lint_off UNUSEDSIGNAL
    // Read IDs stay below 24, and the upper response bit alone marks SLVERR and DECERR.
    input  logic       [  AXI_ID_W-1:0] m_axi_rid,
    input  logic       [           1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    // beats to the load writer, one credit each
    output logic                        beat_valid,
    output logic       [AXI_DATA_W-1:0] beat_data,
    output logic                        beat_ok,
    output beat_info_t                  beat_info,
    input  logic                        beat_release,
    // errors
    output logic                        err_detect,
    output logic       [AXI_ADDR_W-1:0] err_addr,
    output logic                        idle
);

  typedef struct packed {
    logic                 desc;
    logic [RD_SLOT_W-1:0] slot;
    logic [3:0]           len_m1;
    logic                 row_first;
    logic                 row_last;
    logic                 xfer_last;
    logic [3:0]           tag;
    align_t               align;
    logic [CHUNK_W-1:0]   chunk;
  } meta_t;

  localparam int META_W = $bits(meta_t);
  localparam int CREDIT_W = $clog2(CREDITS + 1);

  // SLOT RING
  // Bursts drain in issue order, so slots are handed out and returned round a ring. The head
  // slot is the one at the front of the burst order queue.
  logic [RD_SLOT_W-1:0] alloc_slot;
  logic [  RD_SLOT_W:0] used;
  logic                 issue;
  logic                 pick_desc;
  logic                 release_slot;

  // A burst is issued only into an empty AR register, so arready reaches that register alone
  // and not the wide issue logic behind it. A burst of two beats or more still issues every
  // burst the R channel can take.
  assign issue = live && !stop && !m_axi_arvalid && used < (RD_SLOT_W + 1)'(DMA_RD_BURSTS) &&
      (desc_valid || burst_valid);
  assign pick_desc = desc_valid;
  assign desc_ready = issue && pick_desc;
  assign burst_ready = issue && !pick_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_slot <= '0;
      used <= '0;
    end else begin
      if (issue) begin
        alloc_slot <= alloc_slot == RD_SLOT_W'(DMA_RD_BURSTS - 1) ? '0 : alloc_slot + 1'b1;
      end
      used <= used + (RD_SLOT_W + 1)'(issue) - (RD_SLOT_W + 1)'(release_slot);
    end
  end

  // AR CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (issue) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_arid   <= AXI_ID_W'(alloc_slot);
      m_axi_araddr <= pick_desc ? desc_addr : {burst.beat_addr, 5'd0};
      m_axi_arlen  <= pick_desc ? 8'(DESC_BEATS - 1) : {4'd0, burst.len_m1};
    end
  end

  // BURST ORDER
  meta_t meta_in;
  meta_t meta;
  logic  meta_valid;
  logic  meta_pop;

  always_comb begin
    meta_in.desc = pick_desc;
    meta_in.slot = alloc_slot;
    meta_in.len_m1 = pick_desc ? 4'(DESC_BEATS - 1) : burst.len_m1;
    meta_in.row_first = burst.row_first;
    meta_in.row_last = burst.row_last;
    meta_in.xfer_last = burst.xfer_last && !pick_desc;
    meta_in.tag = burst.tag;
    meta_in.align = burst.align;
    meta_in.chunk = burst.chunk;
  end

  jnp_fifo #(
      .WIDTH(META_W),
      .DEPTH(DMA_RD_BURSTS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue),
      .in_ready (),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta),
      .count    ()
  );

  // SLOT KINDS
  // The kind is looked up by RID as the beat lands, so that err_detect, which stops AR issue,
  // comes straight from flops.
  logic [DMA_RD_BURSTS-1:0] slot_desc;
  logic                     rid_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_desc <= '0;
    end else if (issue) begin
      slot_desc[alloc_slot] <= pick_desc;
    end
  end

  always_comb begin
    rid_desc = 1'b0;
    for (int slot = 0; slot < DMA_RD_BURSTS; slot++) begin
      if (RD_SLOT_W'(m_axi_rid) == RD_SLOT_W'(slot)) rid_desc = slot_desc[slot];
    end
  end

  // R LANDING
  logic                  r_valid_q;
  logic [ RD_SLOT_W-1:0] r_slot_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic                  r_error_q;
  logic [           4:0] landed      [DMA_RD_BURSTS];
  logic [           3:0] r_landed;
  logic [           4:0] head_landed;
  logic                  r_desc_q;

  assign m_axi_rready = live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_slot_q  <= RD_SLOT_W'(m_axi_rid);
      r_data_q  <= m_axi_rdata;
      r_error_q <= m_axi_rresp[1];
      r_desc_q  <= rid_desc;
    end
  end

  // Slot numbers above 23 never occur, and they read as zero beats.
  always_comb begin
    r_landed = '0;
    head_landed = '0;
    for (int slot = 0; slot < DMA_RD_BURSTS; slot++) begin
      if (r_slot_q == RD_SLOT_W'(slot)) r_landed = landed[slot][3:0];
      if (meta.slot == RD_SLOT_W'(slot)) head_landed = landed[slot];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DMA_RD_BURSTS; slot++) begin
      if (!rst_n || (issue && alloc_slot == RD_SLOT_W'(slot))) begin
        landed[slot] <= '0;
      end else if (r_valid_q && r_slot_q == RD_SLOT_W'(slot)) begin
        landed[slot] <= landed[slot] + 1'b1;
      end
    end
  end

  // SLOT ADDRESSES
  // The ARADDR of each slot is read back only to report an error.
  logic [BEAT_ADDR_W-1:0] slot_addr;

  jnp_ram_1r1w #(
      .WIDTH(BEAT_ADDR_W),
      .DEPTH(DMA_RD_BURSTS)
  ) u_slot_addr (
      .clk  (clk),
      .we   (issue),
      .waddr(alloc_slot),
      .wdata(pick_desc ? desc_addr[AXI_ADDR_W-1:5] : burst.beat_addr),
      .re   (r_valid_q && r_error_q),
      .raddr(r_slot_q),
      .rdata(slot_addr)
  );

  // A descriptor beat with an error goes to the command processor with the beat, which reports
  // it only for an entry the job reaches.
  assign err_detect = r_valid_q && r_error_q && !r_desc_q;
  assign err_addr   = {slot_addr, 5'd0};

  // REORDER BUFFER
  logic                  rob_re;
  logic [ROB_ADDR_W-1:0] rob_raddr;
  logic [  AXI_DATA_W:0] rob_rdata;

  jnp_ram_1r1w #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(ROB_DEPTH)
  ) u_rob (
      .clk  (clk),
      .we   (r_valid_q),
      .waddr({r_slot_q, r_landed}),
      .wdata({r_error_q, r_data_q}),
      .re   (rob_re),
      .raddr(rob_raddr),
      .rdata(rob_rdata)
  );

  // DRAIN IN ISSUE ORDER
  logic       [         3:0] beat;
  logic       [CREDIT_W-1:0] inflight;
  logic                      arrived;
  logic                      drop;
  logic                      drop_whole;
  logic                      go;
  logic                      read_valid;
  logic                      read_desc;
  logic                      read_last;
  beat_info_t                read_info;
  beat_info_t                go_info;

  // A dropped burst whose beats have all landed leaves in one cycle, so a drain behind a memory
  // that returns the oldest burst last ends soon after that burst and not one beat a cycle later.
  assign arrived = head_landed > {1'b0, beat};
  assign drop = meta.desc ? flush : drain;
  assign drop_whole = drop && head_landed > {1'b0, meta.len_m1};
  assign go = meta_valid && (drop_whole || arrived &&
      (drop || meta.desc || inflight < CREDIT_W'(CREDITS)));
  assign meta_pop = go && (drop_whole || beat == meta.len_m1);
  assign release_slot = meta_pop;
  assign rob_re = go && !drop;
  assign rob_raddr = {meta.slot, beat};

  // The credit count is formed for both outcomes of the read, which then picks one, because the
  // read is decided late from the landed count of the head slot.
  logic [CREDIT_W-1:0] inflight_up;
  logic [CREDIT_W-1:0] inflight_same;

  assign inflight_up   = inflight + 1'b1 - CREDIT_W'(beat_release);
  assign inflight_same = inflight - CREDIT_W'(beat_release);

  always_comb begin
    go_info.row_first = meta.row_first && beat == 4'd0;
    go_info.row_last = meta.row_last && beat == meta.len_m1;
    go_info.xfer_last = meta.xfer_last && beat == meta.len_m1;
    go_info.tag = meta.tag;
    go_info.align = meta.align;
    go_info.chunk = meta.chunk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      inflight <= '0;
      read_valid <= 1'b0;
    end else begin
      if (go) beat <= meta_pop ? '0 : beat + 1'b1;
      inflight   <= rob_re && !meta.desc ? inflight_up : inflight_same;
      read_valid <= rob_re;
    end
  end

  always_ff @(posedge clk) begin
    if (rob_re) begin
      read_desc <= meta.desc;
      read_last <= beat == meta.len_m1;
      read_info <= go_info;
    end
  end

  // The load writer lands this beat in a FIFO that the credits keep from overflowing.
  assign beat_valid = read_valid && !read_desc;
  assign beat_data = rob_rdata[AXI_DATA_W-1:0];
  assign beat_ok = !rob_rdata[AXI_DATA_W];
  assign beat_info = read_info;

  // DESCRIPTOR BEATS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_beat_valid <= 1'b0;
    end else begin
      desc_beat_valid <= read_valid && read_desc && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_desc) begin
      desc_beat <= rob_rdata[AXI_DATA_W-1:0];
      desc_beat_last <= read_last;
      desc_beat_error <= rob_rdata[AXI_DATA_W];
    end
  end

  assign idle = used == '0 && !m_axi_arvalid && !r_valid_q && !read_valid && !desc_beat_valid;

endmodule
