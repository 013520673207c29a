// Accumulator unit testbench: output beats, tile order, residue check and SRAM errors.
module tb_acc;
  import jnp_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ROW_BANKS = 8;
  localparam int BANK_ROWS = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  jnp_ctl_if ctl_if ();
  jnp_stats_if stats_if ();
  jnp_err_if err_if ();
  jnp_tile_if tile_if ();
  jnp_drain_if drain_if ();
  jnp_spec_if spec_if ();
  jnp_mag_if mag_if ();
  jnp_bias_if bias_if ();
  jnp_out_if out_if ();

  jnp_acc u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_if.acc),
      .stats(stats_if.acc),
      .err  (err_if.src),
      .tile (tile_if.acc),
      .drain(drain_if.acc),
      .spec (spec_if.acc),
      .mag  (mag_if.acc),
      .bias (bias_if.acc),
      .out  (out_if.acc)
  );

  typedef struct {
    int                first;   // index of the tile's first expected beat
    int                count;
    logic [NUM_PE-1:0] active;
  } tile_info_t;

  string scenario;
  string test_name;
  int errors = 0;
  int cycle = 0;
  int out_ready_pct;
  int drain_pct;
  bit hold_out;
  logic tile_ready_q;
  logic drain_ready_q;

  // STIMULUS AND EXPECTED RESULTS
  tile_t tiles[$];
  drain_beat_t beats[$];
  out_beat_t expected[$];
  bit matched[$];
  tile_info_t info[$];
  int residue_fail[$];  // tiles whose residue check must fail
  logic [39:0] error_addr[$];
  err_code_e error_code[$];
  int errors_seen;
  int tile_sent;
  int beat_sent;
  int out_tile;
  int out_in_tile;
  int ce_total;
  int sram_tiles;
  int bypass_tiles;
  int skip_values_pe;  // beats of this PE in out_tile are not compared
  int skip_values_tile;

  // LAYER
  int out_h;
  int out_w;
  int out_c;
  int out_prec;
  int wgt_prec;
  int out_base;

  function automatic int mod3(input longint value);
    longint r;
    r = value % 3;
    if (r < 0) r = r + 3;
    return int'(r);
  endfunction

  function automatic int elems_of(input int prec);
    return prec == 0 ? 32 : prec == 1 ? 16 : 8;
  endfunction

  // Address of the output word that holds the tile's first output, in the unpooled layout.
  function automatic logic [39:0] tile_addr(input tile_t t);
    int words;
    words = (out_c + elems_of(out_prec) - 1) / elems_of(out_prec);
    return 40'(out_base + ((int'(t.y0) * out_w + int'(t.x0)) * words + int'(t.c0) / elems_of(
        out_prec
    )) * 16);
  endfunction

  // LAYER GENERATION
  // Tiles cover the output in 8x8 blocks or rows of 64, channel groups innermost. The residue
  // lane of every PE is made to agree with its values unless the tile is listed to fail.
  task automatic add_layer(input int height, input int width, input int channels, input int wprec,
                           input int oprec, input bit rows_of_64, input bit clip_channels,
                           input int lane_fail_tile, input int fault_tile);
    int group;
    int tile_w;
    int tile_h;
    int width_log2;
    out_h    = height;
    out_w    = width;
    out_c    = channels;
    wgt_prec = wprec;
    out_prec = oprec;
    out_base = 16 * int'($urandom_range(1000, 0));
    group = elems_of(wprec);
    width_log2 = rows_of_64 ? 6 : 3;
    tile_w = 1 << width_log2;
    tile_h = 64 / tile_w;
    for (int ty = 0; ty < height; ty += tile_h) begin
      for (int tx = 0; tx < width; tx += tile_w) begin
        for (int c0 = 0; c0 < channels; c0 += group) begin
          tile_t      t;
          tile_info_t ti;
          int         order      [NUM_PE];
          int         beat_count;
          int         lane_total;
          int         fail_pe;
          t            = '0;
          t.y0         = DIM_W'(ty);
          t.x0         = DIM_W'(tx);
          t.width_log2 = 3'(width_log2);
          t.pixels     = 7'(64);
          t.c0         = DIM_W'(c0);
          t.channels   = 7'(clip_channels && channels - c0 < group ? channels - c0 : group);
          for (int p = 0; p < NUM_PE; p++) begin
            int y;
            int x;
            y = ty + p / tile_w;
            x = tx + p % tile_w;
            t.pe_active[p] = y < height && x < width;
          end
          ti.first  = expected.size();
          ti.active = t.pe_active;
          if (tiles.size() == lane_fail_tile || tiles.size() == fault_tile) begin
            residue_fail.push_back(tiles.size());
            error_code.push_back(ERR_RESIDUE);
            error_addr.push_back(tile_addr(t));
          end
          fail_pe = int'($urandom_range(NUM_PE - 1, 0));

          // drain order
          for (int p = 0; p < NUM_PE; p++) order[p] = p;
          order.shuffle();
          beat_count = 0;
          for (int n = 0; n < NUM_PE; n++) begin
            int p;
            int value_res;
            p = order[n];
            value_res = 0;
            for (int upper = 0; upper < (group > 16 ? 2 : 1); upper++) begin
              drain_beat_t b;
              out_beat_t   o;
              b = '0;
              b.pe    = PE_IDX_W'(p);
              b.upper = upper[0];
              for (int j = 0; j < DRAIN_LANES; j++) begin
                int g;
                g = upper * 16 + j;
                b.values[j] = g < group ? ACC_W'($urandom) : '0;
                value_res += mod3(longint'($signed(b.values[j])));
              end
              b.pe_last = upper == (group > 16 ? 1 : 0);
              if (b.pe_last) begin
                b.wrap_res = 2'($urandom_range(2, 0));
                b.lane_res = 2'(mod3(value_res + int'(b.wrap_res)));
                if (tiles.size() == lane_fail_tile && p == fail_pe)
                  b.lane_res = 2'((b.lane_res + 1) % 3);
                if (tiles.size() == fault_tile && p == fail_pe) b.res_fault = 1'b1;
              end
              b.tile_last = n == NUM_PE - 1 && b.pe_last;
              beats.push_back(b);

              // output beat
              o = '0;
              o.y = DIM_W'(ty + p / tile_w);
              o.x = DIM_W'(tx + p % tile_w);
              o.c0 = DIM_W'(c0 + upper * 16);
              o.values = b.values;
              for (int j = 0; j < DRAIN_LANES; j++) begin
                o.lane_valid[j] = upper * 16 + j < int'(t.channels) &&
                    c0 + upper * 16 + j < channels;
              end
              if (t.pe_active[p] && o.lane_valid != '0) begin
                expected.push_back(o);
                matched.push_back(1'b0);
                beat_count++;
              end
            end
          end
          ti.count = beat_count;
          info.push_back(ti);
          tiles.push_back(t);
        end
      end
    end
    tiles[tiles.size()-1].layer_last = 1'b1;
    ctl_if.cfg                       = '0;
    ctl_if.cfg.out_h                 = DIM_W'(height);
    ctl_if.cfg.out_w                 = DIM_W'(width);
    ctl_if.cfg.out_c                 = DIM_W'(channels);
    ctl_if.cfg.wgt_prec              = prec_e'(wprec);
    ctl_if.cfg.act_prec              = prec_e'(wprec);
    ctl_if.cfg.out_prec              = prec_e'(oprec);
    ctl_if.cfg.out_base              = SPAD_ADDR_W'(out_base);
  endtask

  // OUTPUT CHECK
  task automatic check_out(input out_beat_t o);
    int found;
    int first;
    if (out_tile >= info.size()) begin
      $error("output beat after the last tile");
      errors++;
      return;
    end
    first = info[out_tile].first;
    found = -1;
    for (int i = first; i < first + info[out_tile].count; i++) begin
      if (!matched[i] && expected[i].y == o.y && expected[i].x == o.x && expected[i].c0 == o.c0)
        found = i;
    end
    if (found < 0) begin
      $error("tile %0d: unexpected beat y %0d x %0d c0 %0d", out_tile, o.y, o.x, o.c0);
      errors++;
      return;
    end
    matched[found] = 1'b1;
    if (o.lane_valid != expected[found].lane_valid) begin
      $error("tile %0d y %0d x %0d c0 %0d: lane_valid %h, expected %h", out_tile, o.y, o.x, o.c0,
             o.lane_valid, expected[found].lane_valid);
      errors++;
    end
    if (!(out_tile == skip_values_tile && int'(o.y) * 1000 + int'(o.x) == skip_values_pe)) begin
      for (int j = 0; j < DRAIN_LANES; j++) begin
        if (expected[found].lane_valid[j] && o.values[j] != expected[found].values[j]) begin
          $error("tile %0d y %0d x %0d channel %0d: value %h, expected %h", out_tile, o.y, o.x,
                 int'(o.c0) + j, o.values[j], expected[found].values[j]);
          errors++;
        end
      end
    end
    if (o.tile_first != (out_in_tile == 0)) begin
      $error("tile %0d: tile_first %0b on beat %0d", out_tile, o.tile_first, out_in_tile);
      errors++;
    end
    out_in_tile++;
    if (o.tile_last != (out_in_tile == info[out_tile].count)) begin
      $error("tile %0d: tile_last %0b on beat %0d of %0d", out_tile, o.tile_last, out_in_tile,
             info[out_tile].count);
      errors++;
    end
    if (o.layer_last != (o.tile_last && tiles[out_tile].layer_last)) begin
      $error("tile %0d: layer_last %0b", out_tile, o.layer_last);
      errors++;
    end
    if (out_in_tile == info[out_tile].count) begin
      out_tile++;
      out_in_tile = 0;
    end
  endtask

  // DRIVERS
  // Descriptors run ahead of the drained beats, as the sequencer sends them before the tile drains.
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (tile_if.valid && tile_ready_q) tile_sent++;
      if (drain_if.valid && drain_ready_q) beat_sent++;
      if (!(tile_if.valid && !tile_ready_q)) begin
        tile_if.valid = tile_sent < tiles.size() && $urandom_range(3, 0) != 0;
        if (tile_sent < tiles.size()) tile_if.tile = tiles[tile_sent];
      end
      if (!(drain_if.valid && !drain_ready_q)) begin
        drain_if.valid = beat_sent < beats.size() && $urandom_range(99, 0) < drain_pct;
        if (beat_sent < beats.size()) drain_if.beat = beats[beat_sent];
      end
      out_if.ready = !hold_out && $urandom_range(99, 0) < out_ready_pct;
    end
  end

  // MONITORS
  always @(negedge clk) begin
    if (rst_n) begin
      tile_ready_q  = tile_if.ready;
      drain_ready_q = drain_if.ready;
      if (out_if.valid && out_if.ready) check_out(out_if.beat);
      ce_total += int'(stats_if.acc_ce);
      if (err_if.valid) begin
        if (errors_seen < error_code.size() && err_if.code == error_code[errors_seen] &&
            err_if.addr == error_addr[errors_seen]) begin
          errors_seen++;
        end else begin
          $error("unexpected error report: code %0d addr %0h", err_if.code, err_if.addr);
          errors++;
        end
      end
      if (u_acc.beat_pop && !u_acc.tile_started) begin
        if (u_acc.start_sram) sram_tiles++;
        else bypass_tiles++;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Beats of inactive PEs may still drain after the last output beat.
  task automatic wait_done();
    while (out_tile < info.size() || beat_sent < beats.size()) @(posedge clk);
    for (int n = 0; n < 100 && !ctl_if.acc_idle; n++) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "bypass";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"acc_", scenario};
    out_ready_pct         = 100;
    drain_pct             = 100;
    hold_out              = 1'b0;
    skip_values_tile      = -1;
    skip_values_pe        = -1;
    tile_sent             = 0;
    tile_ready_q          = 1'b0;
    drain_ready_q         = 1'b0;
    beat_sent             = 0;
    out_tile              = 0;
    out_in_tile           = 0;
    errors_seen           = 0;
    ce_total              = 0;
    sram_tiles            = 0;
    bypass_tiles          = 0;
    ctl_if.cfg            = '0;
    ctl_if.start          = 1'b0;
    ctl_if.flush          = 1'b0;
    tile_if.valid         = 1'b0;
    tile_if.tile          = '0;
    drain_if.valid        = 1'b0;
    drain_if.beat         = '0;
    out_if.ready          = 1'b0;
    spec_if.top_pass_done = 1'b0;
    mag_if.valid          = 1'b0;
    mag_if.index          = '0;
    mag_if.mag            = '0;
    mag_if.last           = 1'b0;
    bias_if.valid         = 1'b0;
    bias_if.fwd           = '0;

    case (scenario)
      "bypass": add_layer(12, 10, 40, 1, 1, 1'b0, 1'b1, -1, -1);
      "backpressure": begin
        add_layer(16, 16, 48, 0, 1, 1'b0, 1'b0, -1, -1);
        out_ready_pct = 35;
      end
      "mixed": begin
        add_layer(3, 70, 20, 2, 0, 1'b1, 1'b1, -1, -1);
        out_ready_pct = 60;
        drain_pct = 70;
      end
      "residue": begin
        int oprec;
        if (!$value$plusargs("out_prec=%d", oprec)) oprec = 2;
        add_layer(9, 9, 40, 1, oprec, 1'b0, 1'b1, 2, 5);
        out_ready_pct = 50;
      end
      "ecc": begin
        add_layer(1, 2, 32, 0, 1, 1'b0, 1'b0, -1, -1);
        add_layer(8, 24, 32, 0, 1, 1'b0, 1'b0, -1, -1);
      end
      default:  $fatal(1, "unknown scenario %s", scenario);
    endcase

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    if (scenario == "ecc") begin
      int half_row;
      int pe;
      // The first tile has four output beats, which fill the output queue, so every later tile
      // lands in the SRAM.
      hold_out = 1'b1;
      while (beat_sent < beats.size()) @(posedge clk);
      repeat (50) @(posedge clk);
      if (sram_tiles != tiles.size() - 1) begin
        $error("%0d of %0d tiles went to the SRAM", sram_tiles, tiles.size() - 1);
        errors++;
      end

      // single-bit errors in ten words of tile 1 (region 0), two in each half row so that one read
      // corrects two words, and a double-bit error in tile 2 (region 1)
      pe = 0;
      for (int n = 0; n < 10; n += 2) begin
        while (!tiles[1].pe_active[pe]) pe++;
        half_row = (0 << 8) | (pe << 2);
        u_acc.backdoor_flip((n % ROW_BANKS) * BANK_ROWS + half_row, int'($urandom_range(38, 0)));
        u_acc.backdoor_flip(((n + 1) % ROW_BANKS) * BANK_ROWS + half_row, int'($urandom_range(38, 0
                            )));
        pe++;
      end
      pe = 5;
      while (!tiles[2].pe_active[pe]) pe++;
      half_row = (1 << 8) | (pe << 2);
      u_acc.backdoor_flip(3 * BANK_ROWS + half_row, 4);
      u_acc.backdoor_flip(3 * BANK_ROWS + half_row, 20);
      error_code.push_back(ERR_ACC_DED);
      error_addr.push_back(40'(3 * BANK_ROWS + half_row));
      skip_values_tile = 2;
      skip_values_pe = (int'(tiles[2].y0) + pe / 8) * 1000 + int'(tiles[2].x0) + pe % 8;
      hold_out = 1'b0;
      out_ready_pct = 80;
    end

    wait_done();
    if (scenario == "ecc" && ce_total != 10) begin
      $error("acc_ce counted %0d corrections, expected 10", ce_total);
      errors++;
    end
    if (scenario == "backpressure" && (sram_tiles == 0 || bypass_tiles == 0)) begin
      $error("routes not both taken: %0d through the SRAM, %0d bypassed", sram_tiles, bypass_tiles);
      errors++;
    end
    if (errors_seen != error_code.size()) begin
      $error("%0d of %0d expected error reports seen", errors_seen, error_code.size());
      errors++;
    end
    if (!ctl_if.acc_idle) begin
      $error("acc_idle low after the layer");
      errors++;
    end
    $display("tiles %0d: %0d through the SRAM, %0d bypassed, %0d cycles", tiles.size(), sram_tiles,
             bypass_tiles, cycle);
    errors += jnp_sva_pkg::failures;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
