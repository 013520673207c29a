// Speculation decision testbench: partials, magnitude sums and biases against the drop rule.
module tb_acc_spec;
  import jnp_pkg::*;
  import jnp_acc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint WRAP_LIMIT = 64'sd2147483648;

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
  logic                       fwd_valid;
  logic        [   DIM_W-1:0] fwd_channel;
  logic signed [        31:0] fwd_bias;
  logic                       fwd_mult_positive;
  logic                       beat_take;
  drain_beat_t                beat;
  tile_t                      tile;
  logic        [PIXELS_W-1:0] pixel_mask;
  logic                       beat_hold;
  logic                       drop_valid;
  logic        [  NUM_PE-1:0] drop;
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
      .fwd_valid        (fwd_valid),
      .fwd_channel      (fwd_channel),
      .fwd_bias         (fwd_bias),
      .fwd_mult_positive(fwd_mult_positive),
      .beat_take        (beat_take),
      .beat             (beat),
      .tile             (tile),
      .pixel_mask       (pixel_mask),
      .beat_hold        (beat_hold),
      .drop_valid       (drop_valid),
      .drop             (drop),
      .dropped          (dropped)
  );

  // REFERENCE STATE
  // The bench keeps its own copy of what was forwarded and computes the rule in 64-bit integers,
  // with R and M formed from their definitions.
  longint              bias_of           [64];
  bit                  positive_of       [64];
  bit                  known_of          [64];
  string               test_name;
  string               scenario;
  int                  errors = 0;
  int                  cycle = 0;
  int                  tiles_checked = 0;
  int                  drops_seen = 0;
  int                  drops_total = 0;
  logic   [NUM_PE-1:0] expected_drop     [ $];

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
        tiles_checked <= tiles_checked + 1;
        if (expected_drop.size() == 0) begin
          $display("ERROR: decision without a tile, drop %h", drop);
          errors++;
        end else begin
          want = expected_drop.pop_front();
          if (drop !== want || int'(dropped) != $countones(want)) begin
            $display("ERROR: tile %0d drop %h (%0d) expected %h (%0d)", tiles_checked, drop,
                     dropped, want, $countones(want));
            errors++;
          end
          drops_seen <= drops_seen + $countones(want);
        end
      end else if (dropped != 0) begin
        $display("ERROR: GROUPS_DROPPED input %0d without a decision", dropped);
        errors++;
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
    fwd_valid = 1'b0;
    fwd_channel = '0;
    fwd_bias = '0;
    fwd_mult_positive = 1'b0;
    beat_take = 1'b0;
    beat = '0;
    tile = '0;
    pixel_mask = '0;
  endtask

  task automatic set_layer(input prec_e act_prec, input prec_e wgt_prec, input bit relu,
                           input bit bias_en, input int out_c);
    cfg = '0;
    cfg.layer_type = LAYER_CONV;
    cfg.act_prec = act_prec;
    cfg.wgt_prec = wgt_prec;
    cfg.out_prec = PREC_INT8;
    cfg.spec_en = 1'b1;
    cfg.relu_en = relu;
    cfg.bias_en = bias_en;
    cfg.out_c = DIM_W'(out_c);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (int c = 0; c < 64; c++) known_of[c] = 0;
  endtask

  task automatic forward(input int channel, input longint bias, input bit positive);
    @(negedge clk);
    fwd_valid = 1'b1;
    fwd_channel = DIM_W'(channel);
    fwd_bias = 32'(bias);
    fwd_mult_positive = positive;
    bias_of[channel%64] = longint'($signed(32'(bias)));
    positive_of[channel%64] = positive;
    known_of[channel%64] = 1;
    @(negedge clk);
    fwd_valid = 1'b0;
  endtask

  task automatic send_sums(input longint sums[32], input int count);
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

  // REFERENCE RULE
  function automatic bit irrelevant(input longint partial, input longint sum, input int channel,
                                    input int bits);
    longint bias;
    longint remaining;
    longint worst;
    int slot;
    slot = channel % 64;
    if (!known_of[slot] || !positive_of[slot]) return 0;
    bias = cfg.bias_en ? bias_of[slot] : 0;
    remaining = 8 * ((64'sd1 << (4 * (bits / 4 - 1))) - 1) / 15 * sum;
    worst = (64'sd1 << (bits - 1)) * sum + (bias < 0 ? -bias : bias);
    if (worst >= WRAP_LIMIT) return 0;
    return cfg.relu_en && partial + bias + remaining <= 0;
  endfunction

  // One high-first tile: sums, the top round and the lower round. Partials come from the caller
  // or are drawn near the decision boundary.
  task automatic run_tile(input bit mode_w, input int c0, input int channels, input int pixels,
                          input logic [NUM_PE-1:0] active, input logic [31:0] mask,
                          input longint sums[32], input longint partials[64][32],
                          input bit spec_tile, output logic [NUM_PE-1:0] want,
                          input bit sums_sent = 0);
    int group;
    int bits;
    drain_beat_t value;

    group = mode_w ? pixels : channels;
    bits = mode_w ? 4 << cfg.wgt_prec : 4 << cfg.act_prec;
    tile = '0;
    tile.mode_w = mode_w;
    tile.high_first = 1'b1;
    tile.c0 = DIM_W'(c0);
    tile.channels = 7'(mode_w ? 64 : channels);
    tile.pixels = 7'(mode_w ? pixels : 64);
    tile.pe_active = active;
    pixel_mask = mask;

    want = '0;
    for (int p = 0; p < NUM_PE; p++) begin
      bit all;
      bit any;
      all = 1;
      any = 0;
      for (int i = 0; i < group; i++) begin
        int channel;
        bit valid;
        channel = mode_w ? c0 + p : c0 + i;
        valid   = mode_w ? bit'(mask[i]) : channel < int'(cfg.out_c);
        if (!valid) continue;
        any = 1;
        if (!irrelevant(partials[p][i], sums[i], channel, bits)) all = 0;
      end
      want[p] = spec_tile && active[p] && any && all;
    end
    if (spec_tile) expected_drop.push_back(want);

    // Sums may come after the first top-pass beat, which must then wait.
    if (!sums_sent)
      fork
        begin
          repeat ($urandom_range(0, 40)) @(negedge clk);
          send_sums(sums, group);
        end
      join_none
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < NUM_PE; p++) begin
        for (int upper = 0; upper < (group > 16 ? 2 : 1); upper++) begin
          value = '0;
          value.pe = PE_IDX_W'(p);
          value.upper = upper[0];
          for (int j = 0; j < DRAIN_LANES; j++) value.values[j] = 32'(partials[p][16*upper+j]);
          value.pe_last   = upper == (group > 16 ? 1 : 0);
          value.top_pass  = round == 0;
          value.tile_last = value.pe_last && p == NUM_PE - 1;
          send_beat(value);
        end
      end
    end
    wait fork;
  endtask

  // SCENARIOS
  task automatic random_tiles(input int count);
    longint sums[32];
    longint partials[64][32];
    logic [NUM_PE-1:0] want;
    bit near;
    for (int t = 0; t < count; t++) begin
      bit mode_w;
      int c0;
      int channels;
      int pixels;
      int bits;
      logic [NUM_PE-1:0] active;
      logic [31:0] mask;
      prec_e act_prec;
      prec_e wgt_prec;

      act_prec = prec_e'($urandom_range(1, 2));
      wgt_prec = prec_e'($urandom_range(0, 2));
      mode_w   = $urandom_range(0, 1);
      if (mode_w && wgt_prec == PREC_INT4) wgt_prec = PREC_INT8;
      set_layer(act_prec, wgt_prec, $urandom_range(0, 7) != 0, $urandom_range(0, 3) != 0,
                $urandom_range(1, 200));
      bits = mode_w ? 4 << wgt_prec : 4 << act_prec;

      channels = 32 >> wgt_prec;
      pixels = 32 >> act_prec;
      c0 = mode_w ? 64 * $urandom_range(0, 3) : channels * $urandom_range(0, 12);
      if (!mode_w && int'(cfg.out_c) <= c0) cfg.out_c = DIM_W'(c0 + $urandom_range(1, 40));
      active = {$urandom, $urandom};
      if ($urandom_range(0, 1)) active = '1;
      mask = $urandom_range(0, 1) ? '1 : $urandom;

      // Half the tiles keep every output qualified and on or below the boundary but a few, so whole
      // groups drop.
      near = $urandom_range(0, 1);
      for (int c = c0; c < c0 + 64; c++) begin
        longint bias;
        case (near ? 1 + $urandom_range(
            0, 2
        ) % 2 * 3 : $urandom_range(
            0, 4
        ))
          0: bias = longint'($signed($urandom));
          1: bias = -longint'($urandom_range(0, 100000));
          2: bias = longint'($urandom_range(0, 1000));
          3: bias = -longint'($urandom_range(2147400000, 2147483647)) - 1;
          default: bias = -longint'($urandom_range(0, 5000000));
        endcase
        if (near || $urandom_range(0, 15) != 0) forward(c, bias, near || $urandom_range(0, 9) != 0);
      end

      for (int i = 0; i < 32; i++) begin
        case (near ? $urandom_range(
            0, 2
        ) : $urandom_range(
            0, 5
        ))
          0: sums[i] = 0;
          1: sums[i] = $urandom_range(0, 100);
          2: sums[i] = $urandom_range(0, 20000);
          3: sums[i] = $urandom_range(60000, 70000);
          4: sums[i] = $urandom;
          default: sums[i] = $urandom_range(0, 2000);
        endcase
      end
      for (int p = 0; p < 64; p++) begin
        for (int i = 0; i < 32; i++) begin
          int channel;
          longint bias;
          longint remaining;
          channel = mode_w ? c0 + p : c0 + i;
          bias = cfg.bias_en ? bias_of[channel%64] : 0;
          remaining = 8 * ((64'sd1 << (bits - 4)) - 1) / 15 * sums[i];
          // land on, just below or just above the boundary P + b + R = 0, or anywhere
          case (near && $urandom_range(
              0, 200
          ) != 0 ? $urandom_range(
              0, 1
          ) * 3 : $urandom_range(
              0, 4
          ))
            0: partials[p][i] = -bias - remaining;
            1: partials[p][i] = -bias - remaining - 1;
            2: partials[p][i] = -bias - remaining + 1;
            3: partials[p][i] = -bias - remaining - $urandom_range(0, 1000);
            default: partials[p][i] = longint'($signed($urandom));
          endcase
          partials[p][i] = longint'($signed(32'(partials[p][i])));
        end
      end
      run_tile(mode_w, c0, channels, pixels, active, mask, sums, partials, 1, want);
    end
  endtask

  // The sums of many tiles are sent ahead, so the unit holds them while its four slots are full.
  task automatic sums_ahead(input int count);
    longint sums[16][32];
    longint partials[64][32];
    logic [NUM_PE-1:0] want;
    int held;
    bit done;
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 64);
    for (int c = 0; c < 64; c++) forward(c, -longint'($urandom_range(0, 3000)), 1);
    for (int t = 0; t < count; t++) begin
      for (int i = 0; i < 32; i++) sums[t][i] = $urandom_range(0, 200);
    end
    held = 0;
    done = 0;
    fork
      for (int t = 0; t < count; t++) send_sums(sums[t], 16);
      while (!done) begin
        @(posedge clk);
        if (mag_valid && !mag_ready) held++;
      end
      begin
        for (int t = 0; t < count; t++) begin
          for (int p = 0; p < 64; p++) begin
            for (int i = 0; i < 32; i++) begin
              partials[p][i] = $urandom_range(0, 1) ? -longint'($urandom_range(0, 4000)) :
                  longint'($urandom_range(0, 100));
            end
          end
          run_tile(0, 16 * (t % 4), 16, 16, '1, '1, sums[t], partials, 1, want, 1);
        end
        done = 1;
      end
    join
    if (held == 0) begin
      $display("ERROR: the sums were never held");
      errors++;
    end
  endtask

  // Fixed cases with expected decisions written out by hand.
  task automatic fixed_cases();
    longint sums[32];
    longint partials[64][32];
    logic [NUM_PE-1:0] rule;

    // P = -4000, R = 3000 (INT8, S = 375), b = +2000: P + b + R = 1000, no drop.
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 1);
    forward(0, 2000, 1);
    sums = '{default: 0};
    sums[0] = 375;
    partials = '{default: '{default: -4000}};
    expected_check(0, sums, partials, '0);

    // The same with b = +1000 ties at 0 and drops every active PE.
    forward(0, 1000, 1);
    expected_check(0, sums, partials, '1);

    // Activation 5, weight -20, bias -2,147,483,600: P = 0, S = 20, and M + |b| reaches 2^31.
    forward(0, -2147483600, 1);
    sums[0]  = 20;
    partials = '{default: '{default: 0}};
    expected_check(0, sums, partials, '0);

    // With b = -2,147,480,000 the bound holds and the group is dropped.
    forward(0, -2147480000, 1);
    expected_check(0, sums, partials, '1);

    // A negative or zero multiplier never drops.
    forward(0, -2147480000, 0);
    expected_check(0, sums, partials, '0);

    // INT16 activations: R = 2184 S and M = 32768 S.
    set_layer(PREC_INT16, PREC_INT8, 1, 1, 1);
    forward(0, -100000, 1);
    sums[0]  = 40;
    partials = '{default: '{default: 100000 - 87360}};
    expected_check(0, sums, partials, '1);
    partials = '{default: '{default: 100000 - 87360 + 1}};
    expected_check(0, sums, partials, '0);

    // Mode W: a tile wholly outside the output holds no output and drops nothing, and one pixel
    // inside is enough.
    set_layer(PREC_INT8, PREC_INT8, 1, 1, 64);
    for (int c = 0; c < 64; c++) forward(c, -5000, 1);
    sums = '{default: 10};
    partials = '{default: '{default: 0}};
    run_tile(1, 0, 64, 16, '1, '0, sums, partials, 1, rule);
    if (rule !== '0) begin
      $display("ERROR: reference rule drops groups of a tile outside the output");
      errors++;
    end
    run_tile(1, 0, 64, 16, '1, 32'h8, sums, partials, 1, rule);
    if (rule !== '1) begin
      $display("ERROR: reference rule keeps groups with one irrelevant output");
      errors++;
    end
  endtask

  task automatic expected_check(input int c0, input longint sums[32],
                                input longint partials[64][32], input logic [NUM_PE-1:0] want);
    logic [NUM_PE-1:0] rule;
    run_tile(0, c0, 8 << (2 - int'(cfg.wgt_prec)), 64 >> int'(cfg.act_prec), '1, '1, sums, partials,
             1, rule);
    // the bench's rule must agree with the hand-written decision
    if (rule !== want) begin
      $display("ERROR: reference rule gives %h for a case expected %h", rule, want);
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
      "fixed":  fixed_cases();
      "random": random_tiles(60);
      "ahead":  sums_ahead(12);
      default:  $fatal(1, "unknown scenario %s", scenario);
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
    if (scenario != "fixed" && drops_seen == 0) begin
      $display("ERROR: no group was dropped, so the drop path went unchecked");
      errors++;
    end
    $display("%0d tiles, %0d groups dropped", tiles_checked, drops_seen);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
