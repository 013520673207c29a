// Checker of the DMA engine's AXI manager port, drain rules and scratchpad requests.
module jnp_dma_sva
  import jnp_pkg::*;
#(
    parameter int NUM_SPAD = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                AXI_ID_W-1:0] awid,
    input logic [              AXI_ADDR_W-1:0] awaddr,
    input logic [                         7:0] awlen,
    input logic [                         2:0] awsize,
    input logic [                         1:0] awburst,
    input logic [                         3:0] awcache,
    input logic [                         2:0] awprot,
    input logic                                awvalid,
    input logic                                awready,
    input logic [              AXI_DATA_W-1:0] wdata,
    input logic [              AXI_STRB_W-1:0] wstrb,
    input logic                                wlast,
    input logic                                wvalid,
    input logic                                wready,
    input logic [                AXI_ID_W-1:0] bid,
    input logic [                         1:0] bresp,
    input logic                                bvalid,
    input logic                                bready,
    input logic [                AXI_ID_W-1:0] arid,
    input logic [              AXI_ADDR_W-1:0] araddr,
    input logic [                         7:0] arlen,
    input logic [                         2:0] arsize,
    input logic [                         1:0] arburst,
    input logic [                         3:0] arcache,
    input logic [                         2:0] arprot,
    input logic                                arvalid,
    input logic                                arready,
    input logic [                AXI_ID_W-1:0] rid,
    input logic [              AXI_DATA_W-1:0] rdata,
    input logic [                         1:0] rresp,
    input logic                                rlast,
    input logic                                rvalid,
    input logic                                rready,
    input logic                                flush,
    input logic                                err_valid,
    input logic                                xfer_ready,
    input logic                                desc_ready,
    input logic [                NUM_SPAD-1:0] spad_valid,  // wr0, wr1, rd, rd1
    input logic [                NUM_SPAD-1:0] spad_ready,
    input logic [                NUM_SPAD-1:0] spad_write,
    input logic [   NUM_SPAD*SPAD_WADDR_W-1:0] spad_addr,
    input logic [    NUM_SPAD*SPAD_WORD_W-1:0] spad_wdata,
    input logic [NUM_SPAD*SPAD_WORD_BYTES-1:0] spad_wmask
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKE STABILITY
  aw_stable_a :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else begin
    jnp_sva_pkg::failures++;
    $error("AW changed before its handshake");
  end

  w_stable_a :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else begin
    jnp_sva_pkg::failures++;
    $error("W changed before its handshake");
  end

  ar_stable_a :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else begin
    jnp_sva_pkg::failures++;
    $error("AR changed before its handshake");
  end

  r_stable_a :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else begin
    jnp_sva_pkg::failures++;
    $error("R changed before its handshake");
  end

  b_stable_a :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else begin
    jnp_sva_pkg::failures++;
    $error("B changed before its handshake");
  end

  for (genvar p = 0; p < NUM_SPAD; p++) begin : g_spad
    spad_stable_a :
    assert property (spad_valid[p] && !spad_ready[p] |=> spad_valid[p] && $stable(
        {spad_write[p], spad_addr[p*SPAD_WADDR_W+:SPAD_WADDR_W],
                              spad_wdata[p*SPAD_WORD_W+:SPAD_WORD_W],
                              spad_wmask[p*SPAD_WORD_BYTES+:SPAD_WORD_BYTES]}
    ))
    else begin
      jnp_sva_pkg::failures++;
      $error("scratchpad request %0d changed before it was accepted", p);
    end
  end

  // RESET
  // Outputs come from flops with a synchronous reset, so they are quiet from the first edge in reset on.
  bit clocked;  // 2-state, so it starts at 0
  always @(posedge clk) clocked <= 1'b1;

  quiet_in_reset_a :
  assert property (disable iff (1'b0) clocked && $past(
      !rst_n
  ) |-> !awvalid && !wvalid && !arvalid && !bready && !rready && !xfer_ready && !desc_ready &&
      spad_valid == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("port active in reset");
  end

  // BURST SHAPE
  // Every burst is beat aligned, so it stays inside 4 KiB when its last beat does.
  ar_shape_a :
  assert property (arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0010 &&
                   arprot == '0 && arlen < 8'd16 && araddr[4:0] == '0 &&
                   {1'b0, araddr[11:5]} + {1'b0, arlen[6:0]} < 8'd128)
  else begin
    jnp_sva_pkg::failures++;
    $error("AR burst at 0x%010x, length %0d, breaks the burst rules", araddr, arlen);
  end

  aw_shape_a :
  assert property (awvalid |-> awsize == 3'd5 && awburst == 2'b01 && awcache == 4'b0010 &&
                   awprot == '0 && awlen < 8'd16 && awaddr[4:0] == '0 &&
                   {1'b0, awaddr[11:5]} + {1'b0, awlen[6:0]} < 8'd128)
  else begin
    jnp_sva_pkg::failures++;
    $error("AW burst at 0x%010x, length %0d, breaks the burst rules", awaddr, awlen);
  end

  // OUTSTANDING BURSTS AND IDS
  logic [63:0] read_busy;
  logic [63:0] write_busy;
  int          reads_out;
  int          writes_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy  <= '0;
      write_busy <= '0;
      reads_out  <= 0;
      writes_out <= 0;
    end else begin
      for (int id = 0; id < 64; id++) begin
        if (arvalid && arready && arid == AXI_ID_W'(id)) begin
          read_busy[id] <= 1'b1;
        end else if (rvalid && rready && rlast && rid == AXI_ID_W'(id)) begin
          read_busy[id] <= 1'b0;
        end
        if (awvalid && awready && awid == AXI_ID_W'(id)) begin
          write_busy[id] <= 1'b1;
        end else if (bvalid && bready && bid == AXI_ID_W'(id)) begin
          write_busy[id] <= 1'b0;
        end
      end
      reads_out  <= reads_out + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_out <= writes_out + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  read_id_free_a :
  assert property (arvalid && arready |-> !read_busy[arid] && arid < AXI_ID_W'(DMA_RD_BURSTS))
  else begin
    jnp_sva_pkg::failures++;
    $error("read ID %0d reused or out of range", arid);
  end

  write_id_free_a :
  assert property (awvalid && awready |-> !write_busy[awid] && awid < AXI_ID_W'(DMA_WR_BURSTS))
  else begin
    jnp_sva_pkg::failures++;
    $error("write ID %0d reused or out of range", awid);
  end

  r_known_id_a :
  assert property (rvalid && rready |-> read_busy[rid])
  else begin
    jnp_sva_pkg::failures++;
    $error("R beat on idle ID %0d", rid);
  end

  b_known_id_a :
  assert property (bvalid && bready |-> write_busy[bid])
  else begin
    jnp_sva_pkg::failures++;
    $error("B on idle ID %0d", bid);
  end

  reads_bound_a :
  assert property (reads_out <= DMA_RD_BURSTS)
  else begin
    jnp_sva_pkg::failures++;
    $error("%0d reads outstanding", reads_out);
  end

  writes_bound_a :
  assert property (writes_out <= DMA_WR_BURSTS)
  else begin
    jnp_sva_pkg::failures++;
    $error("%0d writes outstanding", writes_out);
  end

  // W BEATS IN AW ORDER
  // An AW counts from its first cycle of AWVALID, because its W beats may go out before AWREADY.
  logic [7:0] aw_len     [DMA_WR_BURSTS];
  int         aw_head;
  int         aw_tail;
  int         w_beat;
  logic       aw_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head    <= 0;
      aw_tail    <= 0;
      w_beat     <= 0;
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (awvalid && !aw_waiting) begin
        aw_len[aw_tail%DMA_WR_BURSTS] <= awlen;
        aw_tail <= aw_tail + 1;
      end
      if (wvalid && wready && aw_head != aw_tail) begin
        if (wlast) begin
          aw_head <= aw_head + 1;
          w_beat  <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  w_after_aw_a :
  assert property (wvalid |-> aw_head != aw_tail)
  else begin
    jnp_sva_pkg::failures++;
    $error("W beat before its AW was issued");
  end

  wlast_a :
  assert property (wvalid |-> wlast == (w_beat == int'(aw_len[aw_head%DMA_WR_BURSTS])))
  else begin
    jnp_sva_pkg::failures++;
    $error("WLAST on the wrong beat");
  end

  // DRAIN
  // A drain starts with flush or with the engine's own error report and ends when flush falls.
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
      if (flush || err_valid) begin
        draining <= 1'b1;
      end else if (flush_q) begin
        draining <= 1'b0;
      end
      aw_held <= awvalid && !awready;
      ar_held <= arvalid && !arready;
      w_held  <= wvalid && !wready;
    end
  end

  ar_in_drain_a :
  assert property (arvalid && !ar_held |-> !draining && !err_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("AR issued during a drain");
  end

  aw_in_drain_a :
  assert property (awvalid && !aw_held |-> !draining && !err_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("AW issued during a drain");
  end

  wstrb_in_drain_a :
  assert property (wvalid && !w_held && (draining || err_valid) |-> wstrb == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("W beat with strobes during a drain");
  end

endmodule

bind jnp_dma jnp_dma_sva u_jnp_dma_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .awid      (m_axi_awid),
    .awaddr    (m_axi_awaddr),
    .awlen     (m_axi_awlen),
    .awsize    (m_axi_awsize),
    .awburst   (m_axi_awburst),
    .awcache   (m_axi_awcache),
    .awprot    (m_axi_awprot),
    .awvalid   (m_axi_awvalid),
    .awready   (m_axi_awready),
    .wdata     (m_axi_wdata),
    .wstrb     (m_axi_wstrb),
    .wlast     (m_axi_wlast),
    .wvalid    (m_axi_wvalid),
    .wready    (m_axi_wready),
    .bid       (m_axi_bid),
    .bresp     (m_axi_bresp),
    .bvalid    (m_axi_bvalid),
    .bready    (m_axi_bready),
    .arid      (m_axi_arid),
    .araddr    (m_axi_araddr),
    .arlen     (m_axi_arlen),
    .arsize    (m_axi_arsize),
    .arburst   (m_axi_arburst),
    .arcache   (m_axi_arcache),
    .arprot    (m_axi_arprot),
    .arvalid   (m_axi_arvalid),
    .arready   (m_axi_arready),
    .rid       (m_axi_rid),
    .rdata     (m_axi_rdata),
    .rresp     (m_axi_rresp),
    .rlast     (m_axi_rlast),
    .rvalid    (m_axi_rvalid),
    .rready    (m_axi_rready),
    .flush     (dma.flush),
    .err_valid (err.valid),
    .xfer_ready(dma.xfer_ready),
    .desc_ready(dma.desc_ready),
    .spad_valid({spad_rd1.req_valid, spad_rd.req_valid, spad_wr1.req_valid, spad_wr0.req_valid}),
    .spad_ready({spad_rd1.req_ready, spad_rd.req_ready, spad_wr1.req_ready, spad_wr0.req_ready}),
    .spad_write({spad_rd1.req_write, spad_rd.req_write, spad_wr1.req_write, spad_wr0.req_write}),
    .spad_addr ({spad_rd1.req_addr, spad_rd.req_addr, spad_wr1.req_addr, spad_wr0.req_addr}),
    .spad_wdata({spad_rd1.req_wdata, spad_rd.req_wdata, spad_wr1.req_wdata, spad_wr0.req_wdata}),
    .spad_wmask({spad_rd1.req_wmask, spad_rd.req_wmask, spad_wr1.req_wmask, spad_wr0.req_wmask})
);

// REORDER BUFFER
// Every entry is full from the R beat that lands in it until the drain reads or drops it. No beat
// overwrites a full entry, no read or drop finds an empty one, and a slot is handed out again only
// when all its entries are empty, so no beat is lost or delivered twice.
module jnp_dma_rob_sva
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write,
    input logic [ROB_ADDR_W-1:0] write_addr,
    input logic                  read,
    input logic [ROB_ADDR_W-1:0] read_addr,
    input logic                  drop,
    input logic [ROB_ADDR_W-1:0] drop_addr,       // first entry dropped
    input logic [           3:0] drop_last_beat,  // a landed burst is dropped whole
    input logic                  alloc,
    input logic [ RD_SLOT_W-1:0] alloc_slot,
    input logic                  idle
);

  localparam int ENTRIES = 1 << ROB_ADDR_W;

  logic [ENTRIES-1:0] full;
  logic [ENTRIES-1:0] dropped;
  logic               drop_empty;

  always_comb begin
    dropped = '0;
    for (int beat = 0; beat < AXI_MAX_BEATS; beat++) begin
      if (drop && 4'(beat) >= drop_addr[3:0] && 4'(beat) <= drop_last_beat) begin
        dropped[{drop_addr[ROB_ADDR_W-1:4], 4'(beat)}] = 1'b1;
      end
    end
    drop_empty = (dropped & ~full) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= '0;
    end else begin
      if (read) full[read_addr] <= 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (dropped[entry]) full[entry] <= 1'b0;
      end
      if (write) full[write_addr] <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); rob_no_overwrite_a :
  assert property (write |-> !full[write_addr])
  else begin
    jnp_sva_pkg::failures++;
    $error("R beat overwrites reorder buffer entry %0d", write_addr);
  end

  rob_read_full_a :
  assert property (read |-> full[read_addr])
  else begin
    jnp_sva_pkg::failures++;
    $error("reorder buffer entry %0d read while empty", read_addr);
  end

  rob_drop_full_a :
  assert property (drop |-> !drop_empty)
  else begin
    jnp_sva_pkg::failures++;
    $error("reorder buffer entries %0d to beat %0d dropped while empty", drop_addr, drop_last_beat);
  end

  rob_fresh_slot_a :
  assert property (alloc |-> full[alloc_slot*AXI_MAX_BEATS+:AXI_MAX_BEATS] == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("slot %0d handed out with beats left in it", alloc_slot);
  end

  rob_idle_empty_a :
  assert property (idle |-> full == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("read side idle with beats in the reorder buffer");
  end

endmodule

bind jnp_dma_rd jnp_dma_rob_sva u_rob_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .write         (r_valid_q),
    .write_addr    ({r_slot_q, r_landed}),
    .read          (rob_re),
    .read_addr     (rob_raddr),
    .drop          (go && drop),
    .drop_addr     ({meta.slot, beat}),
    .drop_last_beat(drop_whole ? meta.len_m1 : beat),
    .alloc         (issue),
    .alloc_slot    (alloc_slot),
    .idle          (idle)
);

// BURST SPLITTER
// The last-burst flag is registered a cycle ahead and must match the beats left and the room.
module jnp_dma_bursts_sva
  import jnp_dma_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   active,
    input logic                   last,
    input logic [ROW_BEATS_W-1:0] left_m1,
    input logic [            3:0] room_m1
);

  last_burst_a :
  assert property (@(posedge clk) disable iff (!rst_n) active |->
      last == (left_m1 <= ROW_BEATS_W'(room_m1)))
  else begin
    jnp_sva_pkg::failures++;
    $error("last-burst flag %0d with %0d beats left and room %0d", last, left_m1, room_m1);
  end

endmodule

bind jnp_dma_bursts jnp_dma_bursts_sva u_bursts_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .active (active),
    .last   (last),
    .left_m1(left_m1),
    .room_m1(room_m1)
);

// STORE READER
// The last-chunk flag is registered with the address and must match the words left.
module jnp_dma_st_sva
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   active,
    input logic                   chunk_last,
    input logic                   words_left,
    input logic                   odd_start,
    input logic [ROW_WORDS_W-1:0] left_m1
);

  last_chunk_a :
  assert property (@(posedge clk) disable iff (!rst_n) active |->
      chunk_last == (odd_start ? left_m1 == '0 : left_m1 <= ROW_WORDS_W'(1)))
  else begin
    jnp_sva_pkg::failures++;
    $error("last-chunk flag %0d with %0d words left", chunk_last, left_m1);
  end

  words_left_a :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> words_left == (left_m1 != '0))
  else begin
    jnp_sva_pkg::failures++;
    $error("words-left flag %0d with %0d words left", words_left, left_m1);
  end

endmodule

bind jnp_dma_st jnp_dma_st_sva u_st_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .active    (active),
    .chunk_last(chunk_last),
    .words_left(words_left),
    .odd_start (word_addr[0]),
    .left_m1   (left_m1)
);

// DRAIN TO IDLE
// The engine reports idle only when every burst it issued has completed: all R beats and every B
// response taken, and every W beat sent.
module jnp_dma_idle_sva (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic wlast,
    input logic bvalid,
    input logic bready
);

  int reads_open;
  int writes_open;
  int w_bursts_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open    <= 0;
      writes_open   <= 0;
      w_bursts_owed <= 0;
    end else begin
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
      w_bursts_owed <= w_bursts_owed + int'(awvalid && awready) - int'(wvalid && wready && wlast);
    end
  end

  idle_nothing_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> reads_open == 0 && writes_open == 0 && w_bursts_owed == 0)
  else begin
    jnp_sva_pkg::failures++;
    $error("idle with %0d reads, %0d writes and %0d W bursts open", reads_open, writes_open,
           w_bursts_owed);
  end

endmodule

bind jnp_dma jnp_dma_idle_sva u_idle_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .idle   (dma.idle),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rlast  (m_axi_rlast),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready)
);
