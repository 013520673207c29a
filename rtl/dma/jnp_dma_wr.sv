// Write side: AW issue from a free list of IDs, W beats in AW order and B tracking.
module jnp_dma_wr
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int XFERS = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    live,
    input  logic                    stop,           // no new AW
    input  logic                    drain,          // zero strobes, drop data
    // store bursts and their data
    input  logic                    burst_valid,
    output logic                    burst_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The row fields of a store burst serve the store reader.
    input  burst_t                  burst,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    wbeat_valid,
    output logic                    wbeat_ready,
    input  logic   [AXI_DATA_W-1:0] wbeat_data,
    input  logic   [AXI_STRB_W-1:0] wbeat_strb,
    // AXI write channels
    output logic   [  AXI_ID_W-1:0] m_axi_awid,
    output logic   [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic   [           7:0] m_axi_awlen,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic   [AXI_DATA_W-1:0] m_axi_wdata,
    output logic   [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    // verilator lint_off UNUSEDSIGNAL
    // Write IDs stay below 16, and the upper response bit alone marks SLVERR and DECERR.
    input  logic   [  AXI_ID_W-1:0] m_axi_bid,
    input  logic   [           1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    // completion and errors
    output logic                    done_valid,
    input  logic                    done_ready,
    output logic   [           3:0] done_tag,
    output logic                    err_detect,
    output logic   [AXI_ADDR_W-1:0] err_addr,
    output logic                    idle
);

  localparam int XFER_W = $clog2(XFERS);
  localparam int COUNT_W = WR_ID_W + 1;

  // FREE IDS
  logic [DMA_WR_BURSTS-1:0] id_free;
  logic [      WR_ID_W-1:0] free_id;
  logic                     any_free;

  always_comb begin
    free_id = '0;
    for (int id = DMA_WR_BURSTS - 1; id >= 0; id--) begin
      if (id_free[id]) free_id = WR_ID_W'(id);
    end
  end

  assign any_free = |id_free;

  // STORE TRANSFERS IN FLIGHT
  // Each transfer counts its bursts awaiting B, and closes once its last burst is issued.
  logic               xfer_used  [        XFERS];
  logic               xfer_closed[        XFERS];
  logic [COUNT_W-1:0] xfer_count [        XFERS];
  logic [        3:0] xfer_tag   [        XFERS];
  logic [ XFER_W-1:0] fill_ptr;
  logic [ XFER_W-1:0] done_ptr;
  logic [ XFER_W-1:0] id_xfer    [DMA_WR_BURSTS];
  logic               room;
  logic               issue;
  logic               b_valid_q;
  logic [WR_ID_W-1:0] b_id_q;
  logic               b_error_q;
  logic               done;
  logic               close_open;

  assign room = !xfer_used[fill_ptr] || !xfer_closed[fill_ptr];
  // As on the read side, a burst is issued only into an empty AW register, which keeps awready
  // off the issue logic.
  assign issue = live && !stop && !m_axi_awvalid && burst_valid && any_free && room;
  assign burst_ready = issue;

  // In a drain the open transfer may end with no B left, and it is then dropped with the others.
  assign done_valid = xfer_used[done_ptr] && xfer_count[done_ptr] == '0 &&
      (xfer_closed[done_ptr] || drain);
  assign done_tag = xfer_tag[done_ptr];
  assign done = done_valid && done_ready;
  assign close_open = done && !xfer_closed[done_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_free  <= '1;
      fill_ptr <= '0;
      done_ptr <= '0;
      for (int x = 0; x < XFERS; x++) begin
        xfer_used[x]   <= 1'b0;
        xfer_closed[x] <= 1'b0;
        xfer_count[x]  <= '0;
      end
    end else begin
      for (int id = 0; id < DMA_WR_BURSTS; id++) begin
        if (issue && free_id == WR_ID_W'(id)) begin
          id_free[id] <= 1'b0;
        end else if (b_valid_q && b_id_q == WR_ID_W'(id)) begin
          id_free[id] <= 1'b1;
        end
      end
      for (int x = 0; x < XFERS; x++) begin
        if (done && done_ptr == XFER_W'(x)) begin
          xfer_used[x] <= 1'b0;
        end else if (issue && fill_ptr == XFER_W'(x)) begin
          xfer_used[x]   <= 1'b1;
          xfer_closed[x] <= burst.xfer_last;
        end
        if (issue && fill_ptr == XFER_W'(x) && !xfer_used[x]) begin
          xfer_tag[x] <= burst.tag;
        end
        xfer_count[x] <= xfer_count[x] + COUNT_W'(issue && fill_ptr == XFER_W'(x)) -
            COUNT_W'(b_valid_q && id_xfer[b_id_q] == XFER_W'(x));
      end
      if ((issue && burst.xfer_last) || close_open) fill_ptr <= fill_ptr + 1'b1;
      if (done) done_ptr <= done_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) id_xfer[free_id] <= fill_ptr;
  end

  // AW CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (issue) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_awid   <= AXI_ID_W'(free_id);
      m_axi_awaddr <= {burst.beat_addr, 5'd0};
      m_axi_awlen  <= {4'd0, burst.len_m1};
    end
  end

  logic [BEAT_ADDR_W-1:0] id_addr;

  jnp_ram_1r1w #(
      .WIDTH(BEAT_ADDR_W),
      .DEPTH(DMA_WR_BURSTS)
  ) u_id_addr (
      .clk  (clk),
      .we   (issue),
      .waddr(free_id),
      .wdata(burst.beat_addr),
      .re   (b_valid_q && b_error_q),
      .raddr(b_id_q),
      .rdata(id_addr)
  );

  // W BEATS IN AW ORDER
  // A burst's length is queued when its AW is issued, so its W beats may go out before AWREADY.
  // A subordinate may wait for WVALID before it raises AWREADY, and AXI does not let the manager
  // wait for AWREADY before it raises WVALID.
  logic       len_valid;
  logic [3:0] len_m1;
  logic [3:0] wbeat_count;
  logic       send;
  logic       send_last;

  jnp_fifo #(
      .WIDTH(4),
      .DEPTH(DMA_WR_BURSTS)
  ) u_lens (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue),
      .in_ready (),
      .in_data  (burst.len_m1),
      .out_valid(len_valid),
      .out_ready(send && send_last),
      .out_data (len_m1),
      .count    ()
  );

  // After an error the remaining beats of addressed bursts go out with no strobe.
  assign send = len_valid && (!m_axi_wvalid || m_axi_wready) && (drain || wbeat_valid);
  assign send_last = wbeat_count == len_m1;
  assign wbeat_ready = drain || send;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      wbeat_count  <= '0;
    end else begin
      if (send) begin
        m_axi_wvalid <= 1'b1;
        wbeat_count  <= send_last ? '0 : wbeat_count + 1'b1;
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      m_axi_wdata <= drain ? '0 : wbeat_data;
      m_axi_wstrb <= drain ? '0 : wbeat_strb;
      m_axi_wlast <= send_last;
    end
  end

  // B RESPONSES
  assign m_axi_bready = live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q <= WR_ID_W'(m_axi_bid);
      b_error_q <= m_axi_bresp[1];
    end
  end

  assign err_detect = b_valid_q && b_error_q;
  assign err_addr   = {id_addr, 5'd0};

  always_comb begin
    idle = &id_free && !m_axi_awvalid && !len_valid && !m_axi_wvalid && !b_valid_q;
    for (int x = 0; x < XFERS; x++) begin
      if (xfer_used[x]) idle = 1'b0;
    end
  end

endmodule
