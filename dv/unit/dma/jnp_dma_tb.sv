// Unit testbench of the DMA engine.
module jnp_dma_tb;
  import jnp_pkg::*;

  localparam longint ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam longint LOAD_EXT_BASE = 40'h12_3400_0000;
  localparam longint STORE_EXT_BASE = 40'h56_0000_0000;
  localparam int LOAD_SPAD_BYTES = SPAD_BYTES / 2;  // loads write the lower half
  localparam int STORE_SPAD_BASE = SPAD_BYTES / 2;  // stores read the upper half

  // CLOCK, RESET AND WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 3_000_000;
  string  test_name;
  string  pass_name;  // name of the test line
  int     seed;
  int     errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DESIGN AND MODELS
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  jnp_dma_if dma_if ();
  jnp_spad_if wr0_if ();
  jnp_spad_if wr1_if ();
  jnp_spad_if rd_if ();
  jnp_spad_if rd1_if ();
  jnp_err_if err_if ();

  jnp_dma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .dma          (dma_if.dma),
      .spad_wr0     (wr0_if.client),
      .spad_wr1     (wr1_if.client),
      .spad_rd      (rd_if.client),
      .spad_rd1     (rd1_if.client),
      .err          (err_if.src)
  );

  jnp_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  jnp_dma_spad_model u_spad (
      .clk  (clk),
      .rst_n(rst_n),
      .wr0  (wr0_if.spad),
      .wr1  (wr1_if.spad),
      .rd   (rd_if.spad),
      .rd1  (rd1_if.spad)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // REFERENCE MODEL
  typedef struct {
    xfer_t      x;
    logic [3:0] tag;
    int         index;
  } item_t;

  byte   spad_ref           [SPAD_BYTES];
  int    last_writer        [SPAD_BYTES];  // load that wrote the byte last, -1 if none
  byte   mem_ref            [longint];
  item_t send_q             [         $];
  item_t load_q             [         $];
  item_t store_q            [         $];
  int    loads_issued = 0;
  int    loads_done = 0;
  int    stores_done = 0;
  int    next_tag = 0;
  int    dropped = 0;
  int    max_in_flight = 8;
  int    store_percent = 40;
  bit    short_rows = 0;

  function automatic longint row_ext(xfer_t x, int i1, int i2, int i3);
    return (longint'(x.ext_addr) + longint'(i1) * x.ext_stride1 + longint'(i2) * x.ext_stride2 +
            longint'(i3) * x.ext_stride3) & ADDR_MASK;
  endfunction

  function automatic int row_spad(xfer_t x, int i1, int i2, int i3);
    return int'(x.spad_addr) + i1 * int'(x.spad_stride1) + i2 * int'(x.spad_stride2) +
        i3 * int'(x.spad_stride3);
  endfunction

  // Apply a transfer to the reference when the engine accepts it.
  function automatic void model_accept(ref item_t item);
    xfer_t x = item.x;
    for (int i3 = 0; i3 < x.count3; i3++) begin
      for (int i2 = 0; i2 < x.count2; i2++) begin
        for (int i1 = 0; i1 < x.count1; i1++) begin
          longint e = row_ext(x, i1, i2, i3);
          int     s = row_spad(x, i1, i2, i3);
          for (int i = 0; i < x.size0; i++) begin
            longint a = (e + i) & ADDR_MASK;
            if (x.store) begin
              if (!u_spad.poisoned.exists((s + i) / SPAD_WORD_BYTES)) mem_ref[a] = spad_ref[s+i];
            end else begin
              spad_ref[s+i] = u_mem.peek(a);
              last_writer[s+i] = item.index;
            end
          end
        end
      end
    end
  endfunction

  function automatic void check_load(item_t item);
    xfer_t x = item.x;
    int    bad = 0;
    for (int i3 = 0; i3 < x.count3; i3++) begin
      for (int i2 = 0; i2 < x.count2; i2++) begin
        for (int i1 = 0; i1 < x.count1; i1++) begin
          int s = row_spad(x, i1, i2, i3);
          for (int i = 0; i < x.size0; i++) begin
            if (last_writer[s+i] == item.index && u_spad.mem[s+i] != spad_ref[s+i]) begin
              if (bad == 0) begin
                fail($sformatf(
                     "load tag %0d: scratchpad byte 0x%05x is %02x, expected %02x",
                     item.tag,
                     s + i,
                     u_spad.mem[s+i],
                     spad_ref[s+i]
                     ));
              end
              bad++;
            end
          end
        end
      end
    end
  endfunction

  function automatic void check_store(item_t item);
    xfer_t x = item.x;
    int    bad = 0;
    for (int i3 = 0; i3 < x.count3; i3++) begin
      for (int i2 = 0; i2 < x.count2; i2++) begin
        for (int i1 = 0; i1 < x.count1; i1++) begin
          longint e = row_ext(x, i1, i2, i3);
          for (int i = 0; i < x.size0; i++) begin
            longint a = (e + i) & ADDR_MASK;
            byte    expected = mem_ref.exists(a) ? mem_ref[a] : u_mem.init_byte(a);
            if (u_mem.peek(a) != expected) begin
              if (bad == 0) begin
                fail($sformatf(
                     "store tag %0d: memory byte 0x%010x is %02x, expected %02x",
                     item.tag,
                     a,
                     u_mem.peek(
                         a
                     ),
                     expected
                     ));
              end
              bad++;
            end
          end
        end
      end
    end
  endfunction

  // Every byte of both memories, including those no row touched.
  task automatic check_all();
    int bad = 0;
    for (int b = 0; b < SPAD_BYTES; b++) begin
      if (u_spad.mem[b] != spad_ref[b]) begin
        if (bad < 4) begin
          fail($sformatf(
               "scratchpad byte 0x%05x is %02x, expected %02x", b, u_spad.mem[b], spad_ref[b]));
        end
        bad++;
      end
    end
    foreach (u_mem.mem[a]) begin
      if (!mem_ref.exists(a) || mem_ref[a] != u_mem.mem[a]) begin
        if (bad < 8) fail($sformatf("memory byte 0x%010x written unexpectedly", a));
        bad++;
      end
    end
    foreach (mem_ref[a]) begin
      if (!u_mem.mem.exists(a)) begin
        if (bad < 12) fail($sformatf("memory byte 0x%010x never written", a));
        bad++;
      end
    end
    if (bad > 0) fail($sformatf("%0d bytes differ", bad));
  endtask

  // Take the models' contents as the new reference after a drain.
  task automatic resync();
    for (int b = 0; b < SPAD_BYTES; b++) begin
      spad_ref[b] = u_spad.mem[b];
      last_writer[b] = -1;
    end
    mem_ref.delete();
    foreach (u_mem.mem[a]) mem_ref[a] = u_mem.mem[a];
  endtask

  // Loads and stores finish in their own orders, so a tag is free only once its transfer is done.
  function automatic logic [3:0] free_tag();
    bit used[16];
    foreach (load_q[i]) used[load_q[i].tag] = 1;
    foreach (store_q[i]) used[store_q[i].tag] = 1;
    while (used[next_tag]) next_tag = (next_tag + 1) % 16;
    free_tag = 4'(next_tag);
    next_tag = (next_tag + 1) % 16;
  endfunction

  // TRANSFER DRIVER
  int   send_rate = 70;  // percent of free cycles that offer the next transfer
  logic flush_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_if.xfer_valid <= 1'b0;
    end else begin
      if (dma_if.xfer_valid && dma_if.xfer_ready) begin
        item_t item;
        item = send_q.pop_front();
        if (dma_if.flush) begin
          dropped++;
        end else begin
          if (!item.x.store) item.index = loads_issued++;
          model_accept(item);
          if (item.x.store) store_q.push_back(item);
          else load_q.push_back(item);
        end
      end
      if ((!dma_if.xfer_valid || dma_if.xfer_ready) && send_q.size() > 0 &&
          load_q.size() + store_q.size() + 1 < max_in_flight && $urandom_range(
              99
          ) < send_rate) begin
        send_q[0].tag = free_tag();
        dma_if.xfer_valid <= 1'b1;
        dma_if.xfer <= send_q[0].x;
        dma_if.xfer_tag <= send_q[0].tag;
      end else if (dma_if.xfer_ready) begin
        dma_if.xfer_valid <= 1'b0;
      end
    end
  end

  // COMPLETION CHECKS
  always @(posedge clk) begin
    flush_q <= dma_if.flush;
    if (rst_n && dma_if.xfer_done) begin
      if (flush_q) begin
        fail($sformatf("done for tag %0d during a flush", dma_if.xfer_done_tag));
      end else if (load_q.size() > 0 && load_q[0].tag == dma_if.xfer_done_tag) begin
        check_load(load_q.pop_front());
        loads_done++;
      end else if (store_q.size() > 0 && store_q[0].tag == dma_if.xfer_done_tag) begin
        check_store(store_q.pop_front());
        stores_done++;
      end else begin
        fail($sformatf("unexpected done for tag %0d", dma_if.xfer_done_tag));
      end
    end
  end

  // DESCRIPTOR FETCHES
  int     desc_errors = 0;
  longint desc_send       [$];
  longint desc_wait       [$];
  int     desc_beat = 0;
  int     descs_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_if.desc_valid <= 1'b0;
    end else begin
      if (dma_if.desc_valid && dma_if.desc_ready) begin
        automatic longint a = desc_send.pop_front();
        if (!dma_if.flush) desc_wait.push_back(a);
      end
      if ((!dma_if.desc_valid || dma_if.desc_ready) && desc_send.size() > 0 && $urandom_range(
              99
          ) < 20) begin
        dma_if.desc_valid <= 1'b1;
        dma_if.desc_addr  <= AXI_ADDR_W'(desc_send[0]);
      end else if (dma_if.desc_ready) begin
        dma_if.desc_valid <= 1'b0;
      end
      if (dma_if.desc_beat_valid) begin
        if (flush_q || desc_wait.size() == 0) begin
          fail("descriptor beat with no fetch outstanding");
        end else begin
          automatic longint a = desc_wait[0] + 32 * desc_beat;
          logic [AXI_DATA_W-1:0] expected;
          logic error;
          for (int b = 0; b < AXI_STRB_W; b++) expected[8*b+:8] = u_mem.peek(a + b);
          error = u_mem.window_resp(u_mem.read_windows, a) != AXI_RESP_OKAY;
          if (dma_if.desc_beat_error != error) fail("descriptor beat error flag wrong");
          if (error) desc_errors++;
          if (!error && dma_if.desc_beat != expected) begin
            fail($sformatf("descriptor 0x%010x beat %0d data wrong", desc_wait[0], desc_beat));
          end
          if (dma_if.desc_beat_last != (desc_beat == DESC_BEATS - 1)) begin
            fail("desc_beat_last on the wrong beat");
          end
          if (desc_beat == DESC_BEATS - 1) begin
            desc_beat = 0;
            void'(desc_wait.pop_front());
            descs_done++;
          end else begin
            desc_beat++;
          end
        end
      end
    end
  end

  // ERROR REPORTS AND FLUSH
  // Every failing R beat of a load and every failing B response is one error, reported by a
  // pulse of its own or counted in extra. Descriptor beats carry their error to the fetcher.
  int reports = 0;
  int bus_errors = 0;
  err_code_e report_code;
  longint report_addr;
  int flush_delay = 5;
  longint desc_ar_next = -1;
  bit desc_id[int];

  always @(posedge clk) begin
    if (rst_n && err_if.valid) begin
      if (reports == 0) begin
        report_code = err_if.code;
        report_addr = err_if.addr;
      end
      reports += 1 + int'(err_if.extra);
    end
    if (rst_n && dma_if.desc_valid && dma_if.desc_ready) desc_ar_next = dma_if.desc_addr;
    if (rst_n && arvalid && arready) begin
      desc_id[int'(arid)] = desc_ar_next == longint'(araddr) && arlen == 8'(DESC_BEATS - 1);
      if (desc_id[int'(arid)]) desc_ar_next = -1;
    end
    if (rst_n && rvalid && rready && rresp != AXI_RESP_OKAY && !desc_id[int'(rid)]) bus_errors++;
    if (rst_n && bvalid && bready && bresp != AXI_RESP_OKAY) bus_errors++;
  end

  task automatic flush_until_idle();
    dma_if.flush <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    load_q.delete();
    store_q.delete();
    desc_wait.delete();
    desc_beat = 0;
    while (!dma_if.idle) @(posedge clk);
    repeat ($urandom_range(4)) @(posedge clk);
    dma_if.flush <= 1'b0;
    @(posedge clk);
    check_drained();
    resync();
  endtask

  // Every burst issued before the flush has completed exactly once.
  function automatic void check_drained();
    if (u_mem.reads.size() != 0 || u_mem.ar_count != u_mem.r_burst_count) begin
      fail($sformatf(
           "reads not drained: %0d AR, %0d bursts returned", u_mem.ar_count, u_mem.r_burst_count));
    end
    if (u_mem.writes.size() != 0 || u_mem.responses.size() != 0 ||
        u_mem.aw_count != u_mem.w_burst_count || u_mem.aw_count != u_mem.b_count) begin
      fail($sformatf(
           "writes not drained: %0d AW, %0d W bursts, %0d B",
           u_mem.aw_count,
           u_mem.w_burst_count,
           u_mem.b_count
           ));
    end
  endfunction

  // STIMULUS
  longint store_cursor = 0;

  function automatic int pick_size();
    int c = $urandom_range(99);
    if (short_rows) return $urandom_range(48, 1);
    if (c < 45) return $urandom_range(64, 1);
    if (c < 75) return $urandom_range(600, 65);
    if (c < 95) return $urandom_range(3000, 601);
    return $urandom_range(9000, 3001);
  endfunction

  function automatic void pick_counts(ref xfer_t x, input int budget);
    x.count1 = 1;
    x.count2 = 1;
    x.count3 = 1;
    if ($urandom_range(3) != 0) x.count1 = $urandom_range(8, 1);
    if ($urandom_range(2) == 0) x.count2 = $urandom_range(3, 1);
    if ($urandom_range(3) == 0) x.count3 = $urandom_range(2, 1);
    while (x.size0 * x.count1 * x.count2 * x.count3 > budget && x.count1 > 1) x.count1--;
    while (x.size0 * x.count1 * x.count2 * x.count3 > budget && x.count2 > 1) x.count2--;
    while (x.size0 * x.count1 * x.count2 * x.count3 > budget && x.count3 > 1) x.count3--;
  endfunction

  function automatic int spad_span(xfer_t x);
    return (x.count1 - 1) * x.spad_stride1 + (x.count2 - 1) * x.spad_stride2 +
        (x.count3 - 1) * x.spad_stride3 + x.size0;
  endfunction

  function automatic void pick_spad(ref xfer_t x, input int base, input int limit);
    int span;
    x.spad_stride1 = $urandom_range(x.size0 + 48);
    x.spad_stride2 = $urandom_range(x.count1 * x.spad_stride1 + 48);
    x.spad_stride3 = $urandom_range(x.count2 * x.spad_stride2 + 48);
    span = spad_span(x);
    x.spad_addr = SPAD_ADDR_W'(base + $urandom_range(limit - span));
  endfunction

  function automatic xfer_t random_load();
    xfer_t x = '0;
    x.store = 1'b0;
    x.size0 = 16'(pick_size());
    pick_counts(x, 20000);
    if ($urandom_range(15) == 0) begin
      x.ext_addr = AXI_ADDR_W'(ADDR_MASK + 1 - $urandom_range(3000));  // wraps past 2^40
    end else begin
      x.ext_addr = AXI_ADDR_W'(LOAD_EXT_BASE + $urandom_range(1 << 22));
    end
    x.ext_stride1 = $urandom_range(x.size0 + 200);
    x.ext_stride2 = $urandom_range(20000);
    x.ext_stride3 = $urandom_range(70000);
    pick_spad(x, 0, LOAD_SPAD_BYTES);
    return x;
  endfunction

  function automatic xfer_t random_store();
    xfer_t  x = '0;
    longint span;
    x.store = 1'b1;
    x.size0 = 16'(pick_size());
    pick_counts(x, 20000);
    // Rows of a store never overlap, so every byte has one expected value.
    x.ext_stride1 = x.size0 + $urandom_range(96);
    x.ext_stride2 = x.count1 * x.ext_stride1 + $urandom_range(96);
    x.ext_stride3 = x.count2 * x.ext_stride2 + $urandom_range(96);
    span = longint'(x.count3) * x.ext_stride3;
    x.ext_addr = AXI_ADDR_W'(STORE_EXT_BASE + store_cursor + $urandom_range(64));
    store_cursor += span + 256;
    pick_spad(x, STORE_SPAD_BASE, SPAD_BYTES - STORE_SPAD_BASE);
    return x;
  endfunction

  task automatic queue_xfer(xfer_t x);
    item_t item;
    item.x = x;
    item.tag = 'x;
    item.index = -1;
    send_q.push_back(item);
  endtask

  task automatic wait_quiet();
    while (send_q.size() > 0 || load_q.size() > 0 || store_q.size() > 0 || desc_send.size() > 0 ||
           desc_wait.size() > 0 || dma_if.xfer_valid || dma_if.desc_valid || !dma_if.idle) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic random_traffic(int count, int store_percent);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(99) < store_percent) queue_xfer(random_store());
      else queue_xfer(random_load());
      if ($urandom_range(9) == 0) begin
        desc_send.push_back(LOAD_EXT_BASE + 256 * longint'($urandom_range(1 << 14)));
      end
    end
  endtask

  // TESTS
  task automatic test_random();
    int count;
    if (!$value$plusargs("xfers=%d", count)) count = 60;
    random_traffic(count, store_percent);
    if (!short_rows) begin
      xfer_t x = '0;
      // longest rows, unaligned on both sides
      x.size0 = 16'hffff;
      x.count1 = 1;
      x.count2 = 1;
      x.count3 = 1;
      x.ext_addr = AXI_ADDR_W'(LOAD_EXT_BASE + 17);
      x.spad_addr = SPAD_ADDR_W'(9 + $urandom_range(100000));
      queue_xfer(x);
      x.store = 1'b1;
      x.ext_addr = AXI_ADDR_W'(STORE_EXT_BASE + store_cursor + 3);
      x.spad_addr = SPAD_ADDR_W'(STORE_SPAD_BASE + 21 + $urandom_range(100000));
      store_cursor += 70000;
      queue_xfer(x);
    end
    wait_quiet();
    check_all();
    if (loads_done + stores_done != count + (short_rows ? 0 : 2)) begin
      fail("not every transfer completed");
    end
    $display("random: %0d loads, %0d stores, %0d descriptors", loads_done, stores_done, descs_done);
  endtask

  task automatic test_pitch40();
    for (int n = 0; n < 12; n++) begin
      xfer_t x = '0;
      x.size0 = 40;
      x.count1 = 16'($urandom_range(120, 20));
      x.count2 = 1;
      x.count3 = 1;
      x.ext_stride1 = 40;
      x.spad_stride1 = 40;
      if (n % 3 == 2) begin
        x.store = 1'b1;
        x.ext_addr = AXI_ADDR_W'(STORE_EXT_BASE + store_cursor + $urandom_range(63));
        store_cursor += 40 * x.count1 + 128;
        x.spad_addr = SPAD_ADDR_W'(STORE_SPAD_BASE + $urandom_range(200000));
      end else begin
        x.ext_addr  = AXI_ADDR_W'(LOAD_EXT_BASE + $urandom_range(1 << 20));
        x.spad_addr = SPAD_ADDR_W'($urandom_range(200000));
      end
      queue_xfer(x);
    end
    begin
      // a store that wraps past the top of the address space
      xfer_t x = '0;
      x.store = 1'b1;
      x.size0 = 40;
      x.count1 = 30;
      x.count2 = 1;
      x.count3 = 1;
      x.ext_stride1 = 40;
      x.spad_stride1 = 40;
      x.ext_addr = AXI_ADDR_W'(ADDR_MASK + 1 - 600 + $urandom_range(63));
      x.spad_addr = SPAD_ADDR_W'(STORE_SPAD_BASE + $urandom_range(200000));
      queue_xfer(x);
    end
    wait_quiet();
    check_all();
    $display("pitch40: %0d loads, %0d stores", loads_done, stores_done);
  endtask

  task automatic test_flush();
    for (int episode = 0; episode < 10; episode++) begin
      int waited = 0;
      desc_send.push_back(LOAD_EXT_BASE + 256 * longint'($urandom_range(1 << 14)));
      for (int n = 0; n < 6; n++) begin
        xfer_t x = random_store();
        queue_xfer(random_load());
        x.size0 = 16'($urandom_range(4000, 600));
        pick_counts(x, 20000);
        x.ext_stride1 = x.size0 + 32;
        x.ext_stride2 = x.count1 * x.ext_stride1;
        x.ext_stride3 = x.count2 * x.ext_stride2;
        store_cursor += longint'(x.count3) * x.ext_stride3 + 256;
        pick_spad(x, STORE_SPAD_BASE, SPAD_BYTES - STORE_SPAD_BASE);
        queue_xfer(x);
      end
      // Flush with reads outstanding on several IDs and a write burst half sent.
      while (waited < 20000) begin
        bit half_sent = 0;
        foreach (u_mem.writes[i]) begin
          if (u_mem.writes[i].sent > 0 && u_mem.writes[i].sent <= u_mem.writes[i].len)
            half_sent = 1;
        end
        if (u_mem.reads.size() >= 4 && half_sent) break;
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail("no point with reads outstanding and a write half sent");
      // Every other flush also catches a descriptor fetch in flight.
      if (episode % 2 == 1) begin
        longint desc = LOAD_EXT_BASE + 256 * longint'($urandom_range(1 << 14));
        bit     out = 0;
        desc_send.push_back(desc);
        for (int n = 0; n < 3000 && !out; n++) begin
          @(posedge clk);
          foreach (u_mem.reads[i]) if (u_mem.reads[i].addr == desc) out = 1;
        end
        if (!out) fail("descriptor fetch never issued");
        repeat ($urandom_range(20)) @(posedge clk);
      end
      $display("flush %0d at cycle %0d: %0d reads outstanding", episode, cycle, u_mem.reads.size());
      flush_until_idle();
      send_q.delete();
      desc_send.delete();
    end
    random_traffic(20, 40);
    wait_quiet();
    check_all();
    if (dropped == 0) fail("no transfer was dropped by a flush");
    $display("flush: %0d dropped while flushing, %0d loads and %0d stores after", dropped,
             loads_done, stores_done);
  endtask

  task automatic error_episode(string what, err_code_e code, bit read);
    int waited = 0;
    while (reports == 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (reports == 0) begin
      fail($sformatf("%s: no error report", what));
      return;
    end
    if (report_code != code) fail($sformatf("%s: code %0d", what, report_code));
    if (report_addr != (read ? u_mem.first_read_error : u_mem.first_write_error)) begin
      fail($sformatf(
           "%s: address 0x%010x, first failing burst at 0x%010x",
           what,
           report_addr,
           read ? u_mem.first_read_error : u_mem.first_write_error
           ));
    end
    repeat ($urandom_range(flush_delay)) @(posedge clk);
    flush_until_idle();
    if (reports != bus_errors) begin
      fail($sformatf("%s: %0d errors reported, %0d on the bus", what, reports, bus_errors));
    end
    send_q.delete();
    $display("%s: reported code %0d at 0x%010x, %0d errors in all", what, report_code, report_addr,
             reports);
    reports = 0;
    bus_errors = 0;
    u_mem.first_read_error = -1;
    u_mem.first_write_error = -1;
  endtask

  task automatic test_errors();
    xfer_t  x;
    longint base;
    // read error inside a load
    u_mem.read_windows.push_back('{LOAD_EXT_BASE + 40000, LOAD_EXT_BASE + 40100, AXI_RESP_SLVERR});
    random_traffic(3, 0);
    x = random_load();
    x.ext_addr = AXI_ADDR_W'(LOAD_EXT_BASE + 30000);
    x.size0 = 16000;
    x.count1 = 1;
    x.count2 = 1;
    x.count3 = 1;
    x.spad_addr = 1000;
    queue_xfer(x);
    random_traffic(3, 50);
    error_episode("load read error", ERR_AXI_READ, 1'b1);
    u_mem.read_windows.delete();

    // write error inside a store
    base = STORE_EXT_BASE + store_cursor;
    u_mem.write_windows.push_back('{base + 3000, base + 3001, AXI_RESP_SLVERR});
    x = random_store();
    x.ext_addr = AXI_ADDR_W'(base);
    x.size0 = 8000;
    x.count1 = 1;
    x.count2 = 1;
    x.count3 = 1;
    x.ext_stride1 = 8000;
    x.spad_addr = STORE_SPAD_BASE + 7;
    store_cursor += 20000;
    queue_xfer(x);
    random_traffic(4, 50);
    error_episode("store write error", ERR_AXI_WRITE, 1'b0);
    u_mem.write_windows.delete();

    // decode error on a descriptor fetch
    u_mem.read_windows.push_back('{LOAD_EXT_BASE + 512 + 64, LOAD_EXT_BASE + 512 + 96,
                                 AXI_RESP_DECERR});
    desc_send.push_back(LOAD_EXT_BASE + 256);
    desc_send.push_back(LOAD_EXT_BASE + 512);
    wait_quiet();
    if (reports != 0) fail($sformatf("descriptor read error: %0d reports", reports));
    if (desc_errors == 0) fail("descriptor read error: no beat carried the error");
    $display("descriptor read error: %0d beats carried it", desc_errors);
    u_mem.read_windows.delete();
    u_mem.first_read_error = -1;

    // Poisoned scratchpad words are stored with WSTRB zero and the rest lands.
    for (int w = 0; w < 40; w++) begin
      u_spad.poisoned[(STORE_SPAD_BASE+4096)/SPAD_WORD_BYTES+3*w] = 1'b1;
    end
    x = '0;
    x.store = 1'b1;
    x.size0 = 1900;
    x.count1 = 1;
    x.count2 = 1;
    x.count3 = 1;
    x.ext_addr = AXI_ADDR_W'(STORE_EXT_BASE + store_cursor + 5);
    x.spad_addr = STORE_SPAD_BASE + 4096 + 9;
    store_cursor += 4096;
    queue_xfer(x);
    random_traffic(4, 30);
    wait_quiet();
    check_all();
    if (reports != 0) fail("the engine reported a scratchpad error itself");
    $display("errors: %0d loads and %0d stores checked after the episodes", loads_done,
             stores_done);
  endtask

  task automatic measure(string what, xfer_t x, output real beats_per_cycle);
    longint start;
    longint beats;
    beats = 0;
    for (int i1 = 0; i1 < x.count1; i1++) begin
      longint e = row_ext(x, i1, 0, 0);
      beats += ((e + x.size0 - 1) >> 5) - (e >> 5) + 1;
    end
    queue_xfer(x);
    while (!(dma_if.xfer_valid && dma_if.xfer_ready)) @(posedge clk);
    start = cycle;
    while (load_q.size() > 0 || send_q.size() > 0) @(posedge clk);
    beats_per_cycle = real'(beats) / real'(cycle - start);
    $display("%s: %0d beats in %0d cycles", what, beats, cycle - start);
  endtask

  // W beats from the first to the last, so the rate is that of the store path alone.
  longint w_beats = 0;
  longint w_first = -1;
  longint w_last = -1;

  always @(posedge clk) begin
    if (wvalid && wready) begin
      if (w_first < 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end
  end

  task automatic measure_store(string what, xfer_t x, output real beats_per_cycle);
    longint start;
    w_beats = 0;
    w_first = -1;
    queue_xfer(x);
    while (!(dma_if.xfer_valid && dma_if.xfer_ready)) @(posedge clk);
    start = cycle;
    wait_quiet();
    beats_per_cycle = real'(w_beats) / real'(w_last - w_first + 1);
    $display("%s: %0d W beats in %0d cycles, %0d cycles from the transfer to the last beat", what,
             w_beats, w_last - w_first + 1, w_last - start);
  endtask

  task automatic test_bandwidth();
    xfer_t x = '0;
    real   rate;
    real   strided;
    u_mem.fixed_latency = 300;
    u_spad.stall = 0;
    // 256 KiB contiguous
    x.size0 = 16'd32768;
    x.count1 = 8;
    x.count2 = 1;
    x.count3 = 1;
    x.ext_addr = AXI_ADDR_W'(LOAD_EXT_BASE);
    x.ext_stride1 = 32768;
    x.spad_addr = 0;
    x.spad_stride1 = 32768;
    measure("contiguous load", x, rate);
    $display("DMA read bandwidth: %0.3f beats/cycle = %0.2f GB/s at 400 MHz (target 10 GB/s)",
             rate, rate * 32.0 * 0.4);
    if (rate * 32.0 * 0.4 < 10.0) fail("read bandwidth below 10 GB/s");
    // 256-byte rows at a 1 KiB pitch
    x.size0 = 256;
    x.count1 = 512;
    x.ext_addr = AXI_ADDR_W'(LOAD_EXT_BASE + 40'h10_0000);
    x.ext_stride1 = 1024;
    x.spad_stride1 = 256;
    measure("strided load", x, strided);
    $display("DMA read bandwidth, 256-byte rows at a 1 KiB pitch: %0.3f beats/cycle = %0.2f GB/s",
             strided, strided * 32.0 * 0.4);
    wait_quiet();
    // 128 KiB contiguous store, one W beat a cycle
    x = '0;
    x.store = 1'b1;
    x.size0 = 16'd32768;
    x.count1 = 4;
    x.count2 = 1;
    x.count3 = 1;
    x.ext_addr = AXI_ADDR_W'(STORE_EXT_BASE);
    x.ext_stride1 = 32768;
    x.spad_addr = SPAD_ADDR_W'(STORE_SPAD_BASE);
    x.spad_stride1 = 32768;
    measure_store("contiguous store", x, rate);
    $display("DMA store rate: %0.3f beats/cycle = %0.2f GB/s at 400 MHz (target 1 beat a cycle)",
             rate, rate * 32.0 * 0.4);
    if (rate < 1.0) fail("store path below one beat a cycle");
    check_all();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", pass_name)) pass_name = {"dma_", test_name};
    process::self().srandom(seed);
    u_mem.seed  = seed * 3 + 1;
    u_spad.seed = seed * 5 + 2;
    void'($value$plusargs("mem_stall=%d", u_mem.stall));
    void'($value$plusargs("aw_with_w=%d", u_mem.aw_with_w));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("spad_stall=%d", u_spad.stall));
    void'($value$plusargs("in_flight=%d", max_in_flight));
    void'($value$plusargs("stores=%d", store_percent));
    short_rows = $test$plusargs("short_rows");
    dma_if.flush = 1'b0;
    dma_if.xfer_valid = 1'b0;
    dma_if.desc_valid = 1'b0;
    for (int b = 0; b < SPAD_BYTES; b++) begin
      automatic byte value = byte'($urandom);
      u_spad.mem[b] = value;
      spad_ref[b] = value;
      last_writer[b] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "random":    test_random();
      "pitch40":   test_pitch40();
      "flush":     test_flush();
      "errors":    test_errors();
      "bandwidth": test_bandwidth();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    errors += u_mem.errors + u_spad.errors + int'(jnp_sva_pkg::failures);
    if (errors == 0) $display("TEST PASSED %s", pass_name);
    else $display("TEST FAILED %s: %0d errors", pass_name, errors);
    $finish;
  end

endmodule
