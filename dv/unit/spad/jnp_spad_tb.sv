// Unit testbench of the scratchpad.
module jnp_spad_tb;
  import jnp_pkg::*;
  import jnp_spad_tb_pkg::*;

  localparam int NUM_PORTS = 10;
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
  localparam int WORDS = SPAD_BANKS * SPAD_ROWS;
  localparam int MAX_WAIT = 32;  // cycles a held request may wait, outside reset and init
  localparam int INIT_LIMIT = SPAD_INIT_CYCLES + 16;
  localparam int SCRUB_GAP = 19;  // cycles between scrub reads when the interval is shorter
  localparam int SCRUB_WAIT = 18;  // cycles a scrub read may wait for its bank

  localparam string PORT_NAME[NUM_PORTS] = '{
      "fetch_row",
      "fetch_word",
      "dma_wr0",
      "dma_wr1",
      "dma_rd",
      "dma_rd1",
      "vpu_rd",
      "vpu_rd1",
      "vpu_wr",
      "vpu_wr1"
  };

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 200_000;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // DESIGN
  jnp_csr_if csr_if ();
  jnp_stats_if stats_if ();
  jnp_err_if err_if ();
  jnp_spad_if port_if[NUM_PORTS] ();

  jnp_spad u_spad (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr_if.spad),
      .stats     (stats_if.spad),
      .err       (err_if.src),
      .dma_wr0   (port_if[DMA_WR0].spad),
      .dma_wr1   (port_if[DMA_WR1].spad),
      .dma_rd    (port_if[DMA_RD].spad),
      .dma_rd1   (port_if[DMA_RD1].spad),
      .fetch_row (port_if[FETCH_ROW].spad),
      .fetch_word(port_if[FETCH_WORD].spad),
      .vpu_rd    (port_if[VPU_RD].spad),
      .vpu_rd1   (port_if[VPU_RD1].spad),
      .vpu_wr    (port_if[VPU_WR].spad),
      .vpu_wr1   (port_if[VPU_WR1].spad)
  );

  initial begin
    csr_if.scrub_en = 1'b0;
    csr_if.scrub_interval = 16'd256;
  end

  // CLIENT DRIVERS
  // Each port offers the items of its queue in order and holds an offer until it is taken.
  item_t                                      queue         [NUM_PORTS][$];
  logic  [NUM_PORTS-1:0]                      mon_valid;
  logic  [NUM_PORTS-1:0]                      mon_ready;
  logic  [NUM_PORTS-1:0]                      mon_write;
  logic  [NUM_PORTS-1:0][   SPAD_WADDR_W-1:0] mon_addr;
  logic  [NUM_PORTS-1:0][    SPAD_WORD_W-1:0] mon_wdata;
  logic  [NUM_PORTS-1:0][SPAD_WORD_BYTES-1:0] mon_wmask;
  logic  [NUM_PORTS-1:0]                      mon_rsp_valid;
  logic  [NUM_PORTS-1:0][    SPAD_WORD_W-1:0] mon_rsp_rdata;
  logic  [NUM_PORTS-1:0]                      mon_rsp_error;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_client
    initial begin
      port_if[p].req_valid = 1'b0;
      port_if[p].req_write = 1'b0;
      port_if[p].req_addr  = '0;
      port_if[p].req_wdata = '0;
      port_if[p].req_wmask = '0;
    end

    always @(posedge clk) begin
      if (!port_if[p].req_valid || port_if[p].req_ready) begin
        if (queue[p].size() != 0 && queue[p][0].gap > 0) begin
          queue[p][0].gap--;
          port_if[p].req_valid <= 1'b0;
        end else if (queue[p].size() != 0) begin
          item_t item;
          item = queue[p].pop_front();
          port_if[p].req_valid <= 1'b1;
          port_if[p].req_write <= item.write;
          port_if[p].req_addr  <= item.addr;
          port_if[p].req_wdata <= item.wdata;
          port_if[p].req_wmask <= item.wmask;
        end else begin
          port_if[p].req_valid <= 1'b0;
        end
      end
    end

    assign mon_valid[p] = port_if[p].req_valid;
    assign mon_ready[p] = port_if[p].req_ready;
    assign mon_write[p] = port_if[p].req_write;
    assign mon_addr[p] = port_if[p].req_addr;
    assign mon_wdata[p] = port_if[p].req_wdata;
    assign mon_wmask[p] = port_if[p].req_wmask;
    assign mon_rsp_valid[p] = port_if[p].rsp_valid;
    assign mon_rsp_rdata[p] = port_if[p].rsp_rdata;
    assign mon_rsp_error[p] = port_if[p].rsp_error;
  end

  // REFERENCE MODEL
  typedef struct {
    longint                due;
    bit [SPAD_WORD_W-1:0]  data;
    bit                    bad;
    bit [SPAD_WADDR_W-1:0] addr;
  } expect_t;

  bit [SPAD_WORD_W-1:0] mem[WORDS];
  word_state_e state[WORDS];
  expect_t expected[NUM_PORTS][$];
  bit [SPAD_WADDR_W-1:0] ded_due[longint][$];
  int ce_due[longint];
  bit strict = 1'b1;  // predict every report and correction count
  bit [SPAD_WADDR_W-1:0] reports[$];
  longint ce_total = 0;
  int waiting[NUM_PORTS];
  int max_wait[NUM_PORTS];
  longint last_accept[NUM_PORTS];
  longint accepted[NUM_PORTS];
  longint scrub_grants = 0;
  longint extra_total = 0;
  longint last_scrub = 0;
  longint scrub_gap_max = 0;
  int scrub_waiting = 0;
  bit scrub_walking = 1'b0;  // a scrub read since the last reset
  int scrub_wait_max = 0;
  bit [SPAD_WADDR_W-1:0] last_scrub_addr;

  function automatic void model_reset();
    foreach (mem[w]) begin
      mem[w]   = '0;
      state[w] = WORD_CLEAN;
    end
    foreach (expected[p]) expected[p].delete();
    ded_due.delete();
    ce_due.delete();
  endfunction

  function automatic void accept(input int p);
    bit [SPAD_WADDR_W-1:0] a;
    a = mon_addr[p];
    if (!mon_write[p]) begin
      expected[p].push_back('{cycle + SPAD_RD_LATENCY, mem[a], state[a] == WORD_BAD, a});
      if (state[a] == WORD_BAD) ded_due[cycle+SPAD_RD_LATENCY].push_back(a);
      if (state[a] == WORD_FLIP) ce_due[cycle+SPAD_RD_LATENCY]++;
    end else if (&mon_wmask[p]) begin
      mem[a]   = mon_wdata[p];
      state[a] = WORD_CLEAN;
    end else if (state[a] == WORD_BAD) begin
      ded_due[cycle+SPAD_RD_LATENCY].push_back(a);
    end else begin
      if (state[a] == WORD_FLIP) ce_due[cycle+SPAD_RD_LATENCY]++;
      mem[a]   = merge(mem[a], mon_wdata[p], mon_wmask[p]);
      state[a] = WORD_CLEAN;
    end
  endfunction

  function automatic void check_response(input int p);
    expect_t item;
    if (expected[p].size() == 0) begin
      fail($sformatf("%s: response without a read", PORT_NAME[p]));
      return;
    end
    item = expected[p].pop_front();
    if (item.due != cycle) begin
      fail($sformatf("%s: word %0h answered off time", PORT_NAME[p], item.addr));
    end
    if (item.bad && !mon_rsp_error[p]) begin
      fail($sformatf("%s: no rsp_error on bad word %0h", PORT_NAME[p], item.addr));
    end else if (!item.bad && mon_rsp_error[p]) begin
      fail($sformatf("%s: rsp_error on word %0h", PORT_NAME[p], item.addr));
    end else if (!item.bad && mon_rsp_rdata[p] !== item.data) begin
      fail($sformatf("%s: word %0h read %h", PORT_NAME[p], item.addr, mon_rsp_rdata[p]));
      $display("  expected %h", item.data);
    end
  endfunction

  function automatic void check_reports();
    bit [SPAD_WADDR_W-1:0] waddr;
    int                    ce_expected;
    waddr = SPAD_WADDR_W'(err_if.addr >> 4);
    if (err_if.valid && (err_if.addr[3:0] != 4'h0 || err_if.addr >> SPAD_ADDR_W != 0)) begin
      fail($sformatf("report address %h is not a word of the scratchpad", err_if.addr));
    end
    if (err_if.valid && err_if.code != ERR_SPAD_DED) fail("report code is not SPAD_DED");
    if (strict) begin
      if (err_if.valid && !ded_due.exists(cycle)) begin
        fail($sformatf("unexpected report of word %0h", waddr));
      end else if (err_if.valid) begin
        bit [SPAD_WADDR_W-1:0] lowest;
        lowest = ded_due[cycle][0];
        foreach (ded_due[cycle][i]) begin
          if (spad_bank(ded_due[cycle][i]) < spad_bank(lowest)) lowest = ded_due[cycle][i];
        end
        if (waddr != lowest) fail($sformatf("report of word %0h, expected %0h", waddr, lowest));
        if (err_if.extra != 4'(ded_due[cycle].size() - 1)) begin
          fail($sformatf("extra %0d with %0d reports due", err_if.extra, ded_due[cycle].size()));
        end
        extra_total += err_if.extra;
      end else if (ded_due.exists(cycle)) begin
        fail($sformatf("no report for word %0h", ded_due[cycle][0]));
      end
      ce_expected = ce_due.exists(cycle) ? ce_due[cycle] : 0;
      if (stats_if.spad_ce != 5'(ce_expected)) begin
        fail($sformatf("spad_ce %0d, expected %0d", stats_if.spad_ce, ce_expected));
      end
    end else if (err_if.valid) begin
      reports.push_back(waddr);
    end
    ce_total += stats_if.spad_ce;
    ded_due.delete(cycle);
    ce_due.delete(cycle);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      scrub_walking = 1'b0;
      foreach (waiting[p]) waiting[p] = 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mon_rsp_valid[p]) begin
          check_response(p);
        end else if (expected[p].size() != 0 && expected[p][0].due <= cycle) begin
          fail($sformatf("%s: no response for word %0h", PORT_NAME[p], expected[p][0].addr));
          void'(expected[p].pop_front());
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mon_valid[p] && mon_ready[p]) begin
          accept(p);
          if (waiting[p] > max_wait[p]) max_wait[p] = waiting[p];
          waiting[p] = 0;
          last_accept[p] = cycle;
          accepted[p]++;
        end else if (mon_valid[p] && csr_if.spad_init_done) begin
          waiting[p]++;
          if (waiting[p] == MAX_WAIT + 1) fail($sformatf("%s starved", PORT_NAME[p]));
        end
      end

      check_reports();

      if (u_spad.scrub_request && !u_spad.scrub_grant) begin
        scrub_waiting++;
      end else begin
        if (scrub_waiting > scrub_wait_max) scrub_wait_max = scrub_waiting;
        scrub_waiting = 0;
      end
      if (u_spad.scrub_grant) begin
        if (scrub_walking && cycle - last_scrub > scrub_gap_max) begin
          scrub_gap_max = cycle - last_scrub;
        end
        if (scrub_walking && u_spad.scrub_addr != last_scrub_addr + 1'b1) begin
          fail($sformatf("scrub read of word %0h after %0h", u_spad.scrub_addr, last_scrub_addr));
        end
        scrub_walking = 1'b1;
        last_scrub = cycle;
        last_scrub_addr = u_spad.scrub_addr;
        scrub_grants++;
      end
    end
  end

  // BACKDOOR HELPERS
  task automatic read_code(input bit [SPAD_WADDR_W-1:0] waddr, output bit [SPAD_CODE_W-1:0] code);
    /*verilator no_inline_task*/
    logic [SPAD_CODE_W-1:0] stored;
    u_spad.bank_read(waddr, stored);
    code = stored;
  endtask

  task automatic check_code(input bit [SPAD_WADDR_W-1:0] waddr,
                            input bit [SPAD_CODE_W-1:0] expected_code, input string what);
    /*verilator no_inline_task*/
    bit [SPAD_CODE_W-1:0] code;
    read_code(waddr, code);
    if (code !== expected_code) begin
      fail($sformatf("%s: word %0h stores %h, expected %h", what, waddr, code, expected_code));
    end
  endtask

  task automatic put_word(input bit [SPAD_WADDR_W-1:0] waddr, input bit [SPAD_WORD_W-1:0] data);
    /*verilator no_inline_task*/
    logic [SPAD_WORD_W-1:0] check;
    u_spad.backdoor_write(waddr, data);
    u_spad.backdoor_read(waddr, check);
    if (check !== data) fail($sformatf("backdoor read of word %0h differs", waddr));
    check_code(waddr, encode(data), "backdoor write");
    mem[waddr]   = data;
    state[waddr] = WORD_CLEAN;
  endtask

  // Flips distinct random bits of the stored word.
  task automatic flip_bits(input bit [SPAD_WADDR_W-1:0] waddr, input int count);
    /*verilator no_inline_task*/
    int bits[$];
    while (bits.size() < count) begin
      int b;
      b = $urandom_range(SPAD_CODE_W - 1);
      if (!(b inside {bits})) bits.push_back(b);
    end
    foreach (bits[i]) u_spad.backdoor_flip(waddr, bits[i]);
    state[waddr] = count == 1 ? WORD_FLIP : WORD_BAD;
  endtask

  // SEQUENCING
  function automatic bit busy();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (queue[p].size() != 0 || mon_valid[p] || expected[p].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_idle();
    /*verilator no_inline_task*/
    do @(posedge clk); while (busy());
    repeat (8) @(posedge clk);
  endtask

  task automatic push(input int p, input bit write, input bit [SPAD_WADDR_W-1:0] waddr,
                      input bit [SPAD_WORD_W-1:0] wdata, input bit [SPAD_WORD_BYTES-1:0] wmask,
                      input int gap);
    /*verilator no_inline_task*/
    queue[p].push_back('{write, waddr, wdata, wmask, gap});
  endtask

  function automatic bit [SPAD_WORD_BYTES-1:0] random_mask();
    int pick;
    pick = $urandom_range(5);
    case (pick)
      0: return '0;
      1: return SPAD_WORD_BYTES'(1) << $urandom_range(SPAD_WORD_BYTES - 1);
      default: return SPAD_WORD_BYTES'($urandom);
    endcase
  endfunction

  // Random reads, partial writes and full writes from the given ports over a few words.
  task automatic random_traffic(input int ports, input int count,
                                input bit [SPAD_WADDR_W-1:0] words[$], input int read_pct,
                                input int full_pct, input int max_gap);
    /*verilator no_inline_task*/
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ports[p]) begin
        for (int i = 0; i < count; i++) begin
          int                       kind;
          bit [SPAD_WORD_BYTES-1:0] mask;
          kind = $urandom_range(99);
          mask = kind < read_pct + full_pct ? '1 : random_mask();
          push(p, kind >= read_pct, words[$urandom_range(words.size()-1)], random_word(), mask,
               $urandom_range(max_gap));
        end
      end
    end
  endtask

  function automatic void clear_wait_stats();
    foreach (max_wait[p]) max_wait[p] = 0;
  endfunction

  // RESET AND INITIALIZATION
  task automatic reset_dut(input bit fill_random, input int hold);
    /*verilator no_inline_task*/
    longint start;
    $display("reset at cycle %0d, time %0t", cycle, $time);
    rst_n <= 1'b0;
    repeat (hold) @(posedge clk);
    if (fill_random) begin
      for (int w = 0; w < WORDS; w++) begin
        logic [SPAD_CODE_W-1:0] code;
        code = {$urandom, $urandom, $urandom, $urandom, $urandom};
        u_spad.bank_write(SPAD_WADDR_W'(w), code);
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (!csr_if.spad_init_done) begin
      @(posedge clk);
      if (cycle - start > INIT_LIMIT) begin
        fail("initialization takes too long");
        break;
      end
    end
    $display("initialization took %0d cycles", cycle - start);
  endtask

  task automatic check_all_words(input int max_distance);
    /*verilator no_inline_task*/
    int bad;
    bad = 0;
    for (int w = 0; w < WORDS; w++) begin
      bit [SPAD_CODE_W-1:0] code;
      read_code(SPAD_WADDR_W'(w), code);
      if (state[w] == WORD_BAD) continue;
      if (distance(code, mem[w]) > max_distance) begin
        if (bad < 8) fail($sformatf("word %0h stores %h, expected data %h", w, code, mem[w]));
        bad++;
      end
    end
    if (bad != 0) $display("%0d words differ from the model", bad);
  endtask

  // PHASES
  task automatic phase_init();
    /*verilator no_inline_task*/
    bit     [SPAD_WADDR_W-1:0] words [$];
    longint                    start;

    $display("initialization from random contents");
    check_all_words(0);

    // first partial writes into words that held random bits
    for (int i = 0; i < 64; i++) words.push_back(SPAD_WADDR_W'($urandom));
    foreach (words[i]) begin
      push(i % NUM_PORTS, 1'b1, words[i], random_word(), SPAD_WORD_BYTES'($urandom) & 16'h7ffe, 0);
    end
    wait_idle();
    foreach (words[i]) push((i + 3) % NUM_PORTS, 1'b0, words[i], '0, '0, 0);
    wait_idle();

    // ten ports on ten banks are all taken every cycle
    $display("throughput on distinct banks");
    clear_wait_stats();
    start = cycle;
    for (int i = 0; i < 256; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [SPAD_WADDR_W-1:0] waddr;
        waddr = SPAD_WADDR_W'((i << 4) | p);
        if (i % 3 == 1) push(p, 1'b1, waddr, random_word(), '1, 0);
        else push(p, 1'b0, waddr, '0, '0, 0);
      end
    end
    wait_idle();
    foreach (max_wait[p]) begin
      if (max_wait[p] != 0) fail($sformatf("%s waited on distinct banks", PORT_NAME[p]));
    end
    $display("256 requests a port took %0d cycles", cycle - start - 8);
  endtask

  task automatic phase_traffic();
    /*verilator no_inline_task*/
    bit [SPAD_WADDR_W-1:0] words[$];

    // few words, many hazards
    $display("random traffic on 16 words");
    for (int row = 0; row < 4; row++) begin
      for (int nibble = 0; nibble < 4; nibble++) words.push_back(SPAD_WADDR_W'(row * 16 + nibble));
    end
    random_traffic('1, 1500, words, 40, 20, 2);
    wait_idle();
    words.delete();
    for (int i = 0; i < 3; i++) words.push_back(SPAD_WADDR_W'($urandom));
    random_traffic('1, 800, words, 30, 10, 1);
    wait_idle();

    // one client writing back to back into the same word
    $display("back-to-back partial writes from one port");
    for (int i = 0; i < 200; i++) begin
      push(DMA_WR0, 1'b1, SPAD_WADDR_W'(100 + i / 16), random_word(),
           SPAD_WORD_BYTES'(1) << (i % 16), 0);
    end
    wait_idle();
    for (int i = 0; i < 13; i++) push(VPU_RD, 1'b0, SPAD_WADDR_W'(100 + i), '0, '0, 0);
    wait_idle();

    phase_rows(SPAD_ADDR_W'(19'h01008), 300, 1'b1);
    phase_rows(SPAD_ADDR_W'(19'h20003), 200, 1'b0);
    phase_fairness();
    check_all_words(0);
  endtask

  // Rows of 40 bytes at a 40-byte pitch, split into words as a DMA engine would.
  task automatic phase_rows(input bit [SPAD_ADDR_W-1:0] base, input int rows, input bit two_ports);
    /*verilator no_inline_task*/
    bit [7:0] bytes      [int];
    int       first_word;
    int       last_word;

    $display("%0d rows of 40 bytes at %h on %0d ports", rows, base, two_ports ? 2 : 1);
    first_word = base / 16;
    last_word  = (base + rows * 40 - 1) / 16;

    // background that the edges of the first and last word keep
    for (int w = first_word; w <= last_word; w++) begin
      bit [SPAD_WORD_W-1:0] data;
      data = random_word();
      push(VPU_WR, 1'b1, SPAD_WADDR_W'(w), data, '1, 0);
      for (int k = 0; k < SPAD_WORD_BYTES; k++) bytes[w*16+k] = data[8*k+:8];
    end
    wait_idle();

    for (int r = 0; r < rows; r++) begin
      int start;
      int port;
      start = base + r * 40;
      port  = two_ports && r % 2 == 1 ? DMA_WR1 : DMA_WR0;
      for (int w = start / 16; w <= (start + 39) / 16; w++) begin
        bit [    SPAD_WORD_W-1:0] data;
        bit [SPAD_WORD_BYTES-1:0] mask;
        data = '0;
        mask = '0;
        for (int k = 0; k < SPAD_WORD_BYTES; k++) begin
          int b;
          b = w * 16 + k;
          if (b >= start && b < start + 40) begin
            bit [7:0] value;
            value = 8'($urandom);
            data[8*k+:8] = value;
            mask[k] = 1'b1;
            bytes[b] = value;
          end
        end
        push(port, 1'b1, SPAD_WADDR_W'(w), data, mask, 0);
      end
    end
    wait_idle();

    // byte for byte, through the backdoor and through reads
    for (int w = first_word; w <= last_word; w++) begin
      bit [SPAD_CODE_W-1:0] code;
      read_code(SPAD_WADDR_W'(w), code);
      for (int k = 0; k < SPAD_WORD_BYTES; k++) begin
        if (code[8*k+:8] !== bytes[w*16+k]) begin
          fail($sformatf("byte %h holds %h, expected %h", w * 16 + k, code[8*k+:8], bytes[w*16+k]));
        end
      end
      if (distance(code, code[SPAD_WORD_W-1:0]) != 0) fail($sformatf("check bits of word %0h", w));
      push(DMA_RD, 1'b0, SPAD_WADDR_W'(w), '0, '0, 0);
    end
    wait_idle();
  endtask

  // Every port hammers one bank with reads and writes.
  task automatic phase_fairness();
    /*verilator no_inline_task*/
    bit [SPAD_WADDR_W-1:0] words[$];
    $display("ten ports on one bank");
    for (int row = 0; row < 6; row++) words.push_back(bank_word(5, row * 7));
    clear_wait_stats();
    random_traffic('1, 400, words, 50, 20, 0);
    wait_idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("  %s longest wait %0d cycles", PORT_NAME[p], max_wait[p]);
    end

    // Reads from the eight rotating ports alone are served in turn, each within seven cycles.
    $display("rotating ports on one bank");
    clear_wait_stats();
    random_traffic(32'h3fc, 200, words, 100, 0, 0);
    wait_idle();
    for (int p = DMA_WR0; p <= VPU_WR1; p++) begin
      if (max_wait[p] > 7)
        fail($sformatf("%s waited %0d cycles in rotation", PORT_NAME[p], max_wait[p]));
    end

    // a fetch port ahead of the rotating ones
    $display("fetch port against rotating ports");
    begin
      longint start_count[NUM_PORTS];
      start_count = accepted;
      random_traffic(32'h3fd, 300, words, 100, 0, 0);
      repeat (400) @(posedge clk);
      for (int p = DMA_WR0; p <= VPU_WR1; p++) begin
        if (accepted[p] - start_count[p] >= accepted[FETCH_ROW] - start_count[FETCH_ROW]) begin
          fail($sformatf("%s served as often as fetch_row", PORT_NAME[p]));
        end
      end
      wait_idle();
    end
  endtask

  task automatic phase_ecc();
    /*verilator no_inline_task*/
    bit [SPAD_WADDR_W-1:0] words[$];
    bit [SPAD_WADDR_W-1:0] pool [$];

    // one flipped bit in a word of every bank, read by all ports together
    $display("single-bit errors");
    ce_total = 0;
    for (int b = 0; b < SPAD_BANKS; b++)
      words.push_back(bank_word(b, $urandom_range(SPAD_ROWS - 1)));
    foreach (words[i]) begin
      put_word(words[i], random_word());
      flip_bits(words[i], 1);
    end
    for (int k = 0; k < SPAD_BANKS; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) push(p, 1'b0, words[(p+k)%SPAD_BANKS], '0, '0, 0);
    end
    wait_idle();
    if (ce_total != NUM_PORTS * SPAD_BANKS) begin
      fail($sformatf("%0d corrections counted, expected %0d", ce_total, NUM_PORTS * SPAD_BANKS));
    end
    check_all_words(1);

    // a partial write stores the corrected word, a full write replaces it
    foreach (words[i]) begin
      if (i % 2 == 0) push(VPU_WR, 1'b1, words[i], random_word(), 16'h00f0, 0);
      else push(DMA_WR0, 1'b1, words[i], random_word(), '1, 0);
    end
    wait_idle();
    foreach (words[i]) push(FETCH_WORD, 1'b0, words[i], '0, '0, 0);
    wait_idle();
    check_all_words(0);

    // two flipped bits, reported with the word address
    $display("double-bit errors");
    words.delete();
    for (int b = 0; b < SPAD_BANKS; b++)
      words.push_back(bank_word(b, $urandom_range(SPAD_ROWS - 1)));
    foreach (words[i]) begin
      put_word(words[i], random_word());
      flip_bits(words[i], 2);
    end
    extra_total = 0;
    for (int k = 0; k < 4; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) push(p, 1'b0, words[(p*2+k)%SPAD_BANKS], '0, '0, 0);
    end
    wait_idle();
    $display("  %0d further detections counted in extra", extra_total);
    if (extra_total == 0) fail("no cycle with several uncorrectable words");

    // a partial write into an uncorrectable word is dropped
    for (int i = 0; i < 4; i++) begin
      bit [SPAD_CODE_W-1:0] stored;
      read_code(words[i], stored);
      push(DMA_WR1, 1'b1, words[i], random_word(), 16'h0ff0, 0);
      wait_idle();
      check_code(words[i], stored, "partial write into a bad word");
    end

    // a full write repairs it
    for (int i = 0; i < 8; i++) push(DMA_WR0, 1'b1, words[i], random_word(), '1, 0);
    for (int i = 0; i < 8; i++) push(DMA_RD, 1'b0, words[i], '0, '0, 3);
    wait_idle();

    // hazards on words with errors
    $display("random traffic on words with errors");
    for (int i = 0; i < 12; i++) pool.push_back(bank_word(i % 4, i));
    foreach (pool[i]) begin
      put_word(pool[i], random_word());
      if (i % 3 != 0) flip_bits(pool[i], i % 3);
    end
    random_traffic('1, 400, pool, 50, 15, 3);
    wait_idle();
    check_all_words(1);
  endtask

  task automatic phase_scrub();
    /*verilator no_inline_task*/
    bit     [SPAD_WADDR_W-1:0] corr   [$];
    bit     [SPAD_WADDR_W-1:0] uncorr [$];
    bit     [SPAD_WADDR_W-1:0] sorted [$];
    longint                    grants;

    strict = 1'b0;

    // interval
    $display("scrub interval");
    check_interval(1'b0, 16'd5, 0);
    check_interval(1'b1, 16'd7, 100);
    check_interval(1'b1, 16'd0, 700);
    check_interval(1'b1, 16'd1, 700);
    check_interval(1'b1, 16'd256, 3);

    // a sweep with single-bit and double-bit errors
    $display("scrub sweep");
    csr_if.scrub_en = 1'b0;
    while (corr.size() < 24) begin
      bit [SPAD_WADDR_W-1:0] waddr;
      waddr = SPAD_WADDR_W'($urandom);
      if (!(waddr inside {corr})) corr.push_back(waddr);
    end
    while (uncorr.size() < 8) begin
      bit [SPAD_WADDR_W-1:0] waddr;
      waddr = SPAD_WADDR_W'($urandom);
      if (!(waddr inside {corr, uncorr})) uncorr.push_back(waddr);
    end
    foreach (corr[i]) begin
      put_word(corr[i], random_word());
      flip_bits(corr[i], 1);
    end
    foreach (uncorr[i]) begin
      put_word(uncorr[i], random_word());
      flip_bits(uncorr[i], 2);
    end
    reports.delete();
    ce_total = 0;
    grants = scrub_grants;
    csr_if.scrub_interval = 16'd1;
    csr_if.scrub_en = 1'b1;
    while (scrub_grants - grants < WORDS + 16) @(posedge clk);
    repeat (8) @(posedge clk);
    $display("  %0d words scrubbed, %0d corrections, %0d reports", scrub_grants - grants, ce_total,
             reports.size());
    if (ce_total != corr.size()) fail($sformatf("scrub counted %0d corrections", ce_total));
    sorted = reports;
    sorted.sort();
    uncorr.sort();
    if (sorted != uncorr) fail("scrub reports differ from the words with two flipped bits");
    foreach (corr[i]) begin
      check_code(corr[i], encode(mem[corr[i]]), "scrub repair");
      state[corr[i]] = WORD_CLEAN;
    end
    foreach (uncorr[i]) begin
      bit [SPAD_CODE_W-1:0] code;
      read_code(uncorr[i], code);
      if (code !== poisoned(code[SPAD_WORD_W-1:0]))
        fail($sformatf("word %0h not poisoned", uncorr[i]));
    end

    // a second sweep is silent
    reports.delete();
    ce_total = 0;
    grants   = scrub_grants;
    while (scrub_grants - grants < WORDS + 16) @(posedge clk);
    repeat (8) @(posedge clk);
    if (reports.size() != 0 || ce_total != 0) begin
      fail($sformatf("second sweep: %0d reports, %0d corrections", reports.size(), ce_total));
    end

    // clients still see the poison, and a full write clears it
    $display("poisoned words");
    csr_if.scrub_en = 1'b0;
    strict = 1'b1;
    foreach (uncorr[i]) push(i % NUM_PORTS, 1'b0, uncorr[i], '0, '0, 0);
    wait_idle();
    push(DMA_WR0, 1'b1, uncorr[0], random_word(), 16'h0001, 0);
    push(DMA_WR1, 1'b1, uncorr[1], random_word(), '1, 0);
    wait_idle();
    push(VPU_RD, 1'b0, uncorr[0], '0, '0, 0);
    push(VPU_RD, 1'b0, uncorr[1], '0, '0, 0);
    wait_idle();
    strict = 1'b0;

    // client writes between a scrub read and its write-back
    $display("client write against scrub write-back");
    scrub_race(1'b1, 1, 1'b1);
    scrub_race(1'b1, 1, 1'b0);
    scrub_race(1'b0, 1, 1'b1);
    scrub_race(1'b1, 2, 1'b1);
    scrub_race(1'b0, 0, 1'b1);
    csr_if.scrub_en = 1'b0;
    wait_idle();
    check_all_words(0);
  endtask

  // SCRUB_INTERVAL is lowered long after the last scrub read, so the next read is due at once.
  task automatic phase_scrub_lower();
    /*verilator no_inline_task*/
    longint grants;
    longint written;

    strict = 1'b0;
    csr_if.scrub_interval = 16'd20000;
    csr_if.scrub_en = 1'b1;
    grants = scrub_grants;
    while (scrub_grants == grants) @(posedge clk);
    repeat (200) @(posedge clk);
    grants = scrub_grants;
    csr_if.scrub_interval = 16'd50;
    written = cycle;
    while (scrub_grants == grants && cycle - written < 30_000) @(posedge clk);
    $display(
        "  interval lowered from 20000 to 50 cycles after the last read: next read %0d cycles later",
        cycle - written);
    if (cycle - written > SCRUB_GAP + SCRUB_WAIT) begin
      fail($sformatf("scrub read %0d cycles after the interval fell to 50", cycle - written));
    end

    // the lower interval holds from then on
    check_interval(1'b1, 16'd50, 14);
    csr_if.scrub_en = 1'b0;
  endtask

  task automatic check_interval(input bit enable, input bit [15:0] interval, input int expected);
    /*verilator no_inline_task*/
    longint grants;
    csr_if.scrub_en = enable;
    csr_if.scrub_interval = interval;
    repeat (20) @(posedge clk);
    grants = scrub_grants;
    repeat (700) @(posedge clk);
    grants = scrub_grants - grants;
    $display("  enable %0d interval %0d: %0d scrubs in 700 cycles", enable, interval, grants);
    if (grants < expected - 1 - expected / 50 || grants > expected + 1) begin
      fail($sformatf("%0d scrubs, expected %0d", grants, expected));
    end
  endtask

  // Waits for the scrubber to read a word with flipped bits, then writes it from a client in
  // one of the next cycles. Flips of 0 bits give a clean word.
  task automatic scrub_race(input bit full, input int flips, input bit early);
    /*verilator no_inline_task*/
    bit     [   SPAD_WADDR_W-1:0] waddr;
    bit     [    SPAD_WORD_W-1:0] data;
    bit     [    SPAD_WORD_W-1:0] wdata;
    bit     [SPAD_WORD_BYTES-1:0] wmask;
    longint                       scrub_cycle;

    csr_if.scrub_en = 1'b1;
    csr_if.scrub_interval = 16'd1;
    @(posedge clk);
    waddr = u_spad.scrub_addr + SPAD_WADDR_W'(40);
    data  = random_word();
    put_word(waddr, data);
    if (flips != 0) flip_bits(waddr, flips);
    reports.delete();
    wdata = random_word();
    wmask = full ? '1 : 16'h0ff0;

    do @(posedge clk); while (!(u_spad.scrub_grant && u_spad.scrub_addr == waddr));
    scrub_cycle = cycle;
    if (!early) @(posedge clk);
    push(VPU_WR, 1'b1, waddr, wdata, wmask, 0);
    wait_idle();

    scrub_cycle = last_accept[VPU_WR] - scrub_cycle;
    if (scrub_cycle < 1 || scrub_cycle > 3) begin
      fail($sformatf("client write taken %0d cycles after the scrub read", scrub_cycle));
    end
    if (flips == 2 && full) begin
      if (reports.size() != 1 || reports[0] != waddr) fail("double-bit error not reported once");
    end else if (flips < 2 && reports.size() != 0) begin
      fail("report on a correctable word");
    end
    if (flips < 2 || full) begin
      check_code(waddr, encode(mem[waddr]), "race with the scrubber");
    end
  endtask

  // Every port keeps the bank of the next scrub read busy, with reads and full-word writes so
  // that the bank never has an idle cycle.
  task automatic chase_scrubber(input int count);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (queue[p].size() < 2) begin
          bit [SPAD_WADDR_W-1:0] waddr;
          bit                    write;
          waddr = bank_word(int'(spad_bank(u_spad.scrub_addr)), $urandom_range(SPAD_ROWS - 1));
          write = $urandom_range(2) == 0;
          push(p, write, waddr, random_word(), '1, 0);
        end
      end
    end
  endtask

  task automatic check_scrub_gap(input bit [15:0] interval, input int cycles);
    /*verilator no_inline_task*/
    longint grants;
    longint bound;
    bound = interval > SCRUB_GAP ? interval : SCRUB_GAP;
    csr_if.scrub_interval = interval;
    csr_if.scrub_en = 1'b1;
    repeat (40) @(posedge clk);
    scrub_gap_max = 0;
    scrub_wait_max = 0;
    grants = scrub_grants;
    chase_scrubber(cycles);
    grants = scrub_grants - grants;
    $display("  interval %0d: %0d scrubs in %0d busy cycles, longest wait %0d, longest gap %0d",
             interval, grants, cycles, scrub_wait_max, scrub_gap_max);
    if (scrub_wait_max > SCRUB_WAIT)
      fail($sformatf("scrub read waited %0d cycles", scrub_wait_max));
    if (scrub_gap_max > bound + SCRUB_WAIT) fail($sformatf("scrub gap %0d", scrub_gap_max));
    if (grants < (cycles - SCRUB_WAIT) / bound) fail($sformatf("only %0d scrubs", grants));
    wait_idle();
  endtask

  task automatic phase_scrub_busy();
    /*verilator no_inline_task*/
    longint sweep_start;

    strict = 1'b0;
    $display("scrubber against clients that keep its bank busy");
    check_scrub_gap(16'd1, 20_000);
    check_scrub_gap(16'd5, 10_000);
    check_scrub_gap(16'd40, 10_000);

    // a whole sweep under the same traffic
    $display("full sweep against busy clients");
    watchdog_limit = cycle + longint'(WORDS) * SCRUB_GAP + 10_000;
    repeat (40) @(posedge clk);
    csr_if.scrub_interval = 16'd1;
    scrub_gap_max = 0;
    sweep_start = cycle;
    begin
      longint grants;
      grants = scrub_grants;
      while (scrub_grants - grants < WORDS) chase_scrubber(1);
    end
    $display("  %0d words in %0d cycles, bound %0d", WORDS, cycle - sweep_start,
             WORDS * SCRUB_GAP + SCRUB_WAIT);
    if (cycle - sweep_start > WORDS * SCRUB_GAP + SCRUB_WAIT)
      fail("sweep took longer than its bound");
    wait_idle();
    csr_if.scrub_en = 1'b0;
    check_all_words(0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("  %s longest wait %0d cycles", PORT_NAME[p], max_wait[p]);
    end
  endtask

  task automatic phase_reset();
    /*verilator no_inline_task*/
    bit [SPAD_WADDR_W-1:0] words[$];

    strict = 1'b0;
    csr_if.scrub_en = 1'b1;
    csr_if.scrub_interval = 16'd2;
    for (int i = 0; i < 24; i++) words.push_back(SPAD_WADDR_W'($urandom_range(255)));

    // reset with reads and read-modify-writes in flight
    for (int round = 0; round < 3; round++) begin
      $display("reset in traffic, round %0d", round);
      random_traffic('1, 600, words, 40, 20, 1);
      repeat ($urandom_range(100, 500)) @(posedge clk);
      reset_dut(1'b0, $urandom_range(1, 4));
      wait_idle();
      check_all_words(0);
    end

    // bits flipped while traffic and the scrubber run
    $display("flips during traffic");
    random_traffic('1, 1500, words, 40, 20, 1);
    while (busy()) begin
      bit [SPAD_WADDR_W-1:0] waddr;
      bit [ SPAD_CODE_W-1:0] code;
      repeat ($urandom_range(5, 30)) @(posedge clk);
      waddr = words[$urandom_range(words.size()-1)];
      read_code(waddr, code);
      if (distance(code, code[SPAD_WORD_W-1:0]) == 0) begin
        u_spad.backdoor_flip(waddr, $urandom_range(SPAD_CODE_W - 1));
      end
    end
    wait_idle();
    $display("  %0d corrections counted", ce_total);
    if (reports.size() != 0)
      fail($sformatf("%0d reports without double-bit errors", reports.size()));
    check_all_words(1);
  endtask

  // MAIN
  initial begin
    string phase;
    if (!$value$plusargs("phase=%s", phase)) phase = "init";
    reset_dut(1'b1, 4);

    case (phase)
      "init":        phase_init();
      "traffic":     phase_traffic();
      "ecc":         phase_ecc();
      "scrub":       phase_scrub();
      "scrub_busy":  phase_scrub_busy();
      "scrub_lower": phase_scrub_lower();
      "reset":       phase_reset();
      default:       fail($sformatf("unknown phase %s", phase));
    endcase

    wait_idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("%s %0d requests", PORT_NAME[p], accepted[p]);
    end
    if (errors == 0 && jnp_sva_pkg::failures == 0) $display("TEST PASSED spad_%s", phase);
    else $display("TEST FAILED spad_%s: %0d errors", phase, errors + jnp_sva_pkg::failures);
    $finish;
  end

endmodule
