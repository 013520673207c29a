// Jujube-NPU top level with flat ports.
module jnp_top
  import jnp_pkg::*;
#(
    parameter logic [7:0] INSTANCE_ID = 8'd0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // AXI4 MANAGER
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // SOC SIGNALS
    output logic irq,
    output logic fault
);

  // UNIT BOUNDARIES
  jnp_job_if job_if ();
  jnp_csr_if csr_if ();
  jnp_stats_if stats_if ();
  jnp_err_if err_dma_if ();
  jnp_err_if err_spad_if ();
  jnp_err_if err_acc_if ();
  jnp_ctl_if ctl_if ();
  jnp_dma_if dma_if ();
  jnp_spad_if spad_dma_wr0_if ();
  jnp_spad_if spad_dma_wr1_if ();
  jnp_spad_if spad_dma_rd_if ();
  jnp_spad_if spad_dma_rd1_if ();
  jnp_spad_if spad_row_if ();
  jnp_spad_if spad_word_if ();
  jnp_spad_if spad_vpu_rd_if ();
  jnp_spad_if spad_vpu_wr_if ();
  jnp_spad_if spad_vpu_rd1_if ();
  jnp_spad_if spad_vpu_wr1_if ();
  jnp_word_if row_word_if ();
  jnp_word_if stream_word_if ();
  jnp_slice_if row_slice_if ();
  jnp_slice_if stream_slice_if ();
  jnp_choice_if choice_if ();
  jnp_ring_if ring_if ();
  jnp_mag_if mag_if ();
  jnp_tile_if tile_if ();
  jnp_drain_if drain_if ();
  jnp_spec_if spec_if ();
  jnp_out_if out_if ();
  jnp_bias_if bias_if ();

  // RESET DISTRIBUTION
  // The register file and the DMA engine face the ports and take rst_n at once. Every other unit
  // takes it through a stage of its own, so its reset net starts at a flop and not at the port.
  logic cmd_rst_n;
  logic spad_rst_n;
  logic seq_rst_n;
  logic recoder_row_rst_n;
  logic recoder_word_rst_n;
  logic monitor_rst_n;
  logic dist_rst_n;
  logic pe_array_rst_n;
  logic acc_rst_n;
  logic vpu_rst_n;

  jnp_reset_stage u_reset_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(cmd_rst_n)
  );

  jnp_reset_stage u_reset_spad (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(spad_rst_n)
  );

  jnp_reset_stage u_reset_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(seq_rst_n)
  );

  jnp_reset_stage u_reset_recoder_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(recoder_row_rst_n)
  );

  jnp_reset_stage u_reset_recoder_word (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(recoder_word_rst_n)
  );

  jnp_reset_stage u_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(monitor_rst_n)
  );

  jnp_reset_stage u_reset_dist (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(dist_rst_n)
  );

  jnp_reset_stage u_reset_pe_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(pe_array_rst_n)
  );

  jnp_reset_stage u_reset_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(acc_rst_n)
  );

  jnp_reset_stage u_reset_vpu (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(vpu_rst_n)
  );

  // REGISTERS AND INTERRUPTS
  jnp_regs #(
      .INSTANCE_ID(INSTANCE_ID)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .fault         (fault),
      .job           (job_if.regs),
      .csr           (csr_if.regs),
      .stats         (stats_if.regs),
      .err_dma       (err_dma_if.dst),
      .err_spad      (err_spad_if.dst),
      .err_acc       (err_acc_if.dst)
  );

  // COMMAND PROCESSOR
  jnp_cmd u_cmd (
      .clk     (clk),
      .rst_n   (cmd_rst_n),
      .job     (job_if.cmd),
      .csr     (csr_if.cmd),
      .dma     (dma_if.cmd),
      .ctl     (ctl_if.cmd),
      .err_dma (err_dma_if.dst),
      .err_spad(err_spad_if.dst),
      .err_acc (err_acc_if.dst)
  );

  // DMA ENGINE
  jnp_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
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
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .dma          (dma_if.dma),
      .spad_wr0     (spad_dma_wr0_if.client),
      .spad_wr1     (spad_dma_wr1_if.client),
      .spad_rd      (spad_dma_rd_if.client),
      .spad_rd1     (spad_dma_rd1_if.client),
      .err          (err_dma_if.src)
  );

  // SCRATCHPAD
  jnp_spad u_spad (
      .clk       (clk),
      .rst_n     (spad_rst_n),
      .csr       (csr_if.spad),
      .stats     (stats_if.spad),
      .err       (err_spad_if.src),
      .dma_wr0   (spad_dma_wr0_if.spad),
      .dma_wr1   (spad_dma_wr1_if.spad),
      .dma_rd    (spad_dma_rd_if.spad),
      .dma_rd1   (spad_dma_rd1_if.spad),
      .fetch_row (spad_row_if.spad),
      .fetch_word(spad_word_if.spad),
      .vpu_rd    (spad_vpu_rd_if.spad),
      .vpu_rd1   (spad_vpu_rd1_if.spad),
      .vpu_wr    (spad_vpu_wr_if.spad),
      .vpu_wr1   (spad_vpu_wr1_if.spad)
  );

  // LOOP SEQUENCER
  jnp_seq u_seq (
      .clk      (clk),
      .rst_n    (seq_rst_n),
      .ctl      (ctl_if.seq),
      .stats    (stats_if.seq),
      .choice   (choice_if.seq),
      .spad_row (spad_row_if.client),
      .spad_word(spad_word_if.client),
      .row_out  (row_word_if.src),
      .word_out (stream_word_if.src),
      .tile     (tile_if.seq),
      .spec     (spec_if.seq)
  );

  // RECODERS, one for the broadcast and one for the streamed operand
  jnp_recoder u_recoder_row (
      .clk  (clk),
      .rst_n(recoder_row_rst_n),
      .in   (row_word_if.dst),
      .out  (row_slice_if.src)
  );

  jnp_recoder u_recoder_word (
      .clk  (clk),
      .rst_n(recoder_word_rst_n),
      .in   (stream_word_if.dst),
      .out  (stream_slice_if.src)
  );

  // SPARSITY MONITOR
  jnp_monitor u_monitor (
      .clk     (clk),
      .rst_n   (monitor_rst_n),
      .ctl     (ctl_if.monitor),
      .csr     (csr_if.monitor),
      .row_mon (row_slice_if.mon),
      .word_mon(stream_slice_if.mon),
      .choice  (choice_if.monitor),
      .stats   (stats_if.monitor)
  );

  // DISTRIBUTION NETWORK
  jnp_dist u_dist (
      .clk    (clk),
      .rst_n  (dist_rst_n),
      .ctl    (ctl_if.net),
      .stats  (stats_if.net),
      .row_in (row_slice_if.dst),
      .word_in(stream_slice_if.dst),
      .ring   (ring_if.net),
      .mag    (mag_if.net)
  );

  // PE ARRAY
  jnp_pe_array u_pe_array (
      .clk  (clk),
      .rst_n(pe_array_rst_n),
      .ctl  (ctl_if.pe),
      .ring (ring_if.pe),
      .drain(drain_if.pe),
      .spec (spec_if.pe)
  );

  // SPECULATION AND ACCUMULATORS
  jnp_acc u_acc (
      .clk  (clk),
      .rst_n(acc_rst_n),
      .ctl  (ctl_if.acc),
      .stats(stats_if.acc),
      .err  (err_acc_if.src),
      .tile (tile_if.acc),
      .drain(drain_if.acc),
      .spec (spec_if.acc),
      .mag  (mag_if.acc),
      .bias (bias_if.acc),
      .out  (out_if.acc)
  );

  // VECTOR POST-PROCESSOR
  jnp_vpu u_vpu (
      .clk     (clk),
      .rst_n   (vpu_rst_n),
      .ctl     (ctl_if.vpu),
      .in      (out_if.vpu),
      .bias    (bias_if.vpu),
      .spad_rd (spad_vpu_rd_if.client),
      .spad_rd1(spad_vpu_rd1_if.client),
      .spad_wr (spad_vpu_wr_if.client),
      .spad_wr1(spad_vpu_wr1_if.client)
  );

endmodule
