// Feed testbench: sequencer, recoders, monitor and distribution network against direct convolution.
module tb_feed;
  import jnp_pkg::*;

  localparam int SPAD_DEPTH = 1 << SPAD_WADDR_W;
  localparam int LAYER_WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // TEST MODE
  // +perf runs the throughput layer with PEs timed as the protocol allows, otherwise the
  // PEs take random times and the layers cover shapes, strides and precisions.
  // +mode_w runs the layers in mode W and then with the mode drawn per super-tile, and
  // +high_first does the same in high-first order. +mode_w_perf times mode W against mode A,
  // and +high_first_perf high-first order against merged order. +drop decides high-first
  // tiles as dropped at random, so the sequencer ends them early. +drop_wait sends every
  // decision late in layers that allow speculation, so tiles predicted to drop hold their
  // lower passes until it arrives. +grant_stall holds back the grants of both fetch ports in
  // long runs, and flushes while a read waits for its grant.
  bit perf_mode;
  bit sparse_mode;
  bit mode_w_run;
  bit mode_w_perf;
  bit high_first_perf;
  bit high_first_run;
  bit drop_run;
  bit drop_wait_run;
  bit grant_stall_run;
  int errors = 0;

  initial begin
    sparse_mode = $test$plusargs("sparse");
    mode_w_perf = $test$plusargs("mode_w_perf");
    high_first_perf = $test$plusargs("high_first_perf");
    perf_mode   = $test$plusargs("perf") || sparse_mode || mode_w_perf || high_first_perf;
    mode_w_run  = $test$plusargs("mode_w");
    high_first_run = $test$plusargs("high_first");
    drop_run    = $test$plusargs("drop");
    drop_wait_run = $test$plusargs("drop_wait");
    grant_stall_run = $test$plusargs("grant_stall");
  end

  // UNITS
  jnp_ctl_if ctl_if ();
  jnp_csr_if csr_if ();
  jnp_stats_if stats_if ();
  jnp_choice_if choice_if ();
  jnp_choice_if monitor_choice_if ();
  jnp_slice_if row_mon_if ();
  jnp_slice_if word_mon_if ();

  assign row_mon_if.valid  = row_slice_if.valid;
  assign row_mon_if.ready  = row_slice_if.ready;
  assign row_mon_if.word   = row_slice_if.word;
  assign row_mon_if.meta   = row_slice_if.meta;
  assign word_mon_if.valid = stream_slice_if.valid;
  assign word_mon_if.ready = stream_slice_if.ready;
  assign word_mon_if.word  = stream_slice_if.word;
  assign word_mon_if.meta  = stream_slice_if.meta;
  jnp_spad_if spad_row_if ();
  jnp_spad_if spad_word_if ();
  jnp_word_if row_word_if ();
  jnp_word_if stream_word_if ();
  jnp_slice_if row_slice_if ();
  jnp_slice_if stream_slice_if ();
  jnp_tile_if tile_if ();
  jnp_ring_if ring_if ();
  jnp_mag_if mag_if ();
  jnp_spec_if spec_if ();

  jnp_seq u_seq (
      .clk      (clk),
      .rst_n    (rst_n),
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

  jnp_recoder u_recoder_row (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (row_word_if.dst),
      .out  (row_slice_if.src)
  );

  jnp_recoder u_recoder_word (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (stream_word_if.dst),
      .out  (stream_slice_if.src)
  );

  jnp_monitor u_monitor (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl_if.monitor),
      .csr     (csr_if.monitor),
      .row_mon (row_mon_if.mon),
      .word_mon(word_mon_if.mon),
      .choice  (monitor_choice_if.monitor),
      .stats   (stats_if.monitor)
  );

  jnp_dist u_dist (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctl    (ctl_if.net),
      .stats  (stats_if.net),
      .row_in (row_slice_if.dst),
      .word_in(stream_slice_if.dst),
      .ring   (ring_if.net),
      .mag    (mag_if.net)
  );

  // MODE CHOICE
  // The monitor paces the choices, and the testbench picks the mode of each super-tile.
  typedef enum int {
    POLICY_MONITOR,
    POLICY_MODE_A,
    POLICY_MODE_W,
    POLICY_ALTERNATE,
    POLICY_RANDOM
  } policy_e;

  typedef enum int {
    ORDER_POLICY_MERGED,
    ORDER_POLICY_HIGH_FIRST,
    ORDER_POLICY_RANDOM
  } order_policy_e;

  policy_e       policy = POLICY_MONITOR;
  order_policy_e order_policy = ORDER_POLICY_MERGED;
  logic          offered_mode_w;
  logic          offered_high_first;

  // With gate_on_report the choice for super-tile t+1 waits until the monitor has reported
  // super-tile t, which is when an automatic choice can be made.
  bit            gate_on_report = 0;
  int            choices_taken;
  int            reports_seen;

  assign choice_if.valid = monitor_choice_if.valid
      && (!gate_on_report || choices_taken == 0 || reports_seen >= choices_taken);
  assign choice_if.mode_w = policy == POLICY_MONITOR ? monitor_choice_if.mode_w : offered_mode_w;
  assign choice_if.high_first = offered_high_first;
  assign monitor_choice_if.ready = choice_if.ready;
  assign monitor_choice_if.super_tile_end = choice_if.super_tile_end;

  always @(posedge clk) begin
    if (ctl_if.start) begin
      choices_taken <= 0;
      reports_seen  <= 0;
    end else begin
      choices_taken <= choices_taken + int'(choice_if.valid && choice_if.ready);
      reports_seen  <= reports_seen + int'(stats_if.monitor_report);
    end
  end

  always @(posedge clk) begin
    if (ctl_if.start) offered_high_first <= order_policy == ORDER_POLICY_HIGH_FIRST;
    else if (choice_if.valid && choice_if.ready && order_policy == ORDER_POLICY_RANDOM) begin
      offered_high_first <= $urandom_range(0, 1);
    end
  end

  always @(posedge clk) begin
    if (ctl_if.start) offered_mode_w <= policy != POLICY_MONITOR && policy != POLICY_MODE_A;
    else if (choice_if.valid && choice_if.ready) begin
      case (policy)
        POLICY_ALTERNATE: offered_mode_w <= !offered_mode_w;
        POLICY_RANDOM:    offered_mode_w <= $urandom_range(0, 1);
        default:          ;
      endcase
    end
  end

  assign csr_if.monitor_margin = 8'd8;
  assign csr_if.monitor_threshold = 16'd64;

  // SCRATCHPAD MODEL
  // Fixed read latency, random ready drops, and a bank conflict between the two fetch
  // ports costs the loser its cycle. With +grant_stall a port's grant stops for runs of up to
  // 40 requested cycles, between bursts of a grant in every cycle, and the test may hold a
  // port's grant back for a number of cycles of its own.
  logic [SPAD_WORD_W-1:0] spad_mem[SPAD_DEPTH];
  logic [SPAD_RD_LATENCY-1:0] row_pipe_valid;
  logic [SPAD_RD_LATENCY-1:0] word_pipe_valid;
  logic [SPAD_WORD_W-1:0] row_pipe_data[SPAD_RD_LATENCY];
  logic [SPAD_WORD_W-1:0] word_pipe_data[SPAD_RD_LATENCY];
  logic row_lucky;
  logic word_lucky;
  logic word_wins;
  logic conflict;
  logic row_loses;  // to the other port in a bank conflict
  logic word_loses;
  int drop_chance = 8;
  int stall[2] = '{0, 0};  // row and word port
  int burst[2] = '{0, 0};
  int row_hold = 0;
  int word_hold = 0;

  assign conflict = spad_row_if.req_valid && spad_word_if.req_valid && spad_bank(
      spad_row_if.req_addr
  ) == spad_bank(
      spad_word_if.req_addr
  );
  assign row_loses = conflict && word_wins;
  assign word_loses = conflict && !word_wins;

  // A port is ready only while it requests, as a bank grant is, so no handshake of the
  // sequencer may wait for a ready without a request.
  assign spad_row_if.req_ready = rst_n && spad_row_if.req_valid && row_lucky && row_hold == 0
      && !row_loses;
  assign spad_word_if.req_ready = rst_n && spad_word_if.req_valid && word_lucky && word_hold == 0
      && !word_loses;

  // A read offered and not granted must be offered again in the next cycle with the same
  // address, in a flush as well.
  logic                    row_waiting;
  logic                    word_waiting;
  logic [SPAD_WADDR_W-1:0] row_wait_addr;
  logic [SPAD_WADDR_W-1:0] word_wait_addr;
  int                      row_wait_cycles = 0;
  int                      word_wait_cycles = 0;
  int                      row_longest_wait = 0;
  int                      word_longest_wait = 0;
  int                      row_long_waits = 0;  // of 20 cycles or more
  int                      word_long_waits = 0;
  int                      row_zero_words = 0;
  int                      word_zero_words = 0;
  // Broadcast words read, and reads held back for another reason than the other port's
  // conflict, which stand for the accesses of other clients.
  int                      row_grants = 0;
  int                      other_denials = 0;

  function automatic void check_waiting_read(
      input string port, input logic waiting, input logic [SPAD_WADDR_W-1:0] wait_addr,
      input logic valid, input logic [SPAD_WADDR_W-1:0] addr);
    if (waiting && !(valid && addr == wait_addr)) begin
      errors++;
      if (valid) begin
        $error("%s fetch port: read of word %0d not granted, then word %0d offered (flush %b)",
               port, wait_addr, addr, ctl_if.flush);
      end else begin
        $error("%s fetch port: read of word %0d not granted, then withdrawn (flush %b)", port,
               wait_addr, ctl_if.flush);
      end
    end
  endfunction

  always @(posedge clk) begin
    // A stall counts only the cycles in which its port requests, so it always holds back reads.
    // The counters are kept in this block and not in a function with inout arguments called on
    // the right of the nonblocking assignments. Verilator 5.052 ran the first layer of
    // +grant_stall in 37,540 cycles with that function, against 5,107 in the simulator.
    if (grant_stall_run) begin
      bit requested[2];
      bit lucky[2];
      requested = '{rst_n && spad_row_if.req_valid, rst_n && spad_word_if.req_valid};
      for (int port = 0; port < 2; port++) begin
        if (stall[port] == 0 && burst[port] == 0) begin
          stall[port] = $urandom_range(0, 40);
          burst[port] = $urandom_range(0, 3) == 0 ? $urandom_range(16, 64) : $urandom_range(1, 4);
        end
        lucky[port] = stall[port] == 0;
        if (stall[port] > 0) stall[port] -= int'(requested[port]);
        else burst[port] -= int'(requested[port]);
      end
      row_lucky  <= lucky[0];
      word_lucky <= lucky[1];
    end else begin
      row_lucky  <= $urandom_range(0, 99) >= drop_chance;
      word_lucky <= $urandom_range(0, 99) >= drop_chance;
    end
    if (row_hold > 0) row_hold--;
    if (word_hold > 0) word_hold--;
    word_wins <= $urandom_range(0, 1);
    row_pipe_valid <= {
      row_pipe_valid[SPAD_RD_LATENCY-2:0], rst_n && spad_row_if.req_valid && spad_row_if.req_ready
    };
    word_pipe_valid <= {
      word_pipe_valid[SPAD_RD_LATENCY-2:0],
      rst_n && spad_word_if.req_valid && spad_word_if.req_ready
    };
    for (int i = SPAD_RD_LATENCY - 1; i > 0; i--) begin
      row_pipe_data[i]  <= row_pipe_data[i-1];
      word_pipe_data[i] <= word_pipe_data[i-1];
    end
    row_pipe_data[0]  <= spad_mem[spad_row_if.req_addr];
    word_pipe_data[0] <= spad_mem[spad_word_if.req_addr];
    if (rst_n && spad_row_if.req_valid && spad_row_if.req_write) begin
      errors++;
      $error("write on the row fetch port");
    end
    if (rst_n && spad_word_if.req_valid && spad_word_if.req_write) begin
      errors++;
      $error("write on the word fetch port");
    end

    // port rule
    if (rst_n) begin
      check_waiting_read("row", row_waiting, row_wait_addr, spad_row_if.req_valid,
                         spad_row_if.req_addr);
      check_waiting_read("word", word_waiting, word_wait_addr, spad_word_if.req_valid,
                         spad_word_if.req_addr);
    end
    row_waiting <= rst_n && spad_row_if.req_valid && !spad_row_if.req_ready;
    word_waiting <= rst_n && spad_word_if.req_valid && !spad_word_if.req_ready;
    row_wait_addr <= spad_row_if.req_addr;
    word_wait_addr <= spad_word_if.req_addr;

    // wait lengths and zero words
    if (rst_n && spad_row_if.req_valid && !spad_row_if.req_ready) row_wait_cycles++;
    else begin
      if (row_wait_cycles > row_longest_wait) row_longest_wait = row_wait_cycles;
      row_long_waits += int'(row_wait_cycles >= 20);
      row_wait_cycles = 0;
    end
    if (rst_n && spad_word_if.req_valid && !spad_word_if.req_ready) word_wait_cycles++;
    else begin
      if (word_wait_cycles > word_longest_wait) word_longest_wait = word_wait_cycles;
      word_long_waits += int'(word_wait_cycles >= 20);
      word_wait_cycles = 0;
    end
    row_zero_words += int'(rst_n && row_word_if.valid && row_word_if.ready && row_word_if.data == '0);
    row_grants += int'(rst_n && spad_row_if.req_valid && spad_row_if.req_ready);
    other_denials += int'(rst_n && spad_row_if.req_valid && !spad_row_if.req_ready && !row_loses);
    other_denials += int'(rst_n && spad_word_if.req_valid && !spad_word_if.req_ready
        && !word_loses);
    word_zero_words += int'(rst_n && stream_word_if.valid && stream_word_if.ready
        && stream_word_if.data == '0);
  end

  assign spad_row_if.rsp_valid  = row_pipe_valid[SPAD_RD_LATENCY-1];
  assign spad_row_if.rsp_rdata  = row_pipe_data[SPAD_RD_LATENCY-1];
  assign spad_row_if.rsp_error  = 1'b0;
  assign spad_word_if.rsp_valid = word_pipe_valid[SPAD_RD_LATENCY-1];
  assign spad_word_if.rsp_rdata = word_pipe_data[SPAD_RD_LATENCY-1];
  assign spad_word_if.rsp_error = 1'b0;

  // LAYER UNDER TEST
  layer_t cfg;
  int act[];  // A[y][x][c]
  int wgt[];  // W[o][ky][kx][c], or W[ky][kx][c] for depthwise
  int act_words;
  int wgt_words;
  bit weights_dense = 0;  // weights without a zero digit
  bit weights_half_zero = 0;  // exactly half the digits of every weight zero

  function automatic int bits_of(input prec_e prec);
    return prec == PREC_INT4 ? 4 : prec == PREC_INT8 ? 8 : 16;
  endfunction

  function automatic int elems_of(input prec_e prec);
    return 128 / bits_of(prec);
  endfunction

  // A dense value has no zero digit, so every slice costs a PE cycle. A value of the
  // sparse throughput run has exactly half of its digits zero.
  function automatic int random_value(input prec_e prec, input int zero_percent, input bit dense,
                                      input bit half_zero);
    int b;
    int v;
    b = bits_of(prec);
    if ($urandom_range(0, 99) < zero_percent) return 0;
    do begin
      v = $urandom_range(0, (1 << b) - 1) - (1 << (b - 1));
    end while (dense && zero_digits(
        v, prec
    ) != (half_zero ? b / 8 : 0));
    return v;
  endfunction

  // recoding rule: digit i is nibble i read signed plus the top bit of nibble i-1
  function automatic int zero_digits(input int value, input prec_e prec);
    int k;
    int carry;
    int count;
    k = bits_of(prec) / 4;
    carry = 0;
    count = 0;
    for (int i = 0; i < k; i++) begin
      int nibble;
      nibble = (value >> (4 * i)) & 15;
      if (nibble >= 8) nibble -= 16;
      if (nibble + carry == 0) count++;
      carry = (value >> (4 * i + 3)) & 1;
    end
    return count;
  endfunction

  function automatic int act_index(input int y, input int x, input int c);
    return (y * int'(cfg.in_w) + x) * int'(cfg.in_c) + c;
  endfunction

  function automatic int wgt_index(input int o, input int ky, input int kx, input int c);
    if (cfg.layer_type == LAYER_DWCONV) return (ky * int'(cfg.kernel_w) + kx) * int'(cfg.in_c) + c;
    return ((o * int'(cfg.kernel_h) + ky) * int'(cfg.kernel_w) + kx) * int'(cfg.in_c) + c;
  endfunction

  function automatic void put_element(input int word, input int e, input prec_e prec,
                                      input int value);
    int b;
    b = bits_of(prec);
    for (int i = 0; i < b; i++) spad_mem[word][e*b+i] = value[i];
  endfunction

  function automatic int stored_element(input int word, input int e, input prec_e prec);
    int b;
    int v;
    b = bits_of(prec);
    v = 0;
    for (int i = 0; i < b; i++) v[i] = spad_mem[word][e*b+i];
    if (v >= (1 << (b - 1))) v -= 1 << b;
    return v;
  endfunction

  // Builds the tensors and writes them in the scratchpad layouts, with random values in
  // the padding elements of activation words.
  task automatic load_layer(input int zero_percent, input bit dense);
    /*verilator no_inline_task*/
    int ea;
    int ew;
    int act_base;
    int wgt_base;
    int kernel_taps;
    int outputs;
    ea = elems_of(cfg.act_prec);
    ew = elems_of(cfg.wgt_prec);
    act_words = (int'(cfg.in_c) + ea - 1) / ea;
    wgt_words = (int'(cfg.in_c) + ew - 1) / ew;
    kernel_taps = int'(cfg.kernel_h) * int'(cfg.kernel_w);
    outputs = cfg.layer_type == LAYER_DWCONV ? 1 : int'(cfg.out_c);
    act = new[int'(cfg.in_h) * int'(cfg.in_w) * int'(cfg.in_c)];
    wgt = new[outputs * kernel_taps * int'(cfg.in_c)];
    act_base = 0;
    wgt_base = int'(cfg.in_h) * int'(cfg.in_w) * act_words;
    cfg.act_base = SPAD_ADDR_W'(act_base * 16);
    cfg.wgt_base = SPAD_ADDR_W'(wgt_base * 16);
    for (int w = 0; w < int'(cfg.in_h) * int'(cfg.in_w) * act_words; w++) begin
      for (int i = 0; i < 4; i++) spad_mem[act_base+w][i*32+:32] = $urandom;
    end
    for (int w = 0; w < outputs * kernel_taps * wgt_words; w++) spad_mem[wgt_base+w] = '0;
    foreach (act[i]) act[i] = random_value(cfg.act_prec, zero_percent, dense, sparse_mode);
    foreach (wgt[i]) begin
      wgt[i] = random_value(
          cfg.wgt_prec,
          weights_dense || weights_half_zero ? 0 : zero_percent / 2,
          weights_dense || weights_half_zero,
          sparse_mode || weights_half_zero
      );
    end
    for (int y = 0; y < int'(cfg.in_h); y++) begin
      for (int x = 0; x < int'(cfg.in_w); x++) begin
        for (int c = 0; c < int'(cfg.in_c); c++) begin
          put_element(act_base + (y * int'(cfg.in_w) + x) * act_words + c / ea, c % ea,
                      cfg.act_prec, act[act_index(y, x, c)]);
        end
      end
    end
    for (int o = 0; o < outputs; o++) begin
      for (int t = 0; t < kernel_taps; t++) begin
        for (int c = 0; c < int'(cfg.in_c); c++) begin
          // Compute the index first. Verilator 5.052 crashes on it inside the call.
          int index = (o * kernel_taps + t) * int'(cfg.in_c) + c;
          put_element(wgt_base + (o * kernel_taps + t) * wgt_words + c / ew, c % ew, cfg.wgt_prec,
                      wgt[index]);
        end
      end
    end
  endtask

  // DIRECT CONVOLUTION
  function automatic int expected_acc(input int y, input int x, input int o);
    int sum;
    sum = 0;
    for (int ky = 0; ky < int'(cfg.kernel_h); ky++) begin
      for (int kx = 0; kx < int'(cfg.kernel_w); kx++) begin
        int iy;
        int ix;
        iy = y * int'(cfg.stride) + ky - int'(cfg.pad_top);
        ix = x * int'(cfg.stride) + kx - int'(cfg.pad_left);
        if (iy >= 0 && iy < int'(cfg.in_h) && ix >= 0 && ix < int'(cfg.in_w)) begin
          if (cfg.layer_type == LAYER_DWCONV) begin
            sum += act[act_index(iy, ix, o)] * wgt[wgt_index(0, ky, kx, o)];
          end else begin
            for (int c = 0; c < int'(cfg.in_c); c++) begin
              sum += act[act_index(iy, ix, c)] * wgt[wgt_index(o, ky, kx, c)];
            end
          end
        end
      end
    end
    return sum;
  endfunction

  // PE ARRAY MODEL
  // Written from the compute protocol: rows go to every ring, a queue word is multiplied
  // slice by slice against its rows, and a word with group_last closes the tile.
  typedef int acc_t[LANES];

  ring_row_t                rings     [NUM_PE] [    $];
  queue_word_t              queues    [NUM_PE] [    $];
  acc_t                     results   [NUM_PE] [    $];
  int                       acc       [NUM_PE] [LANES];
  int                       busy      [NUM_PE];
  bit                       working   [NUM_PE];
  int                       words_seen[NUM_PE];
  logic                     ring_ok_q;
  logic        [NUM_PE-1:0] pop_q;
  longint                   macs_done;

  assign ring_if.ring_ok = ring_ok_q;
  assign ring_if.q_pop   = pop_q;

  function automatic int slice_value(input slice_t s);
    return int'($signed(s));
  endfunction

  function automatic int k_of(input prec_e prec);
    return bits_of(prec) / 4;
  endfunction

  // cycles a PE spends on a word: one per nonzero slice, at most two rows a cycle
  function automatic int word_cycles(input queue_word_t word);
    int k;
    int steps;
    k = k_of(word.mode.queue_prec);
    steps = 0;
    if (word.mode.diagonal) begin
      for (int i = 0; i < k; i++) begin
        bit any;
        any = 0;
        for (int c = 0; c < 32 / k; c++) any |= !word.zero_map[c*k+i];
        steps += int'(any);
      end
    end else begin
      for (int s = 0; s < LANES; s++) steps += int'(!word.zero_map[s]);
      if (steps < (int'(word.rows) + 1) / 2) steps = (int'(word.rows) + 1) / 2;
    end
    return steps < 1 ? 1 : steps;
  endfunction

  // A group passes its reduction once per slice position, highest first, in high-first
  // order, and once at position 0 in merged order. A pass ends with the row that carries
  // pass_last, and every pass spans the same rows.
  int next_position[NUM_PE];  // -1 at the start of a group
  int pass_rows[NUM_PE];
  int first_rows[NUM_PE];

  // DROPPED TILES
  // A PE counts the high-first groups it has started and whose top pass it has finished. The
  // decision on a tile may come once every PE is past its top pass, and a tile decided as
  // dropped may then skip to the last block of its final pass.
  int groups_started[NUM_PE];
  int top_passes_done[NUM_PE];
  int group_rows[NUM_PE];
  bit dropped_decisions[$];  // decision of every high-first tile of the layer
  int decisions;
  int decision_wait;
  int cuts_seen;
  int cuts_before;  // at the start of the layer
  int sets_offered;  // sets of magnitude sums that have started to leave
  bit set_open;
  int drop_percent = 60;
  int middle_rows[NUM_PE];  // rows of a group between its top pass and position 0
  bit cut_at_top;  // every dropped group must skip its middle passes
  int top_cuts;  // dropped groups of PE 0 with no middle pass

  function automatic bit group_dropped(input int p);
    int index;
    index = groups_started[p] - 1;
    return index >= 0 && index < dropped_decisions.size() && dropped_decisions[index];
  endfunction

  task automatic check_passes(input int p, input queue_word_t word);
    /*verilator no_inline_task*/
    int top;
    int rows;
    top  = word.mode.high_first ? k_of(word.mode.queue_prec) - 1 : 0;
    rows = int'(word.rows);
    if (word.mode.high_first) begin
      for (int s = rows; s < LANES; s++) begin
        if (!word.zero_map[s]) begin
          errors++;
          $error("PE %0d: high-first word of %0d rows has slice %0d", p, rows, s);
        end
      end
    end else if (word.position != '0) begin
      errors++;
      $error("PE %0d: merged word at position %0d", p, word.position);
    end
    if (next_position[p] < 0) begin
      next_position[p] = top;
      pass_rows[p] = 0;
      first_rows[p] = -1;
      group_rows[p] = 0;
      middle_rows[p] = 0;
      if (word.mode.high_first) groups_started[p]++;
    end
    if (word.mode.high_first && int'(word.position) < top && sets_offered <= results[p].size()) begin
      errors++;
      $error("PE %0d: lower pass of tile %0d before its magnitude sums", p, results[p].size());
    end
    if (int'(word.position) < next_position[p] && word.position == '0 && group_dropped(p)) begin
      next_position[p] = 0;
    end
    if (int'(word.position) != next_position[p]) begin
      errors++;
      $error("PE %0d: word at position %0d, expected %0d", p, word.position, next_position[p]);
    end
    pass_rows[p] += rows;
    group_rows[p] += rows;
    if (int'(word.position) < top && word.position != '0) middle_rows[p] += rows;
    if (rings[p][rows-1].pass_last) begin
      if (word.mode.high_first && int'(word.position) == top) top_passes_done[p]++;
      if (first_rows[p] >= 0 && pass_rows[p] != first_rows[p] && !group_dropped(p)) begin
        errors++;
        $error("PE %0d: pass of %0d rows after one of %0d", p, pass_rows[p], first_rows[p]);
      end
      if (first_rows[p] < 0) first_rows[p] = pass_rows[p];
      pass_rows[p] = 0;
      next_position[p]--;
      if (word.group_last != (next_position[p] < 0)) begin
        errors++;
        $error("PE %0d: group_last %b after the pass at position %0d", p, word.group_last,
               word.position);
      end
      if (word.group_last && group_rows[p] < (top + 1) * first_rows[p]) begin
        if (!group_dropped(p)) begin
          errors++;
          $error("PE %0d: group of %0d rows cut short without a drop", p, group_rows[p]);
        end
        cuts_seen += int'(p == 0);
      end
      if (word.group_last && top > 1 && group_dropped(p)) begin
        if (middle_rows[p] == 0) top_cuts += int'(p == 0);
        else if (cut_at_top) begin
          errors++;
          $error("PE %0d: dropped group walked %0d rows of its middle passes", p, middle_rows[p]);
        end
      end
      if (word.group_last) next_position[p] = -1;
    end else if (word.group_last) begin
      errors++;
      $error("PE %0d: group_last without pass_last", p);
      next_position[p] = -1;
    end
  endtask

  task automatic apply_word(input int p, input queue_word_t word);
    /*verilator no_inline_task*/
    int ka;
    int kw;
    int groups;
    ka = k_of(word.mode.queue_prec);
    kw = k_of(word.mode.row_prec);
    groups = 32 / kw;
    for (int s = 0; s < LANES; s++) begin
      if (word.zero_map[s] !== (word.slices[s] == '0)) begin
        errors++;
        $error("PE %0d: zero map bit %0d disagrees with slice %0d", p, s, slice_value(
               word.slices[s]));
      end
    end
    if (word.mode.diagonal) begin
      ring_row_t r;
      r = rings[p][0];
      for (int c = 0; c < 32 / ka; c++) begin
        for (int i = 0; i < ka; i++) begin
          int q;
          q = slice_value(word.slices[c*ka+i]);
          if (!word.zero_map[c*ka+i]) begin
            int sum;
            sum = 0;
            for (int j = 0; j < kw; j++) sum += q * slice_value(r.slices[c*kw+j]) <<< (4 * j);
            acc[p][c] += sum <<< (4 * i);
          end
        end
      end
    end else begin
      check_passes(p, word);
      for (int e = 0; e < int'(word.rows); e++) begin
        ring_row_t r;
        r = rings[p][e];
        if (r.group_last && !(word.group_last && e == int'(word.rows) - 1)) begin
          errors++;
          $error("PE %0d: row %0d of a word carries group_last", p, e);
        end
        if (r.pass_last && e != int'(word.rows) - 1 || r.group_last && !r.pass_last) begin
          errors++;
          $error("PE %0d: row %0d of a word carries pass_last %b", p, e, r.pass_last);
        end
        if (word.mode.high_first && !word.zero_map[e]) begin
          for (int g = 0; g < groups; g++) begin
            int sum;
            sum = 0;
            for (int j = 0; j < kw; j++) begin
              sum += slice_value(word.slices[e]) * slice_value(r.slices[g*kw+j]) <<< (4 * j);
            end
            acc[p][g] += sum <<< (4 * int'(word.position));
          end
        end
        for (int i = 0; i < ka && !word.mode.high_first; i++) begin
          int q;
          q = slice_value(word.slices[e*ka+i]);
          if (!word.zero_map[e*ka+i]) begin
            for (int g = 0; g < groups; g++) begin
              int sum;
              sum = 0;
              for (int j = 0; j < kw; j++) sum += q * slice_value(r.slices[g*kw+j]) <<< (4 * j);
              acc[p][g] += sum <<< (4 * i);
            end
          end
        end
      end
    end
    if (word.group_last) begin
      acc_t done;
      int   last_row = int'(word.rows) - 1;
      if (!rings[p][last_row].group_last) begin
        errors++;
        $error("PE %0d: last word of a group without the group's last row", p);
      end
      foreach (done[g]) done[g] = acc[p][g];
      results[p].push_back(done);
      for (int g = 0; g < LANES; g++) acc[p][g] = 0;
    end
  endtask

  task automatic clear_array();
    /*verilator no_inline_task*/
    for (int p = 0; p < NUM_PE; p++) begin
      rings[p].delete();
      queues[p].delete();
      results[p].delete();
      for (int g = 0; g < LANES; g++) acc[p][g] = 0;
      busy[p] = 0;
      working[p] = 0;
      words_seen[p] = 0;
      next_position[p] = -1;
      groups_started[p] = 0;
      top_passes_done[p] = 0;
      group_rows[p] = 0;
      middle_rows[p] = 0;
    end
    dropped_decisions.delete();
    decisions = 0;
    decision_wait = -1;
    sets_offered = 0;
    set_open = 0;
  endtask

  always @(posedge clk) begin
    logic [NUM_PE-1:0] pops;
    int                least_free;
    pops = '0;
    if (!rst_n || ctl_if.flush) begin
      clear_array();
      ring_ok_q <= 1'b0;
    end else begin
      // row broadcast
      for (int r = 0; r < 2; r++) begin
        if (ring_if.row_valid[r]) begin
          if (!ring_ok_q) begin
            errors++;
            $error("row sent while ring_ok is low");
          end
          if (r == 1 && !ring_if.row_valid[0]) begin
            errors++;
            $error("row 1 sent without row 0");
          end
          for (int p = 0; p < NUM_PE; p++) rings[p].push_back(ring_if.row[r]);
        end
      end

      // queue fill
      for (int l = 0; l < QUEUE_LANES; l++) begin
        if (ring_if.q_valid[l]) begin
          int p;
          p = int'(ring_if.q_pe[l]);
          for (int m = 0; m < l; m++) begin
            if (ring_if.q_valid[m] && ring_if.q_pe[m] == ring_if.q_pe[l]) begin
              errors++;
              $error("lanes %0d and %0d both fill PE %0d", m, l, p);
            end
          end
          queues[p].push_back(ring_if.q_word[l]);
          if (queues[p].size() > QUEUE_DEPTH) begin
            errors++;
            $error("queue of PE %0d overflows", p);
          end
        end
      end

      // PE steps
      for (int p = 0; p < NUM_PE; p++) begin
        if (working[p]) begin
          busy[p]--;
          if (busy[p] <= 0) begin
            queue_word_t word;
            word = queues[p].pop_front();
            for (int e = 0; e < (word.mode.diagonal ? 1 : int'(word.rows)); e++) begin
              void'(rings[p].pop_front());
            end
            pops[p] = 1'b1;
            working[p] = 0;
          end
        end
        if (!working[p] && queues[p].size() > 0) begin
          queue_word_t word;
          int need;
          word = queues[p][0];
          need = word.mode.diagonal ? 1 : int'(word.rows);
          if (rings[p].size() >= need) begin
            apply_word(p, word);
            words_seen[p]++;
            working[p] = 1;
            if (perf_mode) busy[p] = word_cycles(word);
            else
              busy[p] = $urandom_range(0, 19) == 0 ? $urandom_range(5, 40) : $urandom_range(1, 3);
          end
        end
      end

      least_free = RING_DEPTH;
      for (int p = 0; p < NUM_PE; p++) begin
        if (RING_DEPTH - rings[p].size() < least_free) least_free = RING_DEPTH - rings[p].size();
        if (rings[p].size() > RING_DEPTH) begin
          errors++;
          $error("ring of PE %0d overflows", p);
        end
      end
      ring_ok_q <= least_free >= 4;
    end
    pop_q <= pops;
  end

  // TILE DESCRIPTORS AND SIDE OUTPUTS
  typedef struct {
    int     index;
    longint zeros_act;
    longint zeros_wgt;
    longint estimate_a;
    longint estimate_w;
  } report_t;

  tile_t   tiles            [$];
  int      mag_index        [$];
  int      mag_value        [$];
  bit      mag_last         [$];
  longint  skip_total;
  longint  skip_wgt_total;
  int      tiles_counted;
  int      tiles_high_first;
  int      super_ends       [2];  // broadcast and streamed paths
  report_t reports          [$];  // one per super-tile the monitor finished

  // MAGNITUDE SUM READY
  // Low at random, with an occasional long stall, except in the timed runs.
  int      mag_stall = 0;

  always @(posedge clk) begin
    if (perf_mode) begin
      mag_if.ready <= 1'b1;
    end else if (mag_stall > 0) begin
      mag_stall--;
      mag_if.ready <= 1'b0;
    end else begin
      if ($urandom_range(0, 299) == 0) mag_stall = $urandom_range(20, 400);
      mag_if.ready <= $urandom_range(0, 3) != 0;
    end
  end

  // DECISIONS
  // Every high-first tile gets one decision, at a random time after every PE has finished
  // its top pass. Without +drop no tile is dropped.
  always @(posedge clk) begin
    spec_if.drop_valid   <= 1'b0;
    spec_if.tile_dropped <= 1'b0;
    if (rst_n && !ctl_if.flush) begin
      int least;
      least = top_passes_done[0];
      for (int p = 1; p < NUM_PE; p++) if (top_passes_done[p] < least) least = top_passes_done[p];
      if (decision_wait < 0 && least > decisions) begin
        if (drop_wait_run) decision_wait = $urandom_range(100, 300);
        else
          decision_wait = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : $urandom_range(3, 250);
      end
      if (decision_wait == 0) begin
        bit dropped;
        dropped = drop_run && $urandom_range(0, 99) < drop_percent;
        spec_if.drop_valid   <= 1'b1;
        spec_if.tile_dropped <= dropped;
        dropped_decisions.push_back(dropped);
        decisions++;
        decision_wait = -1;
      end else if (decision_wait > 0) begin
        decision_wait--;
      end
    end
  end

  always @(posedge clk) begin
    tile_if.ready <= $urandom_range(0, 3) != 0;
    if (rst_n && tile_if.valid && tile_if.ready) tiles.push_back(tile_if.tile);
    if (rst_n && mag_if.valid && !set_open) begin
      sets_offered++;
      set_open = 1;
    end
    if (rst_n && mag_if.valid && mag_if.ready) begin
      if (mag_if.last) set_open = 0;
      mag_index.push_back(int'(mag_if.index));
      mag_value.push_back(int'(mag_if.mag));
      mag_last.push_back(mag_if.last);
    end
    if (rst_n && stats_if.monitor_report) begin
      reports.push_back('{index: int'(stats_if.monitor_super_tile),
                        zeros_act: longint'(stats_if.monitor_zeros_act),
                        zeros_wgt: longint'(stats_if.monitor_zeros_wgt),
                        estimate_a: longint'(stats_if.monitor_estimate_a),
                        estimate_w: longint'(stats_if.monitor_estimate_w)});
    end
    if (rst_n) begin
      if (row_slice_if.valid && row_slice_if.ready && row_slice_if.meta.super_end) super_ends[0]++;
      if (stream_slice_if.valid && stream_slice_if.ready && stream_slice_if.meta.super_end) begin
        super_ends[1]++;
      end
      skip_total += longint'(stats_if.skip_act);
      skip_wgt_total += longint'(stats_if.skip_wgt);
      tiles_counted += int'(stats_if.tile_mode_a) + int'(stats_if.tile_mode_w);
      tiles_high_first += int'(stats_if.tile_high_first);
      if ((stats_if.tile_mode_a || stats_if.tile_mode_w)
          !== (stats_if.tile_merged || stats_if.tile_high_first)
          || stats_if.tile_mode_a && stats_if.tile_mode_w
          || stats_if.tile_merged && stats_if.tile_high_first) begin
        errors++;
        $error("mode and merged tile pulses differ");
      end
    end
  end

  // MONITOR MODEL
  // Words an array tile streams past the monitor, from the tile walk of the compute
  // protocol. Every block sends the whole input patch, with zero words at padded positions,
  // and for every tap the weight words of each output channel of the tile.
  typedef struct {
    longint act_words;
    longint act_zeros;
    longint wgt_words;
    longint wgt_zeros;
    longint dense;
  } super_tile_t;

  function automatic prec_e wider_prec();
    return bits_of(cfg.act_prec) > bits_of(cfg.wgt_prec) ? cfg.act_prec : cfg.wgt_prec;
  endfunction

  // Depthwise tiles pair channel c of both operands, so they read E channels of a word, the
  // narrower operand sign-extended to the wider precision.
  function automatic int depthwise_elems();
    return elems_of(wider_prec());
  endfunction

  function automatic int stored_zeros(input int word, input int first, input int count,
                                      input prec_e stored, input prec_e recoded);
    int zeros;
    zeros = 0;
    for (int e = first; e < first + count; e++) begin
      zeros += zero_digits(stored_element(word, e, stored), recoded);
    end
    return zeros;
  endfunction

  function automatic int act_word_zeros(input int iy, input int ix, input int block);
    int ea;
    int word;
    if (iy < 0 || iy >= int'(cfg.in_h) || ix < 0 || ix >= int'(cfg.in_w)) return 32;
    ea = elems_of(cfg.act_prec);
    if (cfg.layer_type != LAYER_DWCONV) begin
      word = (iy * int'(cfg.in_w) + ix) * act_words + block;
      return stored_zeros(word, 0, ea, cfg.act_prec, cfg.act_prec);
    end
    begin
      int e;
      int parts;
      e = depthwise_elems();
      parts = ea / e;
      word = (iy * int'(cfg.in_w) + ix) * act_words + block / parts;
      return stored_zeros(word, (block % parts) * e, e, cfg.act_prec, wider_prec());
    end
  endfunction

  function automatic int wgt_word_zeros(input int channel, input int tap, input int block);
    int ew;
    int base;
    int taps;
    ew   = elems_of(cfg.wgt_prec);
    base = int'(cfg.wgt_base) / 16;
    taps = int'(cfg.kernel_h) * int'(cfg.kernel_w);
    if (cfg.layer_type != LAYER_DWCONV) begin
      if (channel >= int'(cfg.out_c) || block >= wgt_words) return 32;
      return stored_zeros(
          base + (channel * taps + tap) * wgt_words + block, 0, ew, cfg.wgt_prec, cfg.wgt_prec
      );
    end
    begin
      int e;
      int parts;
      e = depthwise_elems();
      parts = ew / e;
      return stored_zeros(
          base + tap * wgt_words + block / parts, (block % parts) * e, e, cfg.wgt_prec, wider_prec()
      );
    end
  endfunction

  function automatic void add_tile(input tile_t tile, inout super_tile_t total);
    int stride;
    int taps;
    int tile_w;
    int tile_h;
    int rows;
    int cols;
    int top;
    int left;
    int blocks;
    int ea;
    int ew;
    stride = int'(cfg.stride);
    taps = int'(cfg.kernel_h) * int'(cfg.kernel_w);
    tile_w = 1 << int'(tile.width_log2);
    tile_h = NUM_PE / tile_w;
    rows = (tile_h - 1) * stride + int'(cfg.kernel_h);
    cols = (tile_w - 1) * stride + int'(cfg.kernel_w);
    top = int'(tile.y0) * stride - int'(cfg.pad_top);
    left = int'(tile.x0) * stride - int'(cfg.pad_left);
    ea = elems_of(cfg.act_prec);
    ew = elems_of(cfg.wgt_prec);

    if (cfg.layer_type == LAYER_DWCONV) begin
      int e;
      int block;
      e = depthwise_elems();
      block = int'(tile.c0) / e;
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) total.act_zeros += act_word_zeros(top + r, left + c, block);
      end
      total.act_words += rows * cols;
      for (int t = 0; t < taps; t++) total.wgt_zeros += wgt_word_zeros(int'(tile.c0), t, block);
      total.wgt_words += taps;
      total.dense += taps * (32 / e);
      return;
    end

    // A weight word wider than an activation block serves several blocks, and a narrower
    // one leaves the block to several subgroups of words.
    blocks = act_words;
    for (int b = 0; b < blocks; b++) begin
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          if (!patch_reused(tile)) total.act_zeros += act_word_zeros(top + r, left + c, b);
        end
      end
      for (int t = 0; t < taps; t++) begin
        for (int s = 0; s < (ea > ew ? ea / ew : 1); s++) begin
          int stored;
          stored = ew > ea ? b / (ew / ea) : b * (ea > ew ? ea / ew : 1) + s;
          for (int lane = 0; lane < ew; lane++) begin
            total.wgt_zeros += wgt_word_zeros(int'(tile.c0) + lane, t, stored);
            total.wgt_words++;
          end
        end
      end
    end
    if (!patch_reused(tile)) total.act_words += blocks * rows * cols;
    total.dense += blocks * taps * ea * k_of(cfg.act_prec);
  endfunction

  // HELD PATCH
  // A mode A tile in merged order holds its patch when the patches of all blocks fit 512
  // words, and only the first tile of the super-tile sends them.
  function automatic bit patch_held(input tile_t tile);
    int stride;
    int tile_w;
    int rows;
    int cols;
    int pitch;
    int words;
    if (cfg.layer_type == LAYER_DWCONV || tile.mode_w || tile.high_first) return 0;
    stride = int'(cfg.stride);
    tile_w = 1 << int'(tile.width_log2);
    rows   = (NUM_PE / tile_w - 1) * stride + int'(cfg.kernel_h);
    cols   = (tile_w - 1) * stride + int'(cfg.kernel_w);
    pitch  = (cols + stride - 1) / stride;
    if (tile_w < 8) pitch += ((tile_w - pitch) % 8 + 8) % 8;
    words = rows * pitch * stride;
    return act_words * words <= 512;
  endfunction

  function automatic bit patch_reused(input tile_t tile);
    return patch_held(tile) && tile.c0 % 64 != 0;
  endfunction

  // Nonzero fraction in 1/256 after both counts are cut to 16 bits, and the dense count
  // scaled by it with the last bit dropped.
  function automatic longint monitor_estimate(input longint dense, input longint words,
                                              input longint zeros);
    longint slices;
    longint fraction;
    int shift;
    slices = 32 * words;
    shift  = 0;
    while ((slices >> shift) >= 65536) shift++;
    fraction = (256 * ((slices - zeros) >> shift)) / (slices >> shift);
    return (2 * ((dense * fraction) / 512)) & 64'hFFFF_FFFF;
  endfunction

  // Every super-tile is reported once, in issue order.
  task automatic check_monitor(input string name);
    /*verilator no_inline_task*/
    super_tile_t supers[$];
    for (int t = 0; t < tiles.size(); t++) begin
      if (tiles[t].c0 % 64 == 0 || supers.size() == 0) supers.push_back('{default: 0});
      add_tile(tiles[t], supers[supers.size()-1]);
    end
    if (reports.size() != supers.size()) begin
      errors++;
      $error("%s: monitor reported %0d of %0d super-tiles", name, reports.size(), supers.size());
    end
    foreach (reports[r]) begin
      super_tile_t want;
      longint estimate_a;
      longint estimate_w;
      if (reports[r].index != r || r >= supers.size()) begin
        errors++;
        $error("%s: report %0d names super-tile %0d", name, r, reports[r].index);
        continue;
      end
      want = supers[r];
      estimate_a = monitor_estimate(want.dense, want.act_words, want.act_zeros);
      estimate_w = monitor_estimate(want.dense, want.wgt_words, want.wgt_zeros);
      if (reports[r].zeros_act != want.act_zeros || reports[r].zeros_wgt != want.wgt_zeros
          || reports[r].estimate_a != estimate_a || reports[r].estimate_w != estimate_w) begin
        errors++;
        $error("%s: super-tile %0d zeros %0d %0d estimates %0d %0d, expected %0d %0d %0d %0d",
               name, r, reports[r].zeros_act, reports[r].zeros_wgt, reports[r].estimate_a,
               reports[r].estimate_w, want.act_zeros, want.wgt_zeros, estimate_a, estimate_w);
        $display("%s: super-tile %0d has %0d and %0d words and %0d dense cycles", name, r,
                 want.act_words, want.wgt_words, want.dense);
      end
    end
  endtask

  // LAYER CHECKS
  function automatic int group_of_layer();
    if (cfg.layer_type != LAYER_DWCONV) return elems_of(cfg.wgt_prec);
    return elems_of(
        cfg.act_prec
    ) < elems_of(
        cfg.wgt_prec
    ) ? elems_of(
        cfg.act_prec
    ) : elems_of(
        cfg.wgt_prec
    );
  endfunction

  // Tiles of a super-tile in issue order. A mode W tile holds E_a pixels of the block and
  // every channel of the super-tile, one per PE.
  function automatic void expected_tiles(input int by, input int bx, input int chunk,
                                         input int width_log2, input bit mode_w,
                                         input bit high_first, inout tile_t list[$]);
    int channels;
    int group;
    int ea;
    channels = cfg.layer_type == LAYER_DWCONV ? int'(cfg.in_c) : int'(cfg.out_c);
    group = group_of_layer();
    ea = elems_of(cfg.act_prec);
    if (mode_w) begin
      for (int k = 0; k < NUM_PE / ea; k++) begin
        tile_t tile;
        tile = '0;
        tile.mode_w = 1'b1;
        tile.high_first = high_first;
        tile.y0 = DIM_W'(by + ((k * ea) >> width_log2));
        tile.x0 = DIM_W'(bx + ((k * ea) & ((1 << width_log2) - 1)));
        tile.width_log2 = 3'(width_log2);
        tile.pixels = 7'(ea);
        tile.c0 = DIM_W'(chunk);
        tile.channels = 7'(NUM_PE);
        for (int p = 0; p < NUM_PE; p++) tile.pe_active[p] = chunk + p < channels;
        list.push_back(tile);
      end
    end else begin
      for (int c = chunk; c < chunk + 64 && c < channels; c += group) begin
        tile_t tile;
        tile = '0;
        tile.high_first = high_first;
        tile.y0 = DIM_W'(by);
        tile.x0 = DIM_W'(bx);
        tile.width_log2 = 3'(width_log2);
        tile.pixels = 7'(NUM_PE);
        tile.c0 = DIM_W'(c);
        tile.channels = 7'(group);
        for (int p = 0; p < NUM_PE; p++) begin
          tile.pe_active[p] = by + (p >> width_log2) < int'(cfg.out_h)
              && bx + (p & ((1 << width_log2) - 1)) < int'(cfg.out_w);
        end
        list.push_back(tile);
      end
    end
  endfunction

  // Walks the super-tiles in issue order and takes the mode of each from its first tile.
  task automatic check_tile_list(input string name);
    /*verilator no_inline_task*/
    tile_t want[$];
    int    w;
    int    h;
    int    channels;
    int    next;
    channels = cfg.layer_type == LAYER_DWCONV ? int'(cfg.in_c) : int'(cfg.out_c);
    w = int'(tiles[0].width_log2);
    h = NUM_PE >> w;
    next = 0;
    for (int by = 0; by < int'(cfg.out_h); by += h) begin
      for (int bx = 0; bx < int'(cfg.out_w); bx += 1 << w) begin
        for (int chunk = 0; chunk < channels; chunk += 64) begin
          bit mode_w;
          bit high_first;
          mode_w = next < tiles.size() && tiles[next].mode_w;
          high_first = next < tiles.size() && tiles[next].high_first;
          if ((mode_w || high_first) && cfg.layer_type == LAYER_DWCONV) begin
            errors++;
            $error("%s: depthwise tile %0d in mode W or high-first order", name, next);
          end
          if (high_first && k_of(mode_w ? cfg.wgt_prec : cfg.act_prec) == 1) begin
            errors++;
            $error("%s: tile %0d in high-first order with one slice position", name, next);
          end
          expected_tiles(by, bx, chunk, w, mode_w, high_first, want);
          next = want.size();
        end
      end
    end
    if (tiles.size() != want.size()) begin
      errors++;
      $error("%s: %0d tile descriptors, expected %0d", name, tiles.size(), want.size());
    end
    for (int t = 0; t < tiles.size() && t < want.size(); t++) begin
      tile_t got;
      got = tiles[t];
      got.layer_last = 1'b0;
      if (got !== want[t]) begin
        errors++;
        $error("%s: tile %0d is %p, expected %p", name, t, tiles[t], want[t]);
      end
      if (tiles[t].layer_last !== (t == tiles.size() - 1)) begin
        errors++;
        $error("%s: tile %0d layer_last is %b", name, t, tiles[t].layer_last);
      end
    end
  endtask

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  // output g of PE p in a tile, as pixel and channel
  function automatic void output_of(input tile_t tile, input int p, input int g, output int y,
                                    output int x, output int c, output bit valid);
    int w;
    int channels;
    w = int'(tile.width_log2);
    channels = cfg.layer_type == LAYER_DWCONV ? int'(cfg.in_c) : int'(cfg.out_c);
    if (tile.mode_w) begin
      y = int'(tile.y0) + (g >> w);
      x = int'(tile.x0) + (g & ((1 << w) - 1));
      c = int'(tile.c0) + p;
      valid = g < int'(tile.pixels);
    end else begin
      y = int'(tile.y0) + (p >> w);
      x = int'(tile.x0) + (p & ((1 << w) - 1));
      c = int'(tile.c0) + g;
      valid = g < int'(tile.channels);
    end
    valid = valid && y < int'(cfg.out_h) && x < int'(cfg.out_w) && c < channels;
  endfunction

  // zero digits of the activation words a mode A PE holding pixel (y, x) skips
  function automatic longint act_skips(input tile_t tile, input int y, input int x);
    longint count;
    int wide_elems;
    int blocks;
    count = 0;
    wide_elems = cfg.layer_type == LAYER_DWCONV ? group_of_layer() : elems_of(cfg.act_prec);
    blocks = cfg.layer_type == LAYER_DWCONV ? 1 : act_words;
    for (int b = 0; b < blocks; b++) begin
      for (int ky = 0; ky < int'(cfg.kernel_h); ky++) begin
        for (int kx = 0; kx < int'(cfg.kernel_w); kx++) begin
          int iy;
          int ix;
          iy = y * int'(cfg.stride) + ky - int'(cfg.pad_top);
          ix = x * int'(cfg.stride) + kx - int'(cfg.pad_left);
          if (iy < 0 || iy >= int'(cfg.in_h) || ix < 0 || ix >= int'(cfg.in_w)) begin
            count += wide_elems * k_of(cfg.act_prec);
          end else begin
            int first;
            first = cfg.layer_type == LAYER_DWCONV ? int'(tile.c0) : b * wide_elems;
            for (int e = first; e < first + wide_elems; e++) begin
              int word;
              word = (iy * int'(cfg.in_w) + ix) * act_words + e / elems_of(cfg.act_prec);
              count += zero_digits(
                  stored_element(word, e % elems_of(cfg.act_prec), cfg.act_prec), cfg.act_prec
              );
            end
          end
        end
      end
    end
    return count;
  endfunction

  // zero digits of the weight words a mode W PE holding channel c skips
  function automatic longint wgt_skips(input int c);
    longint count;
    int taps;
    count = 0;
    taps  = int'(cfg.kernel_h) * int'(cfg.kernel_w);
    for (int b = 0; b < wgt_words; b++) begin
      for (int t = 0; t < taps; t++) begin
        count += stored_zeros(
            int'(cfg.wgt_base) / 16 + (c * taps + t) * wgt_words + b,
            0,
            elems_of(
                cfg.wgt_prec
            ),
            cfg.wgt_prec,
            cfg.wgt_prec
        );
      end
    end
    return count;
  endfunction

  // broadcast magnitude sum of output g of a tile
  function automatic int expected_magnitude(input tile_t tile, input int g);
    int kernel_taps;
    int channels;
    int sum;
    kernel_taps = int'(cfg.kernel_h) * int'(cfg.kernel_w);
    channels = cfg.layer_type == LAYER_DWCONV ? int'(cfg.in_c) : int'(cfg.out_c);
    sum = 0;
    if (tile.mode_w) begin
      int y;
      int x;
      int w;
      w = int'(tile.width_log2);
      y = int'(tile.y0) + (g >> w);
      x = int'(tile.x0) + (g & ((1 << w) - 1));
      if (y >= int'(cfg.out_h) || x >= int'(cfg.out_w)) return 0;
      for (int ky = 0; ky < int'(cfg.kernel_h); ky++) begin
        for (int kx = 0; kx < int'(cfg.kernel_w); kx++) begin
          int iy;
          int ix;
          iy = y * int'(cfg.stride) + ky - int'(cfg.pad_top);
          ix = x * int'(cfg.stride) + kx - int'(cfg.pad_left);
          if (iy >= 0 && iy < int'(cfg.in_h) && ix >= 0 && ix < int'(cfg.in_w)) begin
            for (int a = 0; a < act_words; a++) begin
              for (int e = 0; e < elems_of(cfg.act_prec); e++) begin
                sum += magnitude(
                    stored_element((iy * int'(cfg.in_w) + ix) * act_words + a, e, cfg.act_prec));
              end
            end
          end
        end
      end
      return sum;
    end
    for (int k = 0; k < kernel_taps; k++) begin
      if (cfg.layer_type == LAYER_DWCONV) begin
        for (
            int cc = int'(tile.c0); cc < int'(tile.c0) + group_of_layer() && cc < channels; cc++
        ) begin
          sum += magnitude(wgt[k*channels+cc]);
        end
      end else if (int'(tile.c0) + g < channels) begin
        for (int cc = 0; cc < int'(cfg.in_c); cc++) begin
          int index = ((int'(tile.c0) + g) * kernel_taps + k) * int'(cfg.in_c) + cc;
          sum += magnitude(wgt[index]);
        end
      end
    end
    return sum;
  endfunction

  task automatic check_layer(input string name);
    /*verilator no_inline_task*/
    longint skip_expected;
    longint skip_wgt_expected;
    int     errors_before;
    int     mag_next;
    bit     any_mode_w;
    int     high_first_tiles;
    bit     any_dropped;
    errors_before = errors;
    any_dropped = 0;
    skip_expected = 0;
    skip_wgt_expected = 0;
    mag_next = 0;
    any_mode_w = 0;
    high_first_tiles = 0;

    if (tiles.size() == 0) begin
      errors++;
      $error("%s: no tile descriptors", name);
      return;
    end
    check_tile_list(name);
    if (tiles_counted != tiles.size()) begin
      errors++;
      $error("%s: %0d tile pulses for %0d tiles", name, tiles_counted, tiles.size());
    end

    for (int t = 0; t < tiles.size(); t++) begin
      tile_t tile;
      int    sums;
      int    base;
      bit    dropped;
      tile = tiles[t];
      any_mode_w |= tile.mode_w;
      dropped = tile.high_first && high_first_tiles < dropped_decisions.size()
          && dropped_decisions[high_first_tiles];
      any_dropped |= dropped;
      high_first_tiles += int'(tile.high_first);

      // accumulators of every PE
      for (int p = 0; p < NUM_PE; p++) begin
        if (results[p].size() <= t) begin
          if (errors < 20)
            $error(
                "%s: PE %0d finished %0d tiles of %0d", name, p, results[p].size(), tiles.size()
            );
          errors++;
          continue;
        end
        for (int g = 0; g < 32; g++) begin
          int y;
          int x;
          int c;
          bit valid;
          int want;
          // The lower passes of a dropped tile may be cut, so its sums are not compared.
          if (dropped) continue;
          output_of(tile, p, g, y, x, c, valid);
          want = valid ? expected_acc(y, x, c) : 0;
          if (results[p][t][g] !== want) begin
            if (errors - errors_before < 10) begin
              $error(
                  "%s: tile %0d (y0 %0d x0 %0d c0 %0d W %b) PE %0d output %0d is %0d, expected %0d",
                  name, t, tile.y0, tile.x0, tile.c0, tile.mode_w, p, g, results[p][t][g], want);
            end
            errors++;
          end
        end
        if (!tile.mode_w && tile.pe_active[p]) begin
          skip_expected += act_skips(
              tile,
              int'(tile.y0) + (p >> int'(tile.width_log2)),
              int'(tile.x0) + (p & ((1 << int'(tile.width_log2)) - 1))
          );
        end
        if (tile.mode_w && tile.pe_active[p]) skip_wgt_expected += wgt_skips(int'(tile.c0) + p);
      end

      // magnitude sums of the broadcast operand, indexed within the super-tile
      sums = tile.mode_w ? int'(tile.pixels) : group_of_layer();
      if (tile.mode_w) begin
        int h;
        h = NUM_PE >> int'(tile.width_log2);
        base = ((int'(tile.y0) % h) << int'(tile.width_log2))
            + (int'(tile.x0) & ((1 << int'(tile.width_log2)) - 1));
      end else begin
        base = int'(tile.c0) % 64;
      end
      for (int g = 0; g < sums; g++) begin
        int n;
        int want;
        n = mag_next + g;
        if (n >= mag_value.size()) begin
          errors++;
          $error("%s: tile %0d magnitude %0d missing", name, t, g);
          break;
        end
        want = expected_magnitude(tile, g);
        if (mag_value[n] != want || mag_index[n] != base + g || mag_last[n] != (g == sums - 1))
        begin
          if (errors - errors_before < 10) begin
            $error("%s: tile %0d magnitude %0d: index %0d value %0d last %b, expected %0d %0d",
                   name, t, g, mag_index[n], mag_value[n], mag_last[n], base + g, want);
          end
          errors++;
        end
      end
      mag_next += sums;
    end
    if (mag_next != mag_value.size()) begin
      errors++;
      $error("%s: %0d magnitude sums for %0d expected", name, mag_value.size(), mag_next);
    end

    for (int p = 0; p < NUM_PE; p++) begin
      if (results[p].size() > tiles.size()) begin
        errors++;
        $error("%s: PE %0d finished %0d tiles, more than %0d", name, p, results[p].size(),
               tiles.size());
      end
    end

    begin
      int supers;
      int w;
      int channels;
      w = int'(tiles[0].width_log2);
      channels = cfg.layer_type == LAYER_DWCONV ? int'(cfg.in_c) : int'(cfg.out_c);
      supers = ((int'(cfg.out_h) + (NUM_PE >> w) - 1) / (NUM_PE >> w))
          * ((int'(cfg.out_w) + (1 << w) - 1) >> w) * ((channels + 63) / 64);
      if (super_ends[0] != supers || super_ends[1] != supers) begin
        errors++;
        $error("%s: %0d and %0d super-tile ends for %0d super-tiles", name, super_ends[0],
               super_ends[1], supers);
      end
    end
    if (tiles_high_first != high_first_tiles) begin
      errors++;
      $error("%s: %0d high-first tile pulses for %0d tiles", name, tiles_high_first,
             high_first_tiles);
    end

    // The monitor model walks mode A tiles in merged order only.
    if (!any_mode_w && high_first_tiles == 0) check_monitor(name);
    if (decisions != high_first_tiles) begin
      errors++;
      $error("%s: %0d decisions for %0d high-first tiles", name, decisions, high_first_tiles);
    end
    if (any_dropped ? skip_total > skip_expected || skip_wgt_total > skip_wgt_expected
        : skip_total != skip_expected || skip_wgt_total != skip_wgt_expected) begin
      errors++;
      $error("%s: %0d and %0d skipped slices counted, expected %0d and %0d", name, skip_total,
             skip_wgt_total, skip_expected, skip_wgt_expected);
    end
    $display(
        "%s: %0d tiles of %0dx%0d pixel blocks, %0d in mode W, %0d high-first, %0d ended early, %0d errors",
        name, tiles.size(), 64 >> tiles[0].width_log2, 1 << tiles[0].width_log2, count_mode_w(),
        high_first_tiles, cuts_seen - cuts_before, errors - errors_before);
  endtask

  function automatic int count_mode_w();
    int count;
    count = 0;
    foreach (tiles[t]) count += int'(tiles[t].mode_w);
    return count;
  endfunction

  // LAYER RUN
  function automatic bit array_empty();
    for (int p = 0; p < NUM_PE; p++) begin
      if (rings[p].size() != 0 || queues[p].size() != 0 || working[p]) return 0;
    end
    return 1;
  endfunction

  // A mode or order that the testbench forces goes into the descriptor as well, so the
  // monitor offers it at the super-tile edge, as it does at the top level.
  function automatic layer_t with_policy(input layer_t l);
    l.skip_mode = policy == POLICY_MODE_A ? SKIP_ACT : policy == POLICY_MODE_W ? SKIP_WGT
        : SKIP_AUTO;
    l.slice_order = order_policy == ORDER_POLICY_MERGED ? ORDER_MERGED
        : order_policy == ORDER_POLICY_HIGH_FIRST ? ORDER_HIGH_FIRST : ORDER_AUTO;
    return l;
  endfunction

  task automatic run_layer(input string name, input int zero_percent, input bit dense,
                           output int cycles);
    /*verilator no_inline_task*/
    load_layer(zero_percent, dense);
    tiles.delete();
    mag_index.delete();
    mag_value.delete();
    mag_last.delete();
    reports.delete();
    skip_total = 0;
    skip_wgt_total = 0;
    tiles_counted = 0;
    tiles_high_first = 0;
    super_ends = '{0, 0};
    cuts_before = cuts_seen;
    clear_array();

    cfg = with_policy(cfg);
    @(posedge clk);
    ctl_if.cfg   <= cfg;
    ctl_if.start <= 1'b1;
    @(posedge clk);
    ctl_if.start <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > LAYER_WATCHDOG) $fatal(1, "%s: watchdog expired after %0d cycles", name, cycles);
    end while (!(ctl_if.seq_idle && ctl_if.dist_idle && array_empty() && cycles > 20 &&
                 !ring_if.q_valid && !ring_if.row_valid && decisions >= tiles_high_first));
    repeat (8) @(posedge clk);
    while (!ctl_if.monitor_idle) begin
      @(posedge clk);
      cycles++;
      if (cycles > LAYER_WATCHDOG)
        $fatal(1, "%s: monitor still busy after %0d cycles", name, cycles);
    end
    check_layer(name);
  endtask

  function automatic layer_t make_layer(
      input layer_type_e kind, input prec_e act_prec, input prec_e wgt_prec, input int in_h,
      input int in_w, input int in_c, input int out_c, input int kernel, input int stride,
      input int pad_top, input int pad_bottom, input int pad_left, input int pad_right);
    layer_t l;
    l = '0;
    l.layer_type = kind;
    l.act_prec = act_prec;
    l.wgt_prec = wgt_prec;
    l.out_prec = PREC_INT8;
    l.skip_mode = SKIP_AUTO;
    l.slice_order = ORDER_AUTO;
    l.in_h = DIM_W'(in_h);
    l.in_w = DIM_W'(in_w);
    l.in_c = DIM_W'(in_c);
    l.out_c = DIM_W'(kind == LAYER_DWCONV ? in_c : out_c);
    l.kernel_h = 4'(kernel);
    l.kernel_w = 4'(kernel);
    l.stride = 2'(stride);
    l.pad_top = 4'(pad_top);
    l.pad_bottom = 4'(pad_bottom);
    l.pad_left = 4'(pad_left);
    l.pad_right = 4'(pad_right);
    l.out_h = DIM_W'((in_h + pad_top + pad_bottom - kernel) / stride + 1);
    l.out_w = DIM_W'((in_w + pad_left + pad_right - kernel) / stride + 1);
    return l;
  endfunction

  // FLUSH
  int flush_points[2] = '{40, 700};

  // HIGH-FIRST BOUND
  int margin_zero_percent[4] = '{0, 50, 80, 100};
  policy_e margin_policy[2] = '{POLICY_MODE_A, POLICY_MODE_W};

  // The specification allows 4*C + V + 2*A + 136*D + S cycles. V is taken as the broadcast reads
  // of the high-first run and A as the reads that the model held back for other clients. These
  // layers run without speculation and without a post-processor, so D and S are 0.
  task automatic run_high_first(input string label, input int zero_percent, input bit first,
                                input int merged);
    int  grants;
    int  denials;
    int  high_first;
    int  allowed;
    real ratio;
    order_policy = ORDER_POLICY_HIGH_FIRST;
    grants = row_grants;
    denials = other_denials;
    run_layer("same layer in high-first order", zero_percent, first, high_first);
    order_policy = ORDER_POLICY_MERGED;
    allowed = 4 * merged + (row_grants - grants) + 2 * (other_denials - denials);
    ratio = real'(high_first) / real'(merged);
    $display("PERF high_first_%s: %0d cycles against %0d, %0.2f times, allowed %0d", label,
             high_first, merged, ratio, allowed);
    if (high_first > allowed) begin
      errors++;
      $error("high-first order above the specification's bound");
    end
  endtask

  // 1x1 layers whose merged order holds the patch, and one too deep to hold it
  typedef struct {
    string       name;
    layer_type_e kind;
    int          in_c;
  } margin_shape_t;

  margin_shape_t margin_shapes[4] = '{
      '{"matmul_k64", LAYER_MATMUL, 64},
      '{"conv1x1_c64", LAYER_CONV, 64},
      '{"conv1x1_c16", LAYER_CONV, 16},
      '{"conv1x1_c256", LAYER_CONV, 256}
  };

  task automatic flush_layer(input int after);
    /*verilator no_inline_task*/
    int cycles;
    load_layer(20, 1'b0);
    @(posedge clk);
    ctl_if.cfg   <= cfg;
    ctl_if.start <= 1'b1;
    @(posedge clk);
    ctl_if.start <= 1'b0;
    repeat (after) @(posedge clk);
    ctl_if.flush <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > 1000) $fatal(1, "flush: units not idle after %0d cycles", cycles);
    end while (!(ctl_if.seq_idle && ctl_if.dist_idle && ctl_if.monitor_idle && cycles > 2));
    ctl_if.flush <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // A layer that allows speculation (ReLU fused, no table).
  function automatic layer_t with_spec(input layer_t l);
    l.spec_en = 1'b1;
    l.relu_en = 1'b1;
    return l;
  endfunction

  // WAITING WALKERS
  int waits_seen;

  always @(posedge clk) begin
    if (rst_n && u_seq.act_waiting && !$past(u_seq.act_waiting)) waits_seen++;
  end

  task automatic flush_in_wait();
    /*verilator no_inline_task*/
    int cycles;
    load_layer(20, 1'b0);
    @(posedge clk);
    ctl_if.cfg   <= cfg;
    ctl_if.start <= 1'b1;
    @(posedge clk);
    ctl_if.start <= 1'b0;
    cycles = 0;
    while (!(u_seq.act_waiting && u_seq.wgt_waiting)) begin
      @(posedge clk);
      cycles++;
      if (cycles > 20000) begin
        errors++;
        $error("flush: the walkers never waited for a decision");
        break;
      end
    end
    repeat (5) @(posedge clk);
    ctl_if.flush <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > 1000) $fatal(1, "flush: units not idle after %0d cycles", cycles);
    end while (!(ctl_if.seq_idle && ctl_if.dist_idle && ctl_if.monitor_idle && cycles > 2));

    // Decisions still counting down belong to the flushed tiles.
    clear_array();
    ctl_if.flush <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // FLUSH ON A WAITING READ
  // The flush rises in the cycle after every chosen port was seen with a read offered and not
  // granted. The test holds those grants back for 1 to 40 more cycles, so each read must stay
  // offered into the flush, and one held for a single cycle may be granted in its first cycle.
  int flushes_on_wait = 0;

  task automatic flush_on_waiting_read(input bit on_row, input bit on_word);
    /*verilator no_inline_task*/
    int    cycles;
    string reads;
    cfg = with_policy(cfg);
    load_layer(30, 1'b0);
    @(posedge clk);
    ctl_if.cfg   <= cfg;
    ctl_if.start <= 1'b1;
    @(posedge clk);
    ctl_if.start <= 1'b0;
    cycles = $urandom_range(20, 600);
    repeat (cycles) @(posedge clk);

    // a cycle with the reads waiting
    forever begin
      @(negedge clk);
      if ((!on_row || spad_row_if.req_valid && !spad_row_if.req_ready)
          && (!on_word || spad_word_if.req_valid && !spad_word_if.req_ready)) begin
        break;
      end
      cycles++;
      if (cycles > 20000) begin
        errors++;
        $error("flush: no cycle with a waiting read on the %s",
               on_row && on_word ? "both ports" : on_row ? "row port" : "word port");
        break;
      end
    end
    if (cycles <= 20000) begin
      flushes_on_wait++;
      reads = "";
      if (on_row) reads = $sformatf("word %0d on the row port", spad_row_if.req_addr);
      if (on_row && on_word) reads = {reads, " and "};
      if (on_word) reads = {reads, $sformatf("word %0d on the word port", spad_word_if.req_addr)};
      $display("flush after %0d cycles of the layer, with a read of %s waiting", cycles, reads);
    end
    if (on_row) row_hold = $urandom_range(1, 40);
    if (on_word) word_hold = $urandom_range(1, 40);

    @(posedge clk);
    ctl_if.flush <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > 1000) $fatal(1, "flush: units not idle after %0d cycles", cycles);
    end while (!(ctl_if.seq_idle && ctl_if.dist_idle && ctl_if.monitor_idle && cycles > 2));

    // The flush ends once the units are idle, so a read still open would reach the next layer.
    if (spad_row_if.req_valid || spad_word_if.req_valid || row_pipe_valid != '0
        || word_pipe_valid != '0) begin
      errors++;
      $error("flush: units idle with a read offered (%b %b) or in flight (%b %b)",
             spad_row_if.req_valid, spad_word_if.req_valid, row_pipe_valid, word_pipe_valid);
    end
    ctl_if.flush <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // GRANT STALLS
  // Layers with many zero words between fetched ones (padding, pixels outside the output,
  // channels past OUT_C and the upper lanes of split INT4 groups), first in mode A and then in
  // mode W, and a flush on a waiting read of each port and of both, each followed by a clean
  // layer.
  task automatic run_grant_stall();
    /*verilator no_inline_task*/
    int      cycles;
    string   name;
    string   ports_name;
    layer_t  flushed      [2];
    string   flushed_names[2];
    policy_e modes        [2] = '{POLICY_MODE_A, POLICY_MODE_W};

    order_policy = ORDER_POLICY_MERGED;
    policy = POLICY_MODE_A;
    cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT4, 9, 9, 10, 9, 7, 2, 3, 3, 3, 3);
    run_layer("conv 7x7 s2 INT16 x INT4 in mode A, grants stalled", 30, 1'b0, cycles);
    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT8, 11, 13, 12, 40, 5, 2, 2, 1, 1, 2);
    run_layer("conv 5x5 s2 INT4 x INT8 in mode A, grants stalled", 30, 1'b0, cycles);
    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 8, 16, 64, 40, 3, 1, 1, 1, 1, 1);
    run_layer("conv 3x3 s1 INT4 x INT4 to 40 in mode A, grants stalled", 50, 1'b0, cycles);
    cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT16, 6, 7, 20, 20, 5, 1, 2, 2, 2, 2);
    run_layer("depthwise 5x5 s1 INT8 x INT16, grants stalled", 30, 1'b0, cycles);

    policy = POLICY_MODE_W;
    cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 10, 9, 20, 9, 3, 1, 1, 1, 1, 1);
    run_layer("conv 3x3 s1 INT8 x INT8 to 9 in mode W, grants stalled", 30, 1'b0, cycles);
    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 20, 20, 70, 70, 3, 1, 1, 0, 2, 1);
    run_layer("conv 3x3 s1 INT4 x INT4 to 70 in mode W, grants stalled", 50, 1'b0, cycles);
    cfg = make_layer(LAYER_MATMUL, PREC_INT16, PREC_INT8, 1, 100, 17, 33, 1, 1, 0, 0, 0, 0);
    run_layer("matmul 100x17x33 INT16 x INT8 in mode W, grants stalled", 30, 1'b0, cycles);

    flushed[0] = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 8, 16, 64, 40, 3, 1, 1, 1, 1, 1);
    flushed_names[0] = "conv 3x3 s1 INT4 x INT4 to 40 in mode A";
    flushed[1] = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 10, 9, 20, 9, 3, 1, 1, 1, 1, 1);
    flushed_names[1] = "conv 3x3 s1 INT8 x INT8 to 9 in mode W";
    foreach (modes[m]) begin
      policy = modes[m];
      for (int ports = 1; ports <= 3; ports++) begin
        cfg = flushed[m];
        flush_on_waiting_read(ports[0], ports[1]);
        ports_name = ports == 3 ? "both ports" : ports == 1 ? "row port" : "word port";
        name = {flushed_names[m], " after a flush on a waiting read of the ", ports_name};
        run_layer(name, 30, 1'b0, cycles);
      end
    end

    // stimulus reached
    $display("row port: longest wait %0d cycles, %0d waits of 20 cycles or more, %0d zero words",
             row_longest_wait, row_long_waits, row_zero_words);
    $display("word port: longest wait %0d cycles, %0d waits of 20 cycles or more, %0d zero words",
             word_longest_wait, word_long_waits, word_zero_words);
    if (row_long_waits == 0 || word_long_waits == 0 || row_zero_words == 0 || word_zero_words == 0)
    begin
      errors++;
      $error("a port had no wait of 20 cycles or sent no zero word");
    end
    if (flushes_on_wait != 6) begin
      errors++;
      $error("%0d of 6 flushes found their waiting reads", flushes_on_wait);
    end
  endtask

  // DROPPED TILES
  // The layers that both drop runs share, in mode A and then with modes and orders drawn. Late
  // decisions need a layer that allows speculation, or no walker waits for them.
  task automatic run_drop_layers(input bit late);
    /*verilator no_inline_task*/
    int     cycles;
    string  suffix;
    string  name;
    layer_t layers [3];
    string  names  [3];
    layers[0] = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 8, 8, 64, 40, 3, 1, 1, 1, 1, 1);
    names[0] = "conv 3x3 s1 INT8 x INT8";
    layers[1] = make_layer(LAYER_MATMUL, PREC_INT16, PREC_INT4, 70, 1, 40, 24, 1, 1, 0, 0, 0, 0);
    names[1] = "matmul 70x40x24 INT16 x INT4";
    layers[2] = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 17, 12, 24, 130, 3, 2, 1, 1, 1, 1);
    names[2] = "conv 3x3 s2 INT16 x INT8, modes and orders drawn";
    suffix = late ? ", tiles dropped late" : ", tiles dropped";

    order_policy = ORDER_POLICY_HIGH_FIRST;
    policy = POLICY_MODE_A;
    foreach (layers[i]) begin
      if (i == 2) begin
        policy = POLICY_RANDOM;
        order_policy = ORDER_POLICY_RANDOM;
      end
      cfg  = late ? with_spec(layers[i]) : layers[i];
      // The name is built before the call, because a Verilator build freed a concatenation
      // given straight to this timed task twice.
      name = {names[i], suffix};
      run_layer(name, 20, 1'b0, cycles);
    end
  endtask

  function automatic string run_name();
    return mode_w_perf ? "feed_mode_w_perf" : high_first_perf ? "feed_high_first_perf"
        : sparse_mode ? "feed_sparse" : perf_mode ? "feed_perf"
        : mode_w_run ? "feed_mode_w" : drop_wait_run ? "feed_drop_wait" : drop_run ? "feed_drop"
        : high_first_run ? "feed_high_first" : grant_stall_run ? "feed_grant_stall" : "feed";
  endfunction

  // LAYER LIST
  task automatic run_layer_list(input string suffix);
    /*verilator no_inline_task*/
    int cycles;
    cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 10, 9, 20, 20, 3, 1, 1, 1, 1, 1);
    run_layer({"conv 3x3 s1 INT8 x INT8", suffix}, 20, 1'b0, cycles);

    // Weights without a zero digit give a nonzero fraction of exactly one.
    cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 8, 8, 32, 32, 3, 1, 1, 1, 1, 1);
    weights_dense = 1;
    run_layer({"conv 3x3 s1 INT8 x INT8, weights without zero digits", suffix}, 20, 1'b0, cycles);
    weights_dense = 0;

    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT8, 11, 13, 12, 40, 5, 2, 2, 1, 1, 2);
    run_layer({"conv 5x5 s2 INT4 x INT8", suffix}, 30, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT4, 9, 9, 10, 9, 7, 2, 3, 3, 3, 3);
    run_layer({"conv 7x7 s2 INT16 x INT4", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 6, 20, 33, 70, 3, 1, 0, 0, 0, 0);
    run_layer({"conv 3x3 4x16 tiles INT4 x INT4", suffix}, 40, 1'b0, cycles);

    cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT8, 8, 8, 40, 40, 3, 1, 1, 1, 1, 1);
    run_layer({"depthwise 3x3 s1 INT8 x INT8", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_DWCONV, PREC_INT4, PREC_INT8, 9, 9, 24, 24, 3, 2, 1, 0, 1, 0);
    run_layer({"depthwise 3x3 s2 INT4 x INT8", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT16, 6, 7, 20, 20, 5, 1, 2, 2, 2, 2);
    run_layer({"depthwise 5x5 s1 INT8 x INT16", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_DWCONV, PREC_INT16, PREC_INT4, 5, 6, 12, 12, 3, 1, 1, 1, 0, 0);
    run_layer({"depthwise 3x3 s1 INT16 x INT4", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_MATMUL, PREC_INT8, PREC_INT16, 70, 1, 40, 24, 1, 1, 0, 0, 0, 0);
    run_layer({"matmul 70x40x24 INT8 x INT16", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_MATMUL, PREC_INT16, PREC_INT8, 1, 100, 17, 33, 1, 1, 0, 0, 0, 0);
    run_layer({"matmul 100x17x33 INT16 x INT8", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT4, 7, 70, 3, 5, 7, 1, 0, 0, 0, 0);
    run_layer({"conv 7x7 1x64 tiles INT8 x INT4", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT16, 20, 5, 8, 10, 3, 1, 1, 1, 0, 0);
    run_layer({"conv 3x3 16x4 tiles INT16 x INT16", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT16, 30, 6, 16, 8, 1, 2, 0, 0, 0, 0);
    run_layer({"conv 1x1 s2 16x4 tiles INT4 x INT16", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_DWCONV, PREC_INT4, PREC_INT4, 5, 5, 100, 100, 3, 1, 1, 1, 1, 1);
    run_layer({"depthwise 3x3 two super-tiles INT4 x INT4", suffix}, 30, 1'b0, cycles);

    // one weight word and one ring row a tile, so weight super-tiles end in quick succession
    cfg = make_layer(LAYER_DWCONV, PREC_INT16, PREC_INT16, 40, 48, 8, 8, 1, 1, 0, 0, 0, 0);
    run_layer({"depthwise 1x1 one tile a super-tile INT16 x INT16", suffix}, 20, 1'b0, cycles);

    // a patch of three rows, so the odd rows of the last two planes are absent
    cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT8, 3, 131, 24, 24, 3, 2, 0, 0, 1, 0);
    run_layer({"depthwise 3x3 s2 one row INT8 x INT8", suffix}, 20, 1'b0, cycles);

    // a patch of one row, fetched on the word port alone
    cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT4, 1, 70, 16, 16, 1, 1, 0, 0, 0, 0);
    run_layer({"depthwise 1x1 one row INT8 x INT4", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 1, 130, 20, 17, 1, 2, 0, 0, 0, 0);
    run_layer({"conv 1x1 s2 one row INT8 x INT8", suffix}, 20, 1'b0, cycles);

    cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 130, 1, 9, 20, 1, 2, 0, 0, 0, 0);
    run_layer({"conv 1x1 s2 one column INT16 x INT8", suffix}, 20, 1'b0, cycles);
  endtask

  // SEQUENCE
  initial begin
    int cycles;
    ctl_if.cfg = '0;
    ctl_if.start = 1'b0;
    ctl_if.flush = 1'b0;
    pop_q = '0;
    ring_ok_q = 1'b0;
    skip_total = 0;
    skip_wgt_total = 0;
    tiles_counted = 0;
    tiles_high_first = 0;
    super_ends = '{0, 0};
    clear_array();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (mode_w_perf || high_first_perf) begin
      longint macs;
      int     mode_a_dense;
      int     mode_w_dense;
      int     mode_w_half;
      int     auto_half;
      int     unheld_a;
      int     unheld_w;
      int     unheld_auto;
      int     merged;
      drop_chance = 2;

      // MODE W AGAINST MODE A
      if (mode_w_perf) begin
        cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 24, 24, 64, 64, 3, 1, 1, 1, 1, 1);
        macs = longint'(cfg.out_h) * cfg.out_w * cfg.out_c * cfg.in_c * 9;
        weights_dense = 1;
        policy = POLICY_MODE_A;
        run_layer("conv 3x3 24x24x64 to 64 INT8, dense, mode A", 0, 1'b1, mode_a_dense);
        policy = POLICY_MODE_W;
        run_layer("same layer in mode W", 0, 1'b1, mode_w_dense);
        weights_dense = 0;
        weights_half_zero = 1;
        run_layer("same layer in mode W, half the weight slices zero", 0, 1'b1, mode_w_half);
        weights_half_zero = 0;
        $display("PERF mode_a_dense: %0d cycles, %0.1f%% of 512 MACs a cycle", mode_a_dense,
                 100.0 * real'(macs) / (real'(mode_a_dense) * 512.0));
        $display("PERF mode_w_dense: %0d cycles, %0.1f%% of 512 MACs a cycle (target 85%%)",
                 mode_w_dense, 100.0 * real'(macs) / (real'(mode_w_dense) * 512.0));
        $display("PERF mode_w_half_zero: %0d cycles, %0.1f%% of mode A dense (target below 100%%)",
                 mode_w_half, 100.0 * real'(mode_w_half) / real'(mode_a_dense));
        if (real'(macs) < 0.85 * 512.0 * real'(mode_w_dense)) begin
          errors++;
          $error("mode W dense below 85%% of the MAC rate");
        end
        if (mode_w_half >= mode_a_dense) begin
          errors++;
          $error("mode W with half the weight slices zero not below mode A dense");
        end

        // AUTOMATIC CHOICE
        // The monitor must move the half-zero layer to mode W, and keep a layer whose weights
        // do not fit the weight buffer in mode A, where mode W is bound by the weight fetch.
        policy = POLICY_MONITOR;
        weights_half_zero = 1;
        run_layer("same layer in auto mode, half the weight slices zero", 0, 1'b1, auto_half);
        $display("PERF auto_half_zero: %0d cycles, %0.1f%% of mode A dense (target below 100%%)",
                 auto_half, 100.0 * real'(auto_half) / real'(mode_a_dense));
        if (auto_half >= mode_a_dense) begin
          errors++;
          $error("auto mode with half the weight slices zero not below mode A dense");
        end
        cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 8, 16, 128, 64, 3, 1, 1, 1, 1, 1);
        policy = POLICY_MODE_A;
        run_layer("conv 3x3 8x16x128 to 64 INT8, half the weight slices zero, mode A", 0, 1'b1,
                  unheld_a);
        policy = POLICY_MODE_W;
        run_layer("same layer in mode W, weights fetched for every tile", 0, 1'b1, unheld_w);
        policy = POLICY_MONITOR;
        run_layer("same layer in auto mode", 0, 1'b1, unheld_auto);
        weights_half_zero = 0;
        $display(
            "PERF unheld_auto: %0d cycles against %0d in mode A and %0d in mode W, %0d tiles in mode W",
            unheld_auto, unheld_a, unheld_w, count_mode_w());
        if (count_mode_w() != 0 || unheld_auto > unheld_a + 2 * int'(csr_if.monitor_threshold)) begin
          errors++;
          $error("auto mode moved a fetch-bound layer to mode W");
        end
      end

      // HIGH-FIRST AGAINST MERGED
      if (high_first_perf) begin
        cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 8, 8, 32, 32, 3, 1, 1, 1, 1, 1);
        foreach (margin_policy[m]) begin
          policy = margin_policy[m];
          foreach (margin_zero_percent[i]) begin
            run_layer($sformatf(
                      "conv 3x3 8x8x32 to 32 INT16 x INT8, %0d%% zero activations, mode %s",
                      margin_zero_percent[i],
                      m == 0 ? "A" : "W"
                      ), margin_zero_percent[i], i == 0, merged);
            run_high_first($sformatf(
                           "int16_int8_%s_zero%0d", m == 0 ? "a" : "w", margin_zero_percent[i]),
                           margin_zero_percent[i], i == 0, merged);
          end
        end

        foreach (margin_shapes[s]) begin
          cfg = make_layer(
              margin_shapes[s].kind,
              PREC_INT16,
              PREC_INT8,
              8,
              8,
              margin_shapes[s].in_c,
              64,
              1,
              1,
              0,
              0,
              0,
              0
          );
          foreach (margin_policy[m]) begin
            policy = margin_policy[m];
            foreach (margin_zero_percent[i]) begin
              run_layer($sformatf(
                        "%s 8x8 to 64 INT16 x INT8, %0d%% zero activations, mode %s",
                        margin_shapes[s].name,
                        margin_zero_percent[i],
                        m == 0 ? "A" : "W"
                        ), margin_zero_percent[i], i == 0, merged);
              run_high_first(
                  $sformatf(
                  "%s_%s_zero%0d", margin_shapes[s].name, m == 0 ? "a" : "w", margin_zero_percent[i]
                  ), margin_zero_percent[i], i == 0, merged);
            end
          end
        end
        policy = POLICY_MONITOR;
      end

      if (errors == 0 && jnp_sva_pkg::failures == 0) begin
        $display("TEST PASSED %s", run_name());
      end else begin
        $display("TEST FAILED %s: %0d errors, %0d assertion failures", run_name(), errors,
                 jnp_sva_pkg::failures);
      end
      $finish;
    end

    if (perf_mode) begin
      longint macs;
      real    utilization;
      drop_chance = 2;
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 24, 24, 64, 64, 3, 1, 1, 1, 1, 1);
      run_layer(
          sparse_mode ? "conv 3x3 24x24x64 to 64 INT8, half the activation slices zero"
                : "conv 3x3 24x24x64 to 64 INT8, dense",
          0, 1'b1, cycles);
      macs = longint'(cfg.out_h) * cfg.out_w * cfg.out_c * cfg.in_c * 9;
      utilization = real'(macs) / (real'(cycles) * 512.0);
      if (!sparse_mode) begin
        int gated;
        gate_on_report = 1;
        run_layer("same layer, each choice after the report of the previous super-tile", 0, 1'b1,
                  gated);
        gate_on_report = 0;
        $display("PERF choice_after_report: %0d cycles against %0d, %0.1f%% more", gated, cycles,
                 100.0 * real'(gated - cycles) / real'(cycles));
        policy = POLICY_MODE_W;
        run_layer("same layer in mode W", 0, 1'b1, gated);
        policy = POLICY_MONITOR;
        $display("PERF mode_w_dense: %0d cycles, %0.1f%% of 512 MACs a cycle", gated,
                 100.0 * real'(macs) / (real'(gated) * 512.0));
        order_policy = ORDER_POLICY_HIGH_FIRST;
        run_layer("same layer in high-first order", 0, 1'b1, gated);
        order_policy = ORDER_POLICY_MERGED;
        $display("PERF high_first_dense: %0d cycles, %0.1f%% of 512 MACs a cycle", gated,
                 100.0 * real'(macs) / (real'(gated) * 512.0));
        cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 24, 24, 64, 64, 1, 1, 0, 0, 0, 0);
        run_layer("conv 1x1 24x24x64 to 64 INT8, dense", 0, 1'b1, gated);
        $display("PERF conv1x1_dense: %0d cycles, %0.1f%% of 512 MACs a cycle", gated,
                 100.0 * real'(longint'(24 * 24 * 64 * 64)) / (real'(gated) * 512.0));
        gate_on_report = 1;
        run_layer("same layer, each choice after the report of the previous super-tile", 0, 1'b1,
                  gated);
        gate_on_report = 0;
        $display("PERF conv1x1_choice_after_report: %0d cycles, %0.1f%% of 512 MACs a cycle",
                 gated, 100.0 * real'(longint'(24 * 24 * 64 * 64)) / (real'(gated) * 512.0));
      end
      if (sparse_mode) begin
        $display("%0d cycles, %0.1f%% of the dense count of %0d (target at most 65%%)", cycles,
                 100.0 * real'(cycles) / real'(macs / 512), macs / 512);
        if (real'(cycles) > 0.65 * real'(macs / 512)) begin
          errors++;
          $error("sparse layer above 65%% of the dense cycle count");
        end
      end else begin
        $display("%0d cycles for %0d MACs, %0.1f%% of 512 MACs a cycle (target at least 85%%)",
                 cycles, macs, 100.0 * utilization);
        if (utilization < 0.85) begin
          errors++;
          $error("utilization below target");
        end
      end
      if (errors == 0 && jnp_sva_pkg::failures == 0) begin
        $display("TEST PASSED %s", run_name());
      end else begin
        $display("TEST FAILED %s: %0d errors, %0d assertion failures", run_name(), errors,
                 jnp_sva_pkg::failures);
      end
      $finish;
    end

    if (mode_w_run) begin
      policy = POLICY_MODE_W;
      run_layer_list(" in mode W");
      policy = POLICY_ALTERNATE;
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 10, 9, 20, 100, 3, 1, 1, 1, 1, 1);
      run_layer("conv 3x3 s1 INT8 x INT8, modes alternating", 20, 1'b0, cycles);
      cfg = make_layer(LAYER_MATMUL, PREC_INT4, PREC_INT16, 150, 1, 40, 70, 1, 1, 0, 0, 0, 0);
      run_layer("matmul 150x40x70 INT4 x INT16, modes alternating", 20, 1'b0, cycles);
      policy = POLICY_RANDOM;
      cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 17, 12, 24, 130, 3, 2, 1, 1, 1, 1);
      run_layer("conv 3x3 s2 INT16 x INT8, modes drawn", 20, 1'b0, cycles);
      cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 20, 20, 70, 70, 3, 1, 1, 0, 2, 1);
      run_layer("conv 3x3 s1 INT4 x INT4, modes drawn", 30, 1'b0, cycles);
    end else if (drop_wait_run) begin
      order_policy = ORDER_POLICY_HIGH_FIRST;
      policy = POLICY_MODE_A;

      // every tile dropped, so every tile waits and ends at its top pass
      drop_percent = 100;
      cut_at_top = 1;
      cfg =
          with_spec(make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 10, 9, 40, 20, 3, 1, 1, 1, 1, 1));
      run_layer("conv 3x3 s1 INT16 x INT8, every tile dropped late", 20, 1'b0, cycles);
      // 192 input channels give the lower passes 576 dense cycles, enough for a tile to wait
      cfg = with_spec(
          make_layer(LAYER_CONV, PREC_INT16, PREC_INT16, 5, 12, 192, 40, 1, 1, 0, 0, 0, 0));
      run_layer("conv 1x1 5x12x192 INT16 x INT16, every tile dropped late", 20, 1'b0, cycles);
      // 64 input channels keep the weights out of the weight buffer, whose replayed passes never wait
      policy = POLICY_MODE_W;
      cfg =
          with_spec(make_layer(LAYER_CONV, PREC_INT8, PREC_INT16, 9, 9, 64, 40, 3, 1, 1, 1, 1, 1));
      run_layer("conv 3x3 s1 INT8 x INT16 in mode W, every tile dropped late", 20, 1'b0, cycles);
      $display("%0d dropped groups of PE 0 ended at their top pass", top_cuts);
      if (top_cuts == 0) begin
        errors++;
        $error("no dropped tile ended at its top pass");
      end
      cut_at_top   = 0;

      // drops drawn, so some waits end in full lower passes
      drop_percent = 60;
      run_drop_layers(1'b1);
      if (waits_seen == 0) begin
        errors++;
        $error("no walker waited for a decision");
      end

      // without speculation nothing waits
      waits_seen = 0;
      order_policy = ORDER_POLICY_HIGH_FIRST;
      policy = POLICY_MODE_A;
      cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 10, 9, 40, 20, 3, 1, 1, 1, 1, 1);
      run_layer("conv 3x3 s1 INT16 x INT8 without speculation, tiles dropped late", 20, 1'b0,
                cycles);
      if (waits_seen != 0) begin
        errors++;
        $error("%0d waits in a layer without speculation", waits_seen);
      end

      cfg =
          with_spec(make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 10, 9, 40, 20, 3, 1, 1, 1, 1, 1));
      flush_in_wait();
      run_layer("conv 3x3 s1 INT16 x INT8 after a flush in a wait", 20, 1'b0, cycles);
    end else if (drop_run) begin
      order_policy = ORDER_POLICY_HIGH_FIRST;
      policy = POLICY_MODE_A;
      cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 10, 9, 40, 20, 3, 1, 1, 1, 1, 1);
      run_layer("conv 3x3 s1 INT16 x INT8, tiles dropped", 20, 1'b0, cycles);
      policy = POLICY_MODE_W;
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT16, 9, 9, 24, 40, 3, 1, 1, 1, 1, 1);
      run_layer("conv 3x3 s1 INT8 x INT16 in mode W, tiles dropped", 20, 1'b0, cycles);
      cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT8, 8, 8, 40, 70, 3, 1, 1, 1, 1, 1);
      run_layer("conv 3x3 s1 INT4 x INT8 in mode W, tiles dropped", 20, 1'b0, cycles);
      run_drop_layers(1'b0);
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT16, 20, 20, 40, 70, 3, 1, 1, 0, 2, 1);
      run_layer("conv 3x3 s1 INT8 x INT16, modes and orders drawn, tiles dropped", 30, 1'b0,
                cycles);
      $display("%0d tiles ended early", cuts_seen);
      if (cuts_seen == 0) begin
        errors++;
        $error("no dropped tile was ended early");
      end
    end else if (grant_stall_run) begin
      run_grant_stall();
      policy = POLICY_MONITOR;
    end else if (high_first_run) begin
      order_policy = ORDER_POLICY_HIGH_FIRST;
      run_layer_list(" in high-first order");
      policy = POLICY_MODE_W;
      run_layer_list(" in mode W and high-first order");
      policy = POLICY_RANDOM;
      order_policy = ORDER_POLICY_RANDOM;
      cfg = make_layer(LAYER_CONV, PREC_INT16, PREC_INT8, 17, 12, 24, 130, 3, 2, 1, 1, 1, 1);
      run_layer("conv 3x3 s2 INT16 x INT8, modes and orders drawn", 20, 1'b0, cycles);
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT16, 20, 20, 40, 70, 3, 1, 1, 0, 2, 1);
      run_layer("conv 3x3 s1 INT8 x INT16, modes and orders drawn", 30, 1'b0, cycles);
    end else begin
      run_layer_list("");
    end

    // flush early and in the middle of a layer, each time followed by a clean layer
    foreach (flush_points[i]) begin
      cfg = make_layer(LAYER_CONV, PREC_INT8, PREC_INT8, 10, 9, 20, 20, 3, 1, 1, 1, 1, 1);
      flush_layer(flush_points[i]);
      run_layer($sformatf("conv 3x3 s1 INT8 x INT8 after a flush at cycle %0d", flush_points[i]),
                20, 1'b0, cycles);
    end

    // the same with a depthwise patch split over both ports
    foreach (flush_points[i]) begin
      cfg = make_layer(LAYER_DWCONV, PREC_INT8, PREC_INT8, 12, 12, 40, 40, 3, 1, 1, 1, 1, 1);
      flush_layer(flush_points[i]);
      run_layer($sformatf("depthwise 3x3 s1 INT8 after a flush at cycle %0d", flush_points[i]), 20,
                1'b0, cycles);
    end

    // and with INT4 x INT4 weight groups split over both ports
    begin
      policy_e saved_policy;
      order_policy_e saved_order;
      saved_policy = policy;
      saved_order = order_policy;
      policy = POLICY_MODE_A;
      order_policy = ORDER_POLICY_MERGED;
      foreach (flush_points[i]) begin
        cfg = make_layer(LAYER_CONV, PREC_INT4, PREC_INT4, 8, 16, 64, 64, 3, 1, 1, 1, 1, 1);
        flush_layer(flush_points[i]);
        run_layer($sformatf(
                  "conv 3x3 s1 INT4 x INT4 in mode A after a flush at cycle %0d", flush_points[i]),
                  50, 1'b0, cycles);
      end
      policy = saved_policy;
      order_policy = saved_order;
    end

    if (errors == 0 && jnp_sva_pkg::failures == 0) begin
      $display("TEST PASSED %s", run_name());
    end else begin
      $display("TEST FAILED %s: %0d errors, %0d assertion failures", run_name(), errors,
               jnp_sva_pkg::failures);
    end
    $finish;
  end

endmodule
