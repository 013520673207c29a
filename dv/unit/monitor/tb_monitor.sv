// Sparsity monitor testbench: skip-mode and slice-order choice against a model of the rule.
module tb_monitor;
  import jnp_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CHOICE_WAIT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  jnp_ctl_if ctl_if ();
  jnp_csr_if csr_if ();
  jnp_slice_if row_if ();  // broadcast operand
  jnp_slice_if word_if ();  // streamed operand
  jnp_choice_if choice_if ();
  jnp_stats_if stats_if ();

  jnp_monitor u_monitor (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl_if.monitor),
      .csr     (csr_if.monitor),
      .row_mon (row_if.mon),
      .word_mon(word_if.mon),
      .choice  (choice_if.monitor),
      .stats   (stats_if.monitor)
  );

  typedef struct {
    bit mode_w;
    bit high_first;
  } choice_t;

  typedef struct {
    longint act_words;
    longint act_zeros;
    longint wgt_words;
    longint wgt_zeros;
  } tally_t;

  string  test_name;
  string  scenario;
  int     errors = 0;
  int     cycle = 0;
  int     seed;
  int     layers;
  int     word_scale;  // multiplies the words of every super-tile
  int     reports_seen = 0;
  int     choices_checked = 0;
  int     switches = 0;
  int     high_first_seen = 0;
  longint report_act                                              [$];
  longint report_wgt                                              [$];

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES * word_scale) begin
      $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && stats_if.monitor_report) begin
      report_act.push_back(longint'(stats_if.monitor_estimate_a));
      report_wgt.push_back(longint'(stats_if.monitor_estimate_w));
      reports_seen++;
    end
  end

  // MODEL
  function automatic longint estimate(input longint dense, input longint words,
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

  function automatic int elems_log2(input prec_e prec);
    return prec == PREC_INT4 ? 5 : prec == PREC_INT8 ? 4 : 3;
  endfunction

  // 32 x T x B x K, or T x K x 32/E for depthwise layers, for the C channels of a super-tile.
  function automatic longint dense_cycles(input layer_t cfg, input int channels);
    int act_log2;
    int wgt_log2;
    int group_log2;
    longint tiles;
    longint blocks;
    longint taps;
    act_log2 = elems_log2(cfg.act_prec);
    wgt_log2 = elems_log2(cfg.wgt_prec);
    taps = longint'(cfg.kernel_h) * longint'(cfg.kernel_w);
    if (cfg.layer_type == LAYER_DWCONV) begin
      group_log2 = act_log2 < wgt_log2 ? act_log2 : wgt_log2;
      tiles = (channels + (1 << group_log2) - 1) >> group_log2;
      return tiles * taps * (32 >> group_log2);
    end
    tiles  = (channels + (1 << wgt_log2) - 1) >> wgt_log2;
    blocks = (longint'(cfg.in_c) + (1 << act_log2) - 1) >> act_log2;
    return 32 * tiles * blocks * taps;
  endfunction

  function automatic bit depthwise(input layer_t cfg);
    return cfg.layer_type == LAYER_DWCONV;
  endfunction

  function automatic bit multi_slice(input layer_t cfg, input bit mode_w);
    return (mode_w ? cfg.wgt_prec : cfg.act_prec) != PREC_INT4;
  endfunction

  function automatic bit waits(input layer_t cfg);
    return !depthwise(cfg) &&
        (cfg.skip_mode == SKIP_AUTO || (cfg.slice_order == ORDER_AUTO && cfg.spec_en));
  endfunction

  function automatic choice_t fixed_choice(input layer_t cfg);
    choice_t result;
    result.mode_w = !depthwise(cfg) && cfg.skip_mode == SKIP_WGT;
    result.high_first = !depthwise(cfg) && cfg.slice_order == ORDER_HIGH_FIRST &&
        multi_slice(cfg, result.mode_w);
    return result;
  endfunction

  // Mode W is compared at no less than the cycles its fetches take: twice the dense count
  // when every tile fetches the weights, as forced high-first order does, and max(E_a, E_w)/32 of it when they are held and
  // the last super-tile ran in mode W. After mode A the held weights, E_a/32 of the dense
  // count, are fetched while the last mode A tile runs (E_w/64 of it), the first mode W tile
  // waits for the rest, and the other tiles run as estimated.
  function automatic longint compared_w(input layer_t cfg, input bit after_mode_w,
                                        input longint estimate_w, input longint dense);
    int     act_log2;
    int     wgt_log2;
    longint weight_words;
    longint floor_w;
    longint switched;
    longint fetch_left;
    longint first_tile;
    act_log2 = elems_log2(cfg.act_prec);
    wgt_log2 = elems_log2(cfg.wgt_prec);
    weight_words = (longint'(cfg.in_c) + (1 << wgt_log2) - 1) >> wgt_log2;
    if (64 * weight_words * longint'(cfg.kernel_h) * longint'(cfg.kernel_w) > 4096
        || cfg.slice_order == ORDER_HIGH_FIRST && multi_slice(
            cfg, 1'b1
        )) begin
      return 2 * dense > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : 2 * dense;
    end
    if (after_mode_w) begin
      floor_w = dense >> (5 - (act_log2 > wgt_log2 ? act_log2 : wgt_log2));
      return estimate_w > floor_w ? estimate_w : floor_w;
    end
    fetch_left = (dense >> (5 - act_log2)) > (dense >> (6 - wgt_log2)) ?
        (dense >> (5 - act_log2)) - (dense >> (6 - wgt_log2)) : 0;
    first_tile = fetch_left > (estimate_w >> (6 - act_log2)) ? fetch_left
        : estimate_w >> (6 - act_log2);
    switched = estimate_w - (estimate_w >> (6 - act_log2)) + first_tile;
    return switched > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : switched;
  endfunction

  function automatic choice_t next_choice(
      input layer_t cfg, input choice_t current, input longint estimate_a, input longint estimate_w,
      input longint dense, input int margin, input int threshold);
    choice_t result;
    longint  merged;
    longint  compared;
    result   = fixed_choice(cfg);
    compared = compared_w(cfg, current.mode_w, estimate_w, dense);
    if (!depthwise(cfg) && cfg.skip_mode == SKIP_AUTO) begin
      if (!current.mode_w) begin
        result.mode_w = compared < estimate_a && estimate_a - compared >= threshold;
      end else begin
        result.mode_w = !(estimate_a < compared && compared - estimate_a >= threshold);
      end
    end
    merged = result.mode_w ? estimate_w : estimate_a;
    result.high_first = !depthwise(cfg) && multi_slice(cfg, result.mode_w) &&
        (cfg.slice_order == ORDER_HIGH_FIRST ||
         (cfg.slice_order == ORDER_AUTO && cfg.spec_en && !result.mode_w &&
          dense / 2 <= merged + (merged * margin) / 64));
    return result;
  endfunction

  // STREAMS
  // In mode W the weights take the word port and the activations the row port. A high-first
  // super-tile sends its words once per slice position of the streamed operand, top first, and
  // only the first pass is counted. The last word of the last pass ends the super-tile.
  task automatic send_word(input bit on_word_port, input bit weights, input int zero_pct,
                           input bit high_first, input int position, input bit super_end,
                           output int zeros);
    logic       [LANES-1:0] zero_map;
    word_meta_t             meta;
    zeros = 0;
    for (int i = 0; i < LANES; i++) begin
      zero_map[i] = $urandom_range(99) < zero_pct;
      zeros += zero_map[i];
    end
    meta = '0;
    meta.operand = weights;
    meta.last = $urandom_range(3) == 0;
    meta.tag = 8'($urandom);
    meta.high_first = high_first;
    meta.position = 2'(position);
    meta.super_end = super_end;
    if (on_word_port) begin
      word_if.valid <= 1'b1;
      word_if.ready <= 1'b1;
      word_if.word.zero_map <= zero_map;
      word_if.meta <= meta;
    end else begin
      row_if.valid <= 1'b1;
      row_if.ready <= 1'b1;
      row_if.word.zero_map <= zero_map;
      row_if.meta <= meta;
    end
    @(posedge clk);
    if ($urandom_range(3) == 0) begin
      idle_port(on_word_port);
      @(posedge clk);
    end
  endtask

  // Valid falls only where no word follows in the same cycle, because Verilator 5.052 keeps the
  // first of two nonblocking writes to one variable in a time step.
  task automatic idle_port(input bit on_word_port);
    if (on_word_port) word_if.valid <= 1'b0;
    else row_if.valid <= 1'b0;
  endtask

  task automatic stream(input bit weights, input choice_t mode, input int passes, input int tiles,
                        input int zero_pct, output longint words, output longint zeros);
    int count;
    int word_zeros;
    bit on_word_port;
    on_word_port = weights == mode.mode_w;
    words = 0;
    zeros = 0;
    count = word_scale * tiles * (weights ? $urandom_range(12, 48) : $urandom_range(24, 64));
    for (int pass = passes - 1; pass >= 0; pass--) begin
      for (int w = 0; w < count; w++) begin
        send_word(on_word_port, weights, zero_pct, mode.high_first, pass,
                  pass == 0 && w == count - 1, word_zeros);
        if (pass == passes - 1) begin
          words++;
          zeros += word_zeros;
        end
      end
    end
    idle_port(on_word_port);
  endtask

  // LAYER
  task automatic wait_choice(output choice_t seen);
    int waited;
    waited = 0;
    while (!choice_if.valid) begin
      @(posedge clk);
      waited++;
      if (waited > CHOICE_WAIT) $fatal(1, "%s: no choice after %0d cycles", test_name, waited);
    end
    seen.mode_w = choice_if.mode_w;
    seen.high_first = choice_if.high_first;
  endtask

  task automatic run_layer(input layer_t cfg, input int pixel_blocks, input int flush_at);
    int      group;
    int      chunks;
    int      supers;
    int      chunk_tiles;
    int      margin;
    int      threshold;
    int      reports_before;
    choice_t expected;
    choice_t seen;
    tally_t  tally;

    group = depthwise(cfg) ? 1 << (elems_log2(cfg.act_prec) < elems_log2(cfg.wgt_prec) ?
                                   elems_log2(cfg.act_prec) : elems_log2(cfg.wgt_prec)) :
        1 << elems_log2(cfg.wgt_prec);
    chunks = (cfg.out_c + 63) / 64;
    supers = pixel_blocks * chunks;
    margin = csr_if.monitor_margin;
    threshold = csr_if.monitor_threshold;

    ctl_if.cfg <= cfg;
    @(posedge clk);
    ctl_if.start <= 1'b1;
    @(posedge clk);
    ctl_if.start <= 1'b0;
    repeat (2) @(posedge clk);
    report_act.delete();
    report_wgt.delete();
    reports_before = reports_seen;
    expected = fixed_choice(cfg);

    for (int s = 0; s < supers; s++) begin
      int chunk_c;
      int passes;
      int act_pct;
      int wgt_pct;
      longint dense;
      longint estimate_a;
      longint estimate_w;

      wait_choice(seen);
      if (seen != expected) begin
        $error("%s: super-tile %0d choice W %0d HF %0d, expected W %0d HF %0d", test_name, s,
               seen.mode_w, seen.high_first, expected.mode_w, expected.high_first);
        errors++;
      end
      choices_checked++;
      high_first_seen += seen.high_first;
      choice_if.ready <= 1'b1;
      choice_if.super_tile_end <= $urandom_range(1) == 0;
      @(posedge clk);
      choice_if.ready <= 1'b0;
      if (!choice_if.super_tile_end) begin
        repeat ($urandom_range(3)) @(posedge clk);
        choice_if.super_tile_end <= 1'b1;
        @(posedge clk);
      end
      choice_if.super_tile_end <= 1'b0;
      #1;
      if (waits(cfg) && choice_if.valid) begin
        $error("%s: choice after super-tile %0d offered before its report", test_name, s);
        errors++;
      end

      chunk_c = (s % chunks) * 64;
      chunk_tiles = ((cfg.out_c - chunk_c < 64 ? cfg.out_c - chunk_c : 64) + group - 1) / group;
      act_pct = $urandom_range(5, 95);
      wgt_pct = $urandom_range(5, 95);
      passes = seen.high_first ? 1 << (5 - elems_log2(seen.mode_w ? cfg.wgt_prec : cfg.act_prec)) :
          1;
      fork
        stream(1'b0, seen, passes, chunk_tiles, act_pct, tally.act_words, tally.act_zeros);
        stream(1'b1, seen, passes, chunk_tiles, wgt_pct, tally.wgt_words, tally.wgt_zeros);
      join

      if (s == flush_at) begin
        repeat ($urandom_range(60)) @(posedge clk);
        ctl_if.flush <= 1'b1;
        repeat (3) @(posedge clk);
        if (choice_if.valid) begin
          $error("%s: choice valid during flush", test_name);
          errors++;
        end
        while (!ctl_if.monitor_idle) @(posedge clk);
        ctl_if.flush <= 1'b0;
        @(posedge clk);
        return;
      end

      dense = dense_cycles(cfg, cfg.out_c - chunk_c < 64 ? cfg.out_c - chunk_c : 64);
      estimate_a = estimate(dense, tally.act_words, tally.act_zeros);
      estimate_w = estimate(dense, tally.wgt_words, tally.wgt_zeros);
      while (reports_seen < reports_before + s + 1) @(posedge clk);
      @(posedge clk);
      if (report_act[s] != estimate_a || report_wgt[s] != estimate_w) begin
        $error("%s: super-tile %0d estimates %0d %0d, expected %0d %0d", test_name, s,
               report_act[s], report_wgt[s], estimate_a, estimate_w);
        errors++;
      end
      begin
        choice_t next;
        next = next_choice(cfg, seen, estimate_a, estimate_w, dense, margin, threshold);
        switches += next.mode_w != seen.mode_w;
        expected = next;
      end
    end

    while (!ctl_if.monitor_idle) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic layer_t random_layer();
    layer_t cfg;
    cfg = '0;
    cfg.layer_type = $urandom_range(4) == 0 ? LAYER_DWCONV : LAYER_CONV;
    cfg.act_prec = prec_e'($urandom_range(2));
    cfg.wgt_prec = prec_e'($urandom_range(2));
    cfg.skip_mode = skip_mode_e'($urandom_range(2));
    cfg.slice_order = slice_order_e'($urandom_range(2));
    if (scenario == "auto") begin
      cfg.skip_mode   = SKIP_AUTO;
      cfg.slice_order = $urandom_range(1) ? ORDER_AUTO : ORDER_MERGED;
      if (cfg.layer_type == LAYER_DWCONV) cfg.layer_type = LAYER_CONV;
    end
    cfg.spec_en = $urandom_range(3) != 0;
    cfg.out_c = DIM_W'($urandom_range(1, 200));
    cfg.in_c = DIM_W'($urandom_range(1, 300));
    cfg.kernel_h = 4'($urandom_range(1, 7));
    cfg.kernel_w = 4'($urandom_range(1, 7));
    return cfg;
  endfunction

  initial begin
    if (!$value$plusargs("name=%s", test_name)) test_name = "monitor";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("layers=%d", layers)) layers = 24;
    if (!$value$plusargs("word_scale=%d", word_scale)) word_scale = 1;
    void'($urandom(seed));

    ctl_if.cfg = '0;
    ctl_if.start = 1'b0;
    ctl_if.flush = 1'b0;
    csr_if.monitor_margin = 8'd8;
    csr_if.monitor_threshold = 16'd64;
    word_if.valid = 1'b0;
    word_if.ready = 1'b0;
    word_if.word = '0;
    word_if.meta = '0;
    row_if.valid = 1'b0;
    row_if.ready = 1'b0;
    row_if.word = '0;
    row_if.meta = '0;
    choice_if.ready = 1'b0;
    choice_if.super_tile_end = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int l = 0; l < layers; l++) begin
      case ($urandom_range(
          3
      ))
        0: csr_if.monitor_margin <= 8'd0;
        1: csr_if.monitor_margin <= 8'd8;
        2: csr_if.monitor_margin <= 8'd64;
        default: csr_if.monitor_margin <= 8'($urandom_range(255));
      endcase
      csr_if.monitor_threshold <= $urandom_range(1) ? 16'd0 : 16'($urandom_range(600));
      @(posedge clk);
      run_layer(random_layer(), $urandom_range(1, 3), scenario == "flush" && $urandom_range(1
                ) ? $urandom_range(2) : -1);
    end

    $display("%0d choices checked, %0d mode switches, %0d high-first, %0d reports, %0d cycles",
             choices_checked, switches, high_first_seen, reports_seen, cycle);
    if (scenario == "auto" && (switches == 0 || high_first_seen == 0)) begin
      $error("%s: the automatic rule never switched mode or chose high-first order", test_name);
      errors++;
    end
    errors += jnp_sva_pkg::failures;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
