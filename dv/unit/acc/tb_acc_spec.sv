// Speculation decision testbench: partials, sums, bias windows and pooling against the drop rule.
module tb_acc_spec;
  import jnp_pkg::*;
  import jnp_acc_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam longint WRAP_LIMIT = 64'sd2147483648;
  localparam int CHANNELS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic                       flush;
  logic                       start;
  layer_t                     cfg;
  logic                       mag_valid;
  logic        [        31:0] mag_value;
  logic                       mag_last;
  logic                       mag_ready;
  logic                       tile_push;
  tile_t                      push_tile;
  logic                       req_valid;
  logic                       req_ready;
  logic        [   DIM_W-7:0] req_window;
  logic                       fwd_valid;
  logic        [   DIM_W-1:0] fwd_channel;
  logic signed [        31:0] fwd_bias;
  logic                       fwd_mult_positive;
  logic                       fwd_last;
  logic                       beat_take;
  drain_beat_t                beat;
  tile_t                      tile;
  logic        [PIXELS_W-1:0] pixel_mask;
  logic                       beat_hold;
  logic                       drop_valid;
  logic        [  NUM_PE-1:0] drop;
  logic                       tile_dropped;
  logic        [         6:0] dropped;

  jnp_acc_spec u_spec (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .start            (start),
      .cfg              (cfg),
      .mag_valid        (mag_valid),
      .mag_value        (mag_value),
      .mag_last         (mag_last),
      .mag_ready        (mag_ready),
      .tile_push        (tile_push),
      .push_tile        (push_tile),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_window       (req_window),
      .fwd_valid        (fwd_valid),
      .fwd_channel      (fwd_channel),
      .fwd_bias         (fwd_bias),
      .fwd_mult_positive(fwd_mult_positive),
      .fwd_last         (fwd_last),
      .beat_take        (beat_take),
      .beat             (beat),
      .tile             (tile),
      .pixel_mask       (pixel_mask),
      .beat_hold        (beat_hold),
      .drop_valid       (drop_valid),
      .drop             (drop),
      .tile_dropped     (tile_dropped),
      .dropped          (dropped)
  );

  // TILES
  class spec_tile;
    bit                  mode_w;
    int                  c0;
    int                  channels;
    int                  pixels;
    int                  y0;
    int                  x0;
    int                  width_log2;
    logic   [NUM_PE-1:0] active;
    logic   [      31:0] mask;
    longint              sums       [32];
    longint              partials   [64] [32];
    bit                  sums_sent;
    logic   [NUM_PE-1:0] want;
    logic   [NUM_PE-1:0] holds;

    function tile_t descriptor();
      tile_t value;
      value            = '0;
      value.mode_w     = mode_w;
      value.high_first = 1'b1;
      value.y0         = DIM_W'(y0);
      value.x0         = DIM_W'(x0);
      value.width_log2 = 3'(width_log2);
      value.c0         = DIM_W'(c0);
      value.channels   = 7'(mode_w ? 64 : channels);
      value.pixels     = 7'(mode_w ? pixels : 64);
      value.pe_active  = active;
      return value;
    endfunction
  endclass

  // REFERENCE STATE
  // The bench keeps the layer's bias and multiplier sign per channel, answers the unit's window
  // requests from them, and computes the rule in 64-bit integers from its definitions.
  longint              bias_of                                               [CHANNELS];
  bit                  positive_of                                           [CHANNELS];
  string               test_name;
  string               scenario;
  int                  errors = 0;
  int                  cycle = 0;
  int                  tiles_checked = 0;
  int                  drops_seen = 0;
  int                  drops_total = 0;
  int                  whole_tiles = 0;
  int                  requests = 0;
  int                  pool_drops = 0;
  int                  response_delay_max = 4;
  bit                  hold_forbidden = 0;
  bit                  hold_checked = 0;  // sums are in and no beat may wait
  logic   [NUM_PE-1:0] expected_drop                                         [       $];
  bit                  expected_whole                                        [       $];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Counts every decision, and the count must match the vector.
  always @(posedge clk) begin
    if (rst_n) begin
      drops_total <= drops_total + int'(dropped);
      if (drop_valid) begin
        logic [NUM_PE-1:0] want;
        bit whole;
        tiles_checked <= tiles_checked + 1;
        if (expected_drop.size() == 0) begin
          $display("ERROR: decision without a tile, drop %h", drop);
          errors++;
        end else begin
          want  = expected_drop.pop_front();
          whole = expected_whole.pop_front();
          if (drop !== want || int'(dropped) != $countones(want) || tile_dropped !== whole) begin
            $display("ERROR: tile %0d drop %h (%0d) whole %0d expected %h (%0d) whole %0d",
                     tiles_checked, drop, dropped, tile_dropped, want, $countones(want), whole);
            errors++;
          end
          drops_seen  <= drops_seen + $countones(want);
          whole_tiles <= whole_tiles + int'(whole);
        end
      end else if (dropped != 0 || tile_dropped) begin
        $display("ERROR: GROUPS_DROPPED input %0d or tile_dropped without a decision", dropped);
        errors++;
      end
      if (hold_checked && beat_hold) begin
        $display("ERROR: a beat of a layer without speculation was held");
        errors++;
      end
    end
  end

  // POST-PROCESSOR
  // Requests are accepted after a random wait and answered after a delay, one channel a cycle
  // up to OUT_C, with last on the final channel.
  int window_queue[$];

  initial begin
    req_ready = 1'b0;
    forever begin
      @(negedge clk);
      req_ready = $urandom_range(0, 2) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      window_queue.push_back(int'(req_window));
      requests <= requests + 1;
      if (!cfg.spec_en) begin
        $display("ERROR: window %0d requested in a layer without speculation", req_window);
        errors++;
      end
    end
  end

  initial begin
    fwd_valid = 1'b0;
    fwd_channel = '0;
    fwd_bias = '0;
    fwd_mult_positive = 1'b0;
    fwd_last = 1'b0;
    forever begin
      @(negedge clk);
      if (window_queue.size() != 0) begin
        int window;
        int last;
        window = window_queue.pop_front();
        repeat ($urandom_range(0, response_delay_max)) @(negedge clk);
        last = window * 64 + 63;
        if (last >= int'(cfg.out_c)) last = int'(cfg.out_c) - 1;
        for (int c = window * 64; c <= last; c++) begin
          fwd_valid = 1'b1;
          fwd_channel = DIM_W'(c);
          fwd_bias = 32'(bias_of[c]);
          fwd_mult_positive = positive_of[c];
          fwd_last = c == last;
          @(negedge clk);
        end
        fwd_valid = 1'b0;
        fwd_last  = 1'b0;
      end
    end
  end

  // STIMULUS HELPERS
  task automatic idle_inputs();
    flush = 1'b0;
    start = 1'b0;
    mag_valid = 1'b0;
    mag_value = '0;
    mag_last = 1'b0;
    tile_push = 1'b0;
    push_tile = '0;
    beat_take = 1'b0;
    beat = '0;
    tile = '0;
    pixel_mask = '0;
  endtask

  // Sets a conv layer with speculation on and ReLU or max pooling, then starts it.
  task automatic set_layer(input prec_e act_prec, input prec_e wgt_prec, input bit relu,
                           input bit bias_en, input int out_c, input bit pool = 0,
                           input int out_h = 64, input int out_w = 64, input int pool_size = 2,
                           input int pool_stride = 2);
    /*verilator no_inline_task*/
    cfg = '0;
    cfg.layer_type = LAYER_CONV;
    cfg.act_prec = act_prec;
    cfg.wgt_prec = wgt_prec;
    cfg.out_prec = PREC_INT8;
    cfg.spec_en = 1'b1;
    cfg.relu_en = relu;
    cfg.bias_en = bias_en;
    cfg.out_c = DIM_W'(out_c);
    cfg.out_h = DIM_W'(out_h);
    cfg.out_w = DIM_W'(out_w);
    cfg.pool_mode = pool ? POOL_MAX : POOL_NONE;
    cfg.pool_size = 2'(pool_size);
    cfg.pool_stride = 2'(pool_stride);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic send_sums(input longint sums[32], input int count);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      mag_valid = 1'b1;
      mag_value = 32'(sums[i]);
      mag_last  = i == count - 1;
      while (!mag_ready) @(negedge clk);
    end
    @(negedge clk);
    mag_valid = 1'b0;
    mag_last  = 1'b0;
  endtask

  task automatic send_beat(input drain_beat_t value);
    /*verilator no_inline_task*/
    @(negedge clk);
    beat = value;
    beat_take = 1'b1;
    while (beat_hold) begin
      beat_take = 1'b0;
      @(negedge clk);
      beat_take = 1'b1;
    end
    @(negedge clk);
    beat_take = 1'b0;
  endtask

  task automatic push(input spec_tile t);
    /*verilator no_inline_task*/
    @(negedge clk);
    tile_push = 1'b1;
    push_tile = t.descriptor();
    @(negedge clk);
    tile_push = 1'b0;
  endtask

  // REFERENCE RULE
  function automatic bit layer_allows(input spec_tile t);
    prec_e streamed;
    streamed = t.mode_w ? cfg.wgt_prec : cfg.act_prec;
    return cfg.spec_en && !cfg.table_en && (cfg.relu_en || cfg.pool_mode == POOL_MAX) &&
        streamed != PREC_INT4;
  endfunction

  function automatic int lane_of(input spec_tile t, input int y, input int x);
    int row;
    int col;
    row = y - t.y0;
    col = x - t.x0;
    if (row < 0 || col < 0 || col >= (1 << t.width_log2)) return -1;
    if (row * (1 << t.width_log2) + col >= t.pixels) return -1;
    return row * (1 << t.width_log2) + col;
  endfunction

  // Output i of a group under max pooling: qualified, and in no window or dominated inside every
  // window.
  function automatic bit pooled(input spec_tile t, input int p, input int i, input bit qual[32],
                                input longint low[32], input longint high[32]);
    int index;
    int y;
    int x;
    int size;
    int step;
    int pooled_h;
    int pooled_w;
    size = int'(cfg.pool_size);
    step = int'(cfg.pool_stride);
    pooled_h = int'(cfg.out_h) >= size ? (int'(cfg.out_h) - size) / step + 1 : 0;
    pooled_w = int'(cfg.out_w) >= size ? (int'(cfg.out_w) - size) / step + 1 : 0;
    if (!qual[i]) return 0;
    index = t.mode_w ? i : p;
    y = t.y0 + (index >> t.width_log2);
    x = t.x0 + index % (1 << t.width_log2);
    for (int py = 0; py < pooled_h; py++) begin
      for (int px = 0; px < pooled_w; px++) begin
        bit enclosed;
        bit dominated;
        if (y < py * step || y >= py * step + size || x < px * step || x >= px * step + size)
          continue;
        enclosed  = 1;
        dominated = 0;
        for (int wy = py * step; wy < py * step + size; wy++) begin
          for (int wx = px * step; wx < px * step + size; wx++) begin
            int j;
            if (!t.mode_w) begin
              if (wy != y || wx != x) enclosed = 0;
              continue;
            end
            j = lane_of(t, wy, wx);
            if (j < 0) enclosed = 0;
            else if (j != i && qual[j] && low[j] >= high[i]) dominated = 1;
          end
        end
        if (!enclosed || !dominated) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void judge(input spec_tile t);
    int bits;
    int group;
    bit allows;
    longint factor;
    bits = t.mode_w ? 4 << cfg.wgt_prec : 4 << cfg.act_prec;
    group = t.mode_w ? t.pixels : t.channels;
    allows = layer_allows(t);
    factor = 8 * ((64'sd1 << (bits - 4)) - 1) / 15;
    t.want = '0;
    t.holds = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      bit     valid[32];
      bit     qual [32];
      bit     relu [32];
      longint low  [32];
      longint high [32];
      bit     all;
      bit     any;
      for (int i = 0; i < 32; i++) begin
        int channel;
        longint bias;
        longint remaining;
        longint worst;
        channel  = t.mode_w ? t.c0 + p : t.c0 + i;
        valid[i] = i < group && channel < int'(cfg.out_c) && (!t.mode_w || t.mask[i]);
        qual[i]  = 0;
        relu[i]  = 0;
        low[i]   = 0;
        high[i]  = 0;
        if (!valid[i]) continue;
        bias = cfg.bias_en ? bias_of[channel] : 0;
        remaining = factor * t.sums[i];
        worst = (64'sd1 << (bits - 1)) * t.sums[i] + (bias < 0 ? -bias : bias);
        qual[i] = positive_of[channel] && worst < WRAP_LIMIT;
        relu[i] = cfg.relu_en && qual[i] && t.partials[p][i] + bias + remaining <= 0;
        low[i] = t.partials[p][i] - remaining;
        high[i] = t.partials[p][i] + remaining;
      end
      all = 1;
      any = 0;
      for (int i = 0; i < 32; i++) begin
        if (!valid[i]) continue;
        any = 1;
        if (relu[i]) continue;
        if (cfg.pool_mode == POOL_MAX && pooled(t, p, i, qual, low, high)) continue;
        all = 0;
      end
      t.holds[p] = t.active[p] && any;
      t.want[p]  = allows && t.active[p] && any && all;
    end
  endfunction

  // Sums, the top round and the lower round of one tile already pushed. The sums may come after
  // the first top-pass beat, which must then wait.
  task automatic drain(input spec_tile t);
    /*verilator no_inline_task*/
    int group;
    bit interleave;
    drain_beat_t value;
    group = t.mode_w ? t.pixels : t.channels;
    judge(t);
    expected_drop.push_back(t.want);
    expected_whole.push_back(t.want != '0 && (t.holds & ~t.want) == '0);
    if (cfg.pool_mode == POOL_MAX) pool_drops += $countones(t.want);
    tile = t.descriptor();
    pixel_mask = t.mask;
    if (!t.sums_sent)
      fork
        begin
          repeat ($urandom_range(0, 40)) @(negedge clk);
          send_sums(t.sums, group);
        end
      join_none
    // The beats of a PE's group may be split by the drains of other PEs. Every first beat of a
    // round may come before every second beat.
    interleave   = group > 16 && $urandom_range(0, 1);
    hold_checked = hold_forbidden && t.sums_sent;
    for (int round = 0; round < 2; round++) begin
      for (int step = 0; step < (group > 16 ? 2 : 1) * NUM_PE; step++) begin
        int p;
        int upper;
        p = interleave ? step % NUM_PE : step / (group > 16 ? 2 : 1);
        upper = interleave ? step / NUM_PE : step % (group > 16 ? 2 : 1);
        begin
          value = '0;
          value.pe = PE_IDX_W'(p);
          value.upper = upper[0];
          for (int j = 0; j < DRAIN_LANES; j++) value.values[j] = 32'(t.partials[p][16*upper+j]);
          value.pe_last   = upper == (group > 16 ? 1 : 0);
          value.top_pass  = round == 0;
          value.tile_last = step == (group > 16 ? 2 : 1) * NUM_PE - 1;
          send_beat(value);
        end
      end
    end
    hold_checked = 0;
    wait fork;
  endtask

  // Pushes the tiles up to ahead at a time and drains them in order.
  task automatic run_tiles(input spec_tile tiles[$], input int ahead);
    /*verilator no_inline_task*/
    int pushed;
    pushed = 0;
    for (int t = 0; t < tiles.size(); t++) begin
      while (pushed < tiles.size() && pushed < t + ahead) begin
        push(tiles[pushed]);
        pushed++;
      end
      drain(tiles[t]);
    end
  endtask

  task automatic run_one(input spec_tile t);
    spec_tile tiles[$];
    tiles.push_back(t);
    run_tiles(tiles, 1);
  endtask

  function automatic spec_tile new_tile(input bit mode_w, input int c0);
    spec_tile t;
    t = new();
    t.mode_w = mode_w;
    t.c0 = c0;
    t.channels = 32 >> cfg.wgt_prec;
    t.pixels = 32 >> cfg.act_prec;
    t.y0 = 0;
    t.x0 = 0;
    t.width_log2 = 3;
    t.active = '1;
    t.mask = '1;
    t.sums = '{default: 0};
    t.partials = '{default: '{default: 0}};
    t.sums_sent = 0;
    return t;
  endfunction

  // Bias and multiplier sign of every channel, near the qualification limit or not.
  task automatic draw_biases(input bit near);
    /*verilator no_inline_task*/
    for (int c = 0; c < CHANNELS; c++) begin
      case (near ? 1 + $urandom_range(
          0, 2
      ) % 2 * 3 : $urandom_range(
          0, 4
      ))
        0: bias_of[c] = longint'($signed($urandom));
        1: bias_of[c] = -longint'($urandom_range(0, 100000));
        2: bias_of[c] = longint'($urandom_range(0, 1000));
        3: bias_of[c] = -longint'($urandom_range(2147400000, 2147483647)) - 1;
        default: bias_of[c] = -longint'($urandom_range(0, 5000000));
      endcase
      positive_of[c] = near || $urandom_range(0, 9) != 0;
    end
  endtask

  // SCENARIOS
  task automatic random_tiles(input int count);
    /*verilator no_inline_task*/
    for (int t = 0; t < count; t++) begin
      spec_tile tile_rec;
      bit mode_w;
      bit near;
      int c0;
      int bits;
      prec_e act_prec;
      prec_e wgt_prec;

      act_prec = prec_e'($urandom_range(1, 2));
      wgt_prec = prec_e'($urandom_range(0, 2));
      mode_w   = $urandom_range(0, 1);
      if (mode_w && wgt_prec == PREC_INT4) wgt_prec = PREC_INT8;
      near = $urandom_range(0, 1);
      draw_biases(near);
      set_layer(act_prec, wgt_prec, $urandom_range(0, 7) != 0, $urandom_range(0, 3) != 0,
                $urandom_range(1, 200));
      bits = mode_w ? 4 << wgt_prec : 4 << act_prec;

      c0   = mode_w ? 64 * $urandom_range(0, 3) : (32 >> wgt_prec) * $urandom_range(0, 12);
      if (!mode_w && int'(cfg.out_c) <= c0) cfg.out_c = DIM_W'(c0 + $urandom_range(1, 40));
      tile_rec = new_tile(mode_w, c0);
      tile_rec.active = {$urandom, $urandom};
      if ($urandom_range(0, 1)) tile_rec.active = '1;
      tile_rec.mask = $urandom_range(0, 1) ? '1 : $urandom;

      // Half the tiles keep every output qualified and on or below the boundary but a few, so
      // whole groups drop.
      for (int i = 0; i < 32; i++) begin
        case (near ? $urandom_range(
            0, 2
        ) : $urandom_range(
            0, 5
        ))
          0: tile_rec.sums[i] = 0;
          1: tile_rec.sums[i] = $urandom_range(0, 100);
          2: tile_rec.sums[i] = $urandom_range(0, 20000);
          3: tile_rec.sums[i] = $urandom_range(60000, 70000);
          4: tile_rec.sums[i] = $urandom;
          default: tile_rec.sums[i] = $urandom_range(0, 2000);
        endcase
      end
      for (int p = 0; p < 64; p++) begin
        for (int i = 0; i < 32; i++) begin
          int channel;
          longint bias;
          longint remaining;
          channel = mode_w ? c0 + p : c0 + i;
          bias = cfg.bias_en ? bias_of[channel] : 0;
          remaining = 8 * ((64'sd1 << (bits - 4)) - 1) / 15 * tile_rec.sums[i];
          // land on, just below or just above the boundary P + b + R = 0, or anywhere
          case (near && $urandom_range(
              0, 200
          ) != 0 ? $urandom_range(
              0, 1
          ) * 3 : $urandom_range(
              0, 4
          ))
            0: tile_rec.partials[p][i] = -bias - remaining;
            1: tile_rec.partials[p][i] = -bias - remaining - 1;
            2: tile_rec.partials[p][i] = -bias - remaining + 1;
            3: tile_rec.partials[p][i] = -bias - remaining - $urandom_range(0, 1000);
            default: tile_rec.partials[p][i] = longint'($signed($urandom));
          endcase
          tile_rec.partials[p][i] = longint'($signed(32'(tile_rec.partials[p][i])));
        end
      end
      run_one(tile_rec);
    end
  endtask

  // The sums of many tiles are sent ahead, so the unit holds them while its four slots are full.
  task automatic sums_ahead(input int count);
    /*verilator no_inline_task*/
    spec_tile tiles[$];
    int held;
    bit done;
    for (int c = 0; c < 64; c++) begin
      bias_of[c] = -longint'($urandom_range(0, 3000));
      positive_of[c] = 1;
    end
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 64);
    for (int t = 0; t < count; t++) begin
      spec_tile tile_rec;
      tile_rec = new_tile(0, 16 * (t % 4));
      tile_rec.sums_sent = 1;
      for (int i = 0; i < 32; i++) tile_rec.sums[i] = $urandom_range(0, 200);
      for (int p = 0; p < 64; p++) begin
        for (int i = 0; i < 32; i++) begin
          tile_rec.partials[p][i] = $urandom_range(0, 1) ? -longint'($urandom_range(0, 4000)) :
              longint'($urandom_range(0, 100));
        end
      end
      tiles.push_back(tile_rec);
    end
    held = 0;
    done = 0;
    fork
      for (int t = 0; t < count; t++) send_sums(tiles[t].sums, 16);
      while (!done) begin
        @(posedge clk);
        if (mag_valid && !mag_ready) held++;
      end
      begin
        for (int t = 0; t < count; t++) run_one(tiles[t]);
        done = 1;
      end
    join
    if (held == 0) begin
      $display("ERROR: the sums were never held");
      errors++;
    end
  endtask

  // Fixed cases with expected decisions written out by hand.
  task automatic expected_check(input longint sums[32], input longint partials[64][32],
                                input logic [NUM_PE-1:0] want);
    /*verilator no_inline_task*/
    spec_tile tile_rec;
    tile_rec = new_tile(0, 0);
    tile_rec.sums = sums;
    tile_rec.partials = partials;
    run_one(tile_rec);
    // the bench's rule must agree with the hand-written decision
    if (tile_rec.want !== want) begin
      $display("ERROR: reference rule gives %h for a case expected %h", tile_rec.want, want);
      errors++;
    end
  endtask

  task automatic fixed_relu(input prec_e act_prec, input longint bias, input bit positive,
                            input longint sum, input longint partial,
                            input logic [NUM_PE-1:0] want);
    /*verilator no_inline_task*/
    longint sums[32];
    longint partials[64][32];
    bias_of[0] = bias;
    positive_of[0] = positive;
    set_layer(act_prec, PREC_INT8, 1, 1, 1);
    sums = '{default: 0};
    sums[0] = sum;
    partials = '{default: '{default: partial}};
    expected_check(sums, partials, want);
  endtask

  task automatic fixed_cases();
    /*verilator no_inline_task*/
    spec_tile tile_rec;

    // P = -4000, R = 3000 (INT8, S = 375), b = +2000: P + b + R = 1000, no drop.
    fixed_relu(PREC_INT8, 2000, 1, 375, -4000, '0);

    // The same with b = +1000 ties at 0 and drops every active PE.
    fixed_relu(PREC_INT8, 1000, 1, 375, -4000, '1);

    // Activation 5, weight -20, bias -2,147,483,600: P = 0, S = 20, and M + |b| reaches 2^31.
    fixed_relu(PREC_INT8, -2147483600, 1, 20, 0, '0);

    // With b = -2,147,480,000 the bound holds and the group is dropped.
    fixed_relu(PREC_INT8, -2147480000, 1, 20, 0, '1);

    // A negative or zero multiplier never drops.
    fixed_relu(PREC_INT8, -2147480000, 0, 20, 0, '0);

    // INT16 activations: R = 2184 S and M = 32768 S.
    fixed_relu(PREC_INT16, -100000, 1, 40, 100000 - 87360, '1);
    fixed_relu(PREC_INT16, -100000, 1, 40, 100000 - 87360 + 1, '0);

    // Mode W: a tile wholly outside the output holds no output and drops nothing, and one pixel
    // inside is enough.
    for (int c = 0; c < 64; c++) begin
      bias_of[c] = -5000;
      positive_of[c] = 1;
    end
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 64);
    tile_rec = new_tile(1, 0);
    tile_rec.sums = '{default: 10};
    tile_rec.mask = '0;
    run_one(tile_rec);
    if (tile_rec.want !== '0) begin
      $display("ERROR: reference rule drops groups of a tile outside the output");
      errors++;
    end
    tile_rec = new_tile(1, 0);
    tile_rec.sums = '{default: 10};
    tile_rec.mask = 32'h8;
    run_one(tile_rec);
    if (tile_rec.want !== '1) begin
      $display("ERROR: reference rule keeps groups with one irrelevant output");
      errors++;
    end

    // Max pooling 2x2 stride 2 over a 9x9 output in mode A: the block at (0, 0) lies in windows
    // and stays, and of the block at (0, 8) only column 8 is inside the output, in no window.
    set_layer(PREC_INT8, PREC_INT8, 0, 1, 64, 1, 9, 9, 2, 2);
    tile_rec = new_tile(0, 0);
    tile_rec.sums = '{default: 1000};
    tile_rec.partials = '{default: '{default: 5000}};
    run_one(tile_rec);
    if (tile_rec.want !== '0) begin
      $display("ERROR: reference pooling rule gives %h for pixels in windows", tile_rec.want);
      errors++;
    end
    tile_rec.x0 = 8;
    tile_rec.active = 64'h0101_0101_0101_0101;
    run_one(tile_rec);
    if (tile_rec.want !== tile_rec.active) begin
      $display("ERROR: reference pooling rule gives %h for the last column", tile_rec.want);
      errors++;
    end

    // Mode W, INT16 activations (8 pixels) in 4-column rows, 2x2 windows inside the group:
    // each window holds two tied outputs with R = 0, so every output is dominated.
    set_layer(PREC_INT16, PREC_INT8, 0, 1, 64, 1, 16, 16, 2, 2);
    tile_rec = new_tile(1, 0);
    tile_rec.width_log2 = 2;
    tile_rec.mask = 32'hff;
    tile_rec.sums = '{default: 0};
    for (int p = 0; p < 64; p++) begin
      for (int i = 0; i < 8; i++) tile_rec.partials[p][i] = i % 2 == 0 ? 700 : 700 - p % 2;
    end
    run_one(tile_rec);
    if (tile_rec.want !== '1) begin
      $display("ERROR: reference pooling rule gives %h for tied windows", tile_rec.want);
      errors++;
    end

    // The same group shifted by one column puts a window across the group's edge, so nothing
    // drops.
    tile_rec.x0 = 1;
    run_one(tile_rec);
    if (tile_rec.want !== '0) begin
      $display("ERROR: reference pooling rule drops with a window across the group");
      errors++;
    end
  endtask

  // Max pooling in both modes over small outputs, with every pixel geometry of the block and
  // ties between window members. ReLU is sometimes on as well.
  task automatic pool_tiles(input bit mode_w, input int count);
    /*verilator no_inline_task*/
    for (int t = 0; t < count; t++) begin
      spec_tile tile_rec;
      prec_e act_prec;
      prec_e wgt_prec;
      int bits;
      int width_log2;
      int block_rows;
      int blocks_h;
      int blocks_w;
      int out_h;
      int out_w;
      int size;
      int step;
      int pattern;
      bit relu;

      act_prec = prec_e'($urandom_range(0, 2));
      wgt_prec = prec_e'($urandom_range(mode_w ? 1 : 0, 2));
      if (!mode_w && act_prec == PREC_INT4) act_prec = PREC_INT8;
      size  = $urandom_range(2, 3);
      step  = $urandom_range(1, 2);
      out_h = $urandom_range(size, 20);
      out_w = $urandom_range(size, 20);
      relu  = $urandom_range(0, 3) == 0;
      draw_biases(1);
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(0, 1)) bias_of[c] = $urandom_range(0, 50);
        positive_of[c] = $urandom_range(0, 15) != 0;
      end
      set_layer(act_prec, wgt_prec, relu, $urandom_range(0, 1), $urandom_range(1, 130), 1, out_h,
                out_w, size, step);
      bits = mode_w ? 4 << wgt_prec : 4 << act_prec;

      tile_rec = new_tile(mode_w, 0);
      width_log2 = $urandom_range(0, 4);
      block_rows = 64 >> width_log2;
      blocks_h = (out_h + block_rows - 1) / block_rows;
      blocks_w = (out_w + (1 << width_log2) - 1) >> width_log2;
      tile_rec.width_log2 = width_log2;
      tile_rec.y0 = $urandom_range(0, blocks_h - 1) * block_rows;
      tile_rec.x0 = $urandom_range(0, blocks_w - 1) << width_log2;
      tile_rec.c0 = mode_w ? 64 * $urandom_range(0, (int'(cfg.out_c) - 1) / 64) :
          tile_rec.channels * $urandom_range(0, (int'(cfg.out_c) - 1) / tile_rec.channels);
      if (mode_w) begin
        int run;
        run = $urandom_range(0, 64 / tile_rec.pixels - 1) * tile_rec.pixels;
        tile_rec.y0 += run >> width_log2;
        tile_rec.x0 += run % (1 << width_log2);
      end
      tile_rec.mask   = '0;
      tile_rec.active = '0;
      for (int i = 0; i < 64; i++) begin
        int y;
        int x;
        bit enclosed;
        y = tile_rec.y0 + (i >> width_log2);
        x = tile_rec.x0 + i % (1 << width_log2);
        if (mode_w && i >= tile_rec.pixels) continue;
        enclosed = y < out_h && x < out_w;
        if (mode_w) tile_rec.mask[i] = enclosed;
        else tile_rec.active[i] = enclosed || $urandom_range(0, 7) == 0;
      end
      if (mode_w) tile_rec.active = {$urandom, $urandom} | {$urandom, $urandom};

      // Pattern 0 keeps every R at 0 and draws partials from three values, so window maxima
      // tie often. Pattern 1 puts outputs on P' - R' = P + R against a winner of R = 0.
      pattern = $urandom_range(0, 2);
      for (int i = 0; i < 32; i++) begin
        tile_rec.sums[i] = pattern == 0 ? 0 : $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 40);
      end
      for (int p = 0; p < 64; p++) begin
        for (int i = 0; i < 32; i++) begin
          longint remaining;
          longint top;
          remaining = 8 * ((64'sd1 << (bits - 4)) - 1) / 15 * tile_rec.sums[i];
          top = 200000 + 1000 * (p % 5);
          case (pattern)
            0:
            tile_rec.partials[p][i] = top - ($urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0);
            1: begin
              if (tile_rec.sums[i] == 0 && $urandom_range(0, 1)) tile_rec.partials[p][i] = top;
              else
                case ($urandom_range(
                    0, 5
                ))
                  0: tile_rec.partials[p][i] = top - remaining + 1;
                  1, 2: tile_rec.partials[p][i] = top - remaining - $urandom_range(1, 9);
                  default: tile_rec.partials[p][i] = top - remaining;
                endcase
            end
            default: tile_rec.partials[p][i] = longint'($signed($urandom)) >>> 8;
          endcase
          if (relu && $urandom_range(0, 1)) tile_rec.partials[p][i] = -tile_rec.partials[p][i];
        end
      end
      run_one(tile_rec);
    end
  endtask

  // Tiles of a layer with OUT_C of 200 whose windows change between tiles, pushed up to four
  // ahead of their drain, with slow and late window responses.
  task automatic bias_windows(input int count);
    /*verilator no_inline_task*/
    spec_tile tiles[$];
    int windows[$];
    draw_biases(1);
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 200);
    response_delay_max = 300;
    for (int t = 0; t < count; t++) begin
      spec_tile tile_rec;
      int window;
      window = t < 3 ? t : $urandom_range(0, 3);
      tile_rec = new_tile($urandom_range(0, 1), 0);
      tile_rec.c0 = tile_rec.mode_w ? 64 * window : 64 * window + 16 * $urandom_range(0, 3);
      if (tile_rec.c0 >= 200) tile_rec.c0 = 192;
      tile_rec.mask = $urandom;
      for (int i = 0; i < 32; i++) tile_rec.sums[i] = $urandom_range(0, 100);
      for (int p = 0; p < 64; p++) begin
        for (int i = 0; i < 32; i++) begin
          int channel;
          channel = tile_rec.mode_w ? tile_rec.c0 + p : tile_rec.c0 + i;
          tile_rec.partials[p][i] = -bias_of[channel % CHANNELS] - 8 * tile_rec.sums[i] -
              $urandom_range(0, 2);
          tile_rec.partials[p][i] = longint'($signed(32'(tile_rec.partials[p][i])));
        end
      end
      tiles.push_back(tile_rec);
    end
    run_tiles(tiles, 4);
    if (requests < 4 || requests >= count) begin
      $display("ERROR: %0d window requests for %0d tiles", requests, count);
      errors++;
    end
  endtask

  // A layer without speculation requests nothing, holds no beat once the sums are in, and
  // still decides every high-first tile with nothing dropped.
  task automatic no_spec(input int count);
    /*verilator no_inline_task*/
    draw_biases(1);
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 64);
    cfg.spec_en = 1'b0;
    hold_forbidden = 1;
    for (int t = 0; t < count; t++) begin
      spec_tile tile_rec;
      tile_rec = new_tile($urandom_range(0, 1), 0);
      tile_rec.sums_sent = 1;
      tile_rec.partials = '{default: '{default: -100000}};
      push(tile_rec);
      send_sums(tile_rec.sums, tile_rec.mode_w ? tile_rec.pixels : tile_rec.channels);
      repeat (3) @(negedge clk);
      drain(tile_rec);
    end
    hold_forbidden = 0;
    if (requests != 0) begin
      $display("ERROR: %0d window requests without speculation", requests);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("name=%s", test_name)) test_name = "acc_spec";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    idle_inputs();
    cfg = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (scenario)
      "fixed": fixed_cases();
      "random": random_tiles(60);
      "ahead": sums_ahead(12);
      "pool_a": pool_tiles(0, 80);
      "pool_w": pool_tiles(1, 150);
      "bias": bias_windows(24);
      "no_spec": no_spec(6);
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    repeat (20) @(negedge clk);
    if (expected_drop.size() != 0) begin
      $display("ERROR: %0d decisions missing", expected_drop.size());
      errors++;
    end
    if (drops_total != drops_seen) begin
      $display("ERROR: GROUPS_DROPPED total %0d expected %0d", drops_total, drops_seen);
      errors++;
    end
    if (scenario != "fixed" && scenario != "no_spec" && drops_seen == 0) begin
      $display("ERROR: no group was dropped, so the drop path went unchecked");
      errors++;
    end
    if ((scenario == "pool_a" || scenario == "pool_w") && (pool_drops == 0 || whole_tiles == 0)) begin
      $display("ERROR: pooling dropped %0d groups and %0d whole tiles", pool_drops, whole_tiles);
      errors++;
    end
    errors += jnp_sva_pkg::failures;
    $display("%0d tiles, %0d groups dropped, %0d whole tiles, %0d window requests", tiles_checked,
             drops_seen, whole_tiles, requests);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
