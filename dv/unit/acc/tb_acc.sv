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
    int                first;     // index of the tile's first expected beat
    int                count;
    int                beat_end;  // drained beats up to the tile's last
    logic [NUM_PE-1:0] active;
  } tile_info_t;

  string scenario;
  string test_name;
  int errors = 0;
  int cycle = 0;
  int out_ready_pct;
  int drain_pct;
  bit hold_out;
  bit all_tiles;  // issue the mode W tiles that lie wholly past the output, as the sequencer does
  int late_starts = 0;  // layer ends taken before the tile's last drained beat
  int starts_sent = 0;
  bit random_sram;  // start every SRAM word from a random code, as silicon powers up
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
  int extra_error;  // index of the error report that counts one further bank
  int beat_limit;  // drained beats stop here when not negative
  int tops_closed;  // top rounds taken since the last flush
  int top_fail_tile;  // high-first tile with a damaged top-round value
  bit value_fail;  // the lane failure tile carries a damaged value instead of a damaged lane
  int mode_w_chunks;  // channel chunks of the next layer in mode W, in order, or negative
  bit drain_after_sums;  // drained beats wait for the first set of magnitude sums
  bit flush_q;  // flush was high at the last clock edge
  logic mag_ready_q;
  int bias_requests = 0;

  always @(posedge clk) begin
    if (bias_if.req_valid === 1'b1 && bias_if.req_ready) bias_requests++;
  end
  int mag_sets;  // tiles whose sums have all left
  int mag_count;
  int mag_late;  // cycles between the end of one set and the next
  int mag_pause;
  int owed_waits;  // cycles a high-first beat waited for sets owed to ended tiles
  int full_cycles;  // cycles with three ended tiles owing their sets
  int decisions;
  int dropped_total;
  int tile_sent;
  int beat_sent;
  int out_tile;
  int out_in_tile;
  int ce_total;
  int sram_tiles;
  int bypass_tiles;
  int skip_values_pe;  // beats of this PE in out_tile are not compared
  int skip_values_tile;
  int ded_tile;  // tile of the damaged SRAM word, which must not finish before the flush

  // RATE
  int top_first;
  int top_last;
  int lower_first;
  int out_end;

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
                           input int lane_fail_tile, input int fault_tile, input int aprec = -1,
                           input int w_pct = 0, input int hf_pct = 0);
    /*verilator no_inline_task*/
    int group;
    int tile_w;
    int tile_h;
    int width_log2;
    int pixels_w;
    int chunk_count;
    if (aprec < 0) aprec = wprec;
    pixels_w = elems_of(aprec);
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
    chunk_count = 0;
    for (int ty = 0; ty < height; ty += tile_h) begin
      for (int tx = 0; tx < width; tx += tile_w) begin
        for (int chunk = 0; chunk < channels; chunk += NUM_PE) begin
          bit chunk_w;
          if (mode_w_chunks >= 0) chunk_w = chunk_count < mode_w_chunks;
          else chunk_w = w_pct > 0 && int'($urandom_range(99, 0)) < w_pct;
          chunk_count++;
          if (chunk_w) begin
            for (int s = 0; s < NUM_PE / pixels_w; s++) begin
              int y0;
              int x0;
              y0 = rows_of_64 ? ty : ty + s * pixels_w / tile_w;
              x0 = rows_of_64 ? tx + s * pixels_w : tx;
              if (all_tiles || y0 < height && x0 < width) begin
                add_tile_w(y0, x0, rows_of_64 ? $clog2(pixels_w) : width_log2, pixels_w, chunk,
                           clip_channels, lane_fail_tile, fault_tile, hf_pct);
              end
            end
            continue;
          end
          for (int c0 = chunk; c0 < chunk + NUM_PE && c0 < channels; c0 += group) begin
            tile_t      t;
            tile_info_t ti;
            int         order      [NUM_PE];
            int         beat_count;
            int         lane_total;
            int         fail_pe;
            int         first_beat;
            first_beat   = beats.size();
            t            = '0;
            t.high_first = hf_pct > 0 && int'($urandom_range(99, 0)) < hf_pct;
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
            if (t.high_first && tiles.size() == top_fail_tile) begin
              error_code.push_back(ERR_RESIDUE);
              error_addr.push_back(tile_addr(t));
            end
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
                  if (value_fail && tiles.size() == lane_fail_tile && p == fail_pe && g == 0)
                    b.values[j][0] = ~b.values[j][0];
                end
                b.pe_last = upper == (group > 16 ? 1 : 0);
                if (b.pe_last) begin
                  b.wrap_res = 2'($urandom_range(2, 0));
                  b.lane_res = 2'(mod3(value_res + int'(b.wrap_res)));
                  if (!value_fail && tiles.size() == lane_fail_tile && p == fail_pe)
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
            if (t.high_first) split_high_first(first_beat, tiles.size() == top_fail_tile);
            info[info.size()-1].beat_end = beats.size();
            tiles.push_back(t);
          end
        end
      end
    end
    tiles[tiles.size()-1].layer_last = 1'b1;
    ctl_if.cfg                       = '0;
    ctl_if.cfg.out_h                 = DIM_W'(height);
    ctl_if.cfg.out_w                 = DIM_W'(width);
    ctl_if.cfg.out_c                 = DIM_W'(channels);
    ctl_if.cfg.wgt_prec              = prec_e'(wprec);
    ctl_if.cfg.act_prec              = prec_e'(aprec);
    ctl_if.cfg.out_prec              = prec_e'(oprec);
    ctl_if.cfg.out_base              = SPAD_ADDR_W'(out_base);
  endtask

  // Mode W tile: PE p holds channel c0 + p and its lanes hold the tile's pixels, so every drained
  // beat is one channel of 16 pixels and every output beat one pixel of 16 channels.
  task automatic add_tile_w(input int y0, input int x0, input int width_log2, input int pixels,
                            input int c0, input bit clip_channels, input int lane_fail_tile,
                            input int fault_tile, input int hf_pct);
    /*verilator no_inline_task*/
    tile_t                  t;
    tile_info_t             ti;
    int                     order      [NUM_PE];
    logic       [ACC_W-1:0] values     [NUM_PE] [32];
    int                     beat_count;
    int                     fail_pe;
    int                     uppers;
    int                     first_beat;
    first_beat   = beats.size();
    t            = '0;
    t.mode_w     = 1'b1;
    t.high_first = hf_pct > 0 && int'($urandom_range(99, 0)) < hf_pct;
    t.y0         = DIM_W'(y0);
    t.x0         = DIM_W'(x0);
    t.width_log2 = 3'(width_log2);
    t.pixels     = 7'(pixels);
    t.c0         = DIM_W'(c0);
    t.channels   = 7'(clip_channels && out_c - c0 < NUM_PE ? out_c - c0 : NUM_PE);
    for (int p = 0; p < NUM_PE; p++) t.pe_active[p] = p < int'(t.channels) && c0 + p < out_c;
    ti.first  = expected.size();
    ti.active = t.pe_active;
    if (t.high_first && tiles.size() == top_fail_tile) begin
      error_code.push_back(ERR_RESIDUE);
      error_addr.push_back(tile_addr(t));
    end
    if (tiles.size() == lane_fail_tile || tiles.size() == fault_tile) begin
      residue_fail.push_back(tiles.size());
      error_code.push_back(ERR_RESIDUE);
      error_addr.push_back(tile_addr(t));
    end
    fail_pe = int'($urandom_range(NUM_PE - 1, 0));
    uppers  = pixels > DRAIN_LANES ? 2 : 1;

    // drain order
    for (int p = 0; p < NUM_PE; p++) order[p] = p;
    order.shuffle();
    for (int n = 0; n < NUM_PE; n++) begin
      int p;
      int value_res;
      p = order[n];
      value_res = 0;
      for (int upper = 0; upper < uppers; upper++) begin
        drain_beat_t b;
        b = '0;
        b.pe    = PE_IDX_W'(p);
        b.upper = upper[0];
        for (int j = 0; j < DRAIN_LANES; j++) begin
          int i;
          i = upper * DRAIN_LANES + j;
          b.values[j] = i < pixels ? ACC_W'($urandom) : '0;
          value_res += mod3(longint'($signed(b.values[j])));
          if (value_fail && tiles.size() == lane_fail_tile && p == fail_pe && i == 0)
            b.values[j][0] = ~b.values[j][0];
          values[p][i] = b.values[j];
        end
        b.pe_last = upper == uppers - 1;
        if (b.pe_last) begin
          b.wrap_res = 2'($urandom_range(2, 0));
          b.lane_res = 2'(mod3(value_res + int'(b.wrap_res)));
          if (!value_fail && tiles.size() == lane_fail_tile && p == fail_pe)
            b.lane_res = 2'((b.lane_res + 1) % 3);
          if (tiles.size() == fault_tile && p == fail_pe) b.res_fault = 1'b1;
        end
        b.tile_last = n == NUM_PE - 1 && b.pe_last;
        beats.push_back(b);
      end
    end

    // output beats, pixel by pixel
    beat_count = 0;
    for (int i = 0; i < pixels; i++) begin
      int y;
      int x;
      y = y0 + (i >> width_log2);
      x = x0 + (i & ((1 << width_log2) - 1));
      if (y >= out_h || x >= out_w) continue;
      for (int group = 0; group < NUM_PE / DRAIN_LANES; group++) begin
        out_beat_t o;
        o    = '0;
        o.y  = DIM_W'(y);
        o.x  = DIM_W'(x);
        o.c0 = DIM_W'(c0 + group * DRAIN_LANES);
        for (int j = 0; j < DRAIN_LANES; j++) begin
          int p;
          p = group * DRAIN_LANES + j;
          o.lane_valid[j] = p < int'(t.channels) && c0 + p < out_c;
          o.values[j] = values[p][i];
        end
        if (o.lane_valid != '0) begin
          expected.push_back(o);
          matched.push_back(1'b0);
          beat_count++;
        end
      end
    end
    ti.count = beat_count;
    info.push_back(ti);
    if (t.high_first) split_high_first(first_beat, tiles.size() == top_fail_tile);
    info[info.size()-1].beat_end = beats.size();
    tiles.push_back(t);
  endtask

  // A high-first tile drains twice in the same PE order. The top round holds the top-pass sums P
  // and the lower round the whole sums P + L, which are the tile's outputs. Each round carries
  // residue lanes of its own, and those of the lower round cover the whole group.
  task automatic split_high_first(input int first, input bit corrupt_top);
    /*verilator no_inline_task*/
    drain_beat_t lower     [$];
    int          value_res;
    int          fail_beat;
    while (beats.size() > first) lower.push_front(beats.pop_back());
    fail_beat = corrupt_top ? int'($urandom_range(lower.size() - 1, 0)) : -1;

    // top round
    value_res = 0;
    foreach (lower[n]) begin
      drain_beat_t b;
      b = lower[n];
      for (int j = 0; j < DRAIN_LANES; j++) begin
        b.values[j] = lower[n].values[j] - ACC_W'($urandom);
        value_res += mod3(longint'($signed(b.values[j])));
      end
      // damaged after its residue is counted
      if (n == fail_beat) b.values[0][0] = ~b.values[0][0];
      b.top_pass  = 1'b1;
      b.res_fault = 1'b0;
      if (b.pe_last) begin
        b.wrap_res = 2'($urandom_range(2, 0));
        b.lane_res = 2'(mod3(value_res + int'(b.wrap_res)));
        value_res  = 0;
      end
      beats.push_back(b);
    end

    // lower round
    foreach (lower[n]) beats.push_back(lower[n]);
  endtask

  // OUTPUT CHECK
  task automatic check_out(input out_beat_t o);
    /*verilator no_inline_task*/
    int found;
    int first;
    while (out_tile < info.size() && info[out_tile].count == 0 && !tiles[out_tile].layer_last)
      out_tile++;
    if (out_tile < info.size() && info[out_tile].count == 0) begin
      if (o.lane_valid != '0 || !o.tile_first || !o.tile_last || !o.layer_last) begin
        $error(
            "tile %0d: the empty last tile sent lane_valid %h tile_first %0b tile_last %0b layer_last %0b",
            out_tile, o.lane_valid, o.tile_first, o.tile_last, o.layer_last);
        errors++;
      end
      out_tile++;
      return;
    end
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

    // The post-processor may start the next layer on layer_last while beats of PEs outside the
    // output still drain. The start frees the bias banks, and the rest of the tile must still pass.
    if (o.layer_last && tiles[out_tile].high_first && beat_sent < info[out_tile].beat_end) begin
      late_starts++;
    end
    if (out_in_tile == info[out_tile].count) begin
      out_tile++;
      out_in_tile = 0;
    end
  endtask

  // NEXT LAYER START
  always @(posedge clk) begin
    ctl_if.start <= late_starts != starts_sent;
    starts_sent  <= late_starts;
  end

  // DRIVERS
  // Descriptors run ahead of the drained beats, as the sequencer sends them before the tile drains.
  // The PE array holds every beat after a top round until the unit has sent that round's decision.
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (tile_if.valid && tile_ready_q) tile_sent++;
      if (drain_if.valid && drain_ready_q) begin
        if (drain_if.beat.top_pass && drain_if.beat.tile_last) tops_closed++;
        beat_sent++;
      end
      if (!(tile_if.valid && !tile_ready_q)) begin
        tile_if.valid = tile_sent < tiles.size() && $urandom_range(3, 0) != 0;
        if (tile_sent < tiles.size()) tile_if.tile = tiles[tile_sent];
      end
      if (!(drain_if.valid && !drain_ready_q)) begin
        drain_if.valid = beat_sent < beats.size() && $urandom_range(99, 0) < drain_pct &&
            (beat_limit < 0 || beat_sent < beat_limit) &&
            (beats[beat_sent].top_pass || tops_closed == decisions) &&
            (!drain_after_sums || mag_sets > 0);
        if (beat_sent < beats.size()) drain_if.beat = beats[beat_sent];
      end
      if (flush_q) begin
        tile_if.valid  = 1'b0;
        drain_if.valid = 1'b0;
        tops_closed    = 0;
      end
      out_if.ready = !hold_out && $urandom_range(99, 0) < out_ready_pct;
    end
  end

  // MAGNITUDE SUMS
  // Every tile sends 16 sums after its descriptor, and the unit may hold
  // them while four tiles wait.
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (mag_if.valid && mag_ready_q) begin
        if (mag_if.last) mag_sets++;
        if (mag_if.last) mag_pause = mag_late;
        mag_count = mag_if.last ? 0 : mag_count + 1;
      end
      if (mag_pause > 0) mag_pause--;
      if (!(mag_if.valid && !mag_ready_q)) begin
        mag_if.valid = mag_sets < tile_sent && mag_pause == 0 && $urandom_range(3, 0) != 0;
        mag_if.index = 6'(mag_count);
        mag_if.mag   = $urandom_range(1000, 0);
        mag_if.last  = mag_count == 15;
      end
      if (flush_q) begin
        mag_if.valid = 1'b0;
        mag_sets = tile_sent;
        mag_count = 0;
      end
    end
  end

  // MONITORS
  always @(negedge clk) begin
    if (rst_n) begin
      tile_ready_q = tile_if.ready;
      mag_ready_q  = mag_if.ready;
      flush_q      = ctl_if.flush;
      if (ctl_if.flush) decisions = 0;
      if (spec_if.drop_valid) decisions++;
      dropped_total += int'(stats_if.groups_dropped);
      if (u_acc.u_spec.beat_hold && u_acc.u_spec.tile.high_first && u_acc.u_spec.sums_owed != '0)
        owed_waits++;
      if (u_acc.u_spec.sums_owed == 2'd3) full_cycles++;
      drain_ready_q = drain_if.ready;
      if (drain_if.valid && drain_if.ready) begin
        if (drain_if.beat.top_pass && lower_first < 0) begin
          if (top_first < 0) top_first = cycle;
          top_last = cycle;
        end else if (!drain_if.beat.top_pass && lower_first < 0) begin
          lower_first = cycle;
        end
      end
      if (out_if.valid && out_if.ready && out_if.beat.tile_last && out_end < 0) out_end = cycle;
      if (out_if.valid && out_if.ready) check_out(out_if.beat);
      ce_total += int'(stats_if.acc_ce);
      if (err_if.valid) begin
        if (errors_seen < error_code.size() && err_if.code == error_code[errors_seen] &&
            err_if.addr == error_addr[errors_seen] &&
            err_if.extra == 4'(errors_seen == extra_error)) begin
          errors_seen++;
        end else begin
          $error("unexpected error report: code %0d addr %0h extra %0d", err_if.code, err_if.addr,
                 err_if.extra);
          errors++;
        end
      end
      if (u_acc.beat_pop && !u_acc.beat.top_pass && !u_acc.tile_started) begin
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
    /*verilator no_inline_task*/
    while (out_tile < info.size() || beat_sent < beats.size()) @(posedge clk);
    for (int n = 0; n < 100 && !ctl_if.acc_idle; n++) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "bypass";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"acc_", scenario};
    out_ready_pct    = 100;
    drain_pct        = 100;
    hold_out         = 1'b0;
    all_tiles        = $test$plusargs("all_tiles");
    random_sram      = $test$plusargs("random_sram");
    skip_values_tile = -1;
    skip_values_pe   = -1;
    tile_sent        = 0;
    tile_ready_q     = 1'b0;
    drain_ready_q    = 1'b0;
    beat_sent        = 0;
    out_tile         = 0;
    out_in_tile      = 0;
    errors_seen      = 0;
    extra_error      = -1;
    beat_limit       = -1;
    tops_closed      = 0;
    top_fail_tile    = -1;
    value_fail       = 1'b0;
    mode_w_chunks    = -1;
    drain_after_sums = 1'b0;
    ded_tile         = 0;
    top_first        = -1;
    top_last         = -1;
    lower_first      = -1;
    out_end          = -1;
    ce_total         = 0;
    sram_tiles       = 0;
    bypass_tiles     = 0;
    ctl_if.cfg       = '0;
    ctl_if.flush     = 1'b0;
    tile_if.valid    = 1'b0;
    tile_if.tile     = '0;
    drain_if.valid   = 1'b0;
    drain_if.beat    = '0;
    out_if.ready     = 1'b0;
    mag_ready_q      = 1'b0;
    mag_sets         = 0;
    mag_pause        = 0;
    owed_waits       = 0;
    full_cycles      = 0;
    if (!$value$plusargs("mag_late=%d", mag_late)) mag_late = 0;
    mag_count         = 0;
    decisions         = 0;
    dropped_total     = 0;
    mag_if.valid      = 1'b0;
    mag_if.index      = '0;
    mag_if.mag        = '0;
    mag_if.last       = 1'b0;
    bias_if.valid     = 1'b0;
    bias_if.fwd       = '0;
    bias_if.last      = 1'b0;
    bias_if.req_ready = 1'b1;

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
      "mode_w": begin
        int aprec;
        if (!$value$plusargs("act_prec=%d", aprec)) aprec = 0;
        add_layer(13, 11, 100, 1, 1, 1'b0, 1'b1, -1, -1, aprec, 100);
        out_ready_pct = 70;
        drain_pct = 80;
      end
      "mixed_w": begin
        if ($test$plusargs("blocks")) add_layer(10, 12, 40, 2, 0, 1'b0, 1'b1, -1, -1, 2, 50);
        else add_layer(3, 90, 72, 0, 2, 1'b1, 1'b0, -1, -1, 1, 50);
        out_ready_pct = 60;
        drain_pct = 90;
      end
      "high_first": begin
        int aprec;
        int w_pct;
        int hf_pct;
        if (!$value$plusargs("act_prec=%d", aprec)) aprec = 1;
        if (!$value$plusargs("w_pct=%d", w_pct)) w_pct = 0;
        if (!$value$plusargs("hf_pct=%d", hf_pct)) hf_pct = 60;
        add_layer(12, 10, 72, 1, 1, 1'b0, 1'b1, -1, -1, aprec, w_pct, hf_pct);
        out_ready_pct = 70;
        drain_pct = 80;
      end
      // Tile 2 has a damaged value in its lower round, tile 5 a fault flag in its lower round and
      // tile 7 a damaged value in its top round.
      "residue_hf": begin
        value_fail    = 1'b1;
        top_fail_tile = 7;
        add_layer(9, 9, 40, 0, 1, 1'b0, 1'b1, 2, 5, 1, 30, 100);
        out_ready_pct = 50;
      end
      // Tile 0 stops after its top round and is flushed, then in the middle of its lower round.
      // With a damaged SRAM word, the first block is in mode W and the second in mode A, and the
      // output is held until every tile is in the SRAM.
      "abort_hf": begin
        if ($test$plusargs("ded")) begin
          mode_w_chunks = 1;
          hold_out      = 1'b1;
        end else begin
          beat_limit = NUM_PE;
        end
        add_layer(8, 16, 16, 1, 1, 1'b0, 1'b1, -1, -1, 1, 0, 100);
      end
      // One mode A high-first tile of 64 PEs with two beats each, drained once its sums are in.
      "rate_hf": begin
        drain_after_sums = 1'b1;
        add_layer(8, 8, 32, 0, 1, 1'b0, 1'b1, -1, -1, 1, 0, 100);
      end
      "residue_w": begin
        add_layer(9, 9, 80, 1, 1, 1'b0, 1'b1, 1, 4, 0, 100);
        out_ready_pct = 50;
      end
      // OUT_C of 39 leaves mode W tiles with 39 active PEs and mode A tiles with 7 lanes.
      "partial_channels": begin
        add_layer(16, 20, 39, 0, 1, 1'b0, 1'b1, -1, -1, 1, 60, 40);
        out_ready_pct = 60;
        drain_pct = 80;
      end
      // A 2x2 output of 43 channels leaves 4 active PEs in each 8x8 tile and 3 lanes in the last
      // channel group. Every tile is high-first, and the layer follows a plain one.
      "sparse_hf": begin
        add_layer(5, 6, 24, 1, 1, 1'b0, 1'b1, -1, -1, 1, 0, 0);
        add_layer(2, 2, 43, 2, 0, 1'b0, 1'b1, -1, -1, 1, 0, 100);
        out_ready_pct = 60;
        drain_pct = 90;
      end
      default:  $fatal(1, "unknown scenario %s", scenario);
    endcase

    // RANDOM SRAM START
    if (random_sram) begin
      for (int word = 0; word < ROW_BANKS * BANK_ROWS; word++) begin
        u_acc.u_sram.backdoor_write(word, ACC_CODE_W'({$urandom, $urandom}));
      end
    end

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
      if ($test$plusargs("two_banks")) begin
        // a second bank of the same half beat fails too, and only the lower one is reported
        u_acc.backdoor_flip(6 * BANK_ROWS + half_row, 1);
        u_acc.backdoor_flip(6 * BANK_ROWS + half_row, 30);
        extra_error = error_code.size() - 1;
      end
      skip_values_tile = 2;
      skip_values_pe = (int'(tiles[2].y0) + pe / 8) * 1000 + int'(tiles[2].x0) + pe % 8;
      hold_out = 1'b0;
      out_ready_pct = 80;
    end

    if (scenario == "abort_hf") begin
      int word;
      int waited;
      for (int stop = 0; stop < ($test$plusargs("ded") ? 1 : 2); stop++) begin
        if (stop > 0) begin
          add_layer(8, 16, 16, 1, 1, 1'b0, 1'b1, -1, -1, 1, 0, 100);
          beat_limit = NUM_PE + 20;
        end
        if ($test$plusargs("ded")) begin
          while (beat_sent < beats.size()) @(posedge clk);
          repeat (60) @(posedge clk);
          if (sram_tiles != tiles.size()) begin
            $error("%0d of %0d tiles went to the SRAM", sram_tiles, tiles.size());
            errors++;
          end

          // A double-bit error in a stored lower-round word. Tile 0 has four beats in the held
          // output queue, so its pixel 4 is still unread. A mode W value of channel c and pixel i
          // lies in bank (i + c) mod 8, row {region, c, i / 16, i / 8 mod 2}, and a mode A value of
          // PE p and channel c in bank c mod 8, row {region, p, c / 16, c / 8 mod 2}.
          if ($test$plusargs("ded_at_flush")) begin
            ded_tile       = 4;
            word           = 3 * BANK_ROWS + (4 << 8);
            skip_values_pe = int'(tiles[4].y0) * 1000 + int'(tiles[4].x0);
          end else begin
            ded_tile       = 0;
            word           = (4 + 5) % ROW_BANKS * BANK_ROWS + (5 << 2);
            skip_values_pe = int'(tiles[0].y0) * 1000 + int'(tiles[0].x0) + 4;
          end
          skip_values_tile = ded_tile;
          u_acc.backdoor_flip(word, 4);
          u_acc.backdoor_flip(word, 20);
          error_code.push_back(ERR_ACC_DED);
          error_addr.push_back(40'(word));
          hold_out = 1'b0;
          waited   = 0;
          if ($test$plusargs("ded_at_flush")) begin
            // The flush rises in the cycle after the read decodes the damaged word, and the
            // detection must still be reported.
            do begin
              @(negedge clk);
              waited++;
            end while (!(u_acc.u_sram.r2_valid && u_acc.u_sram.uncorrectable != '0) &&
                       waited < 2000);
            if (waited >= 2000) begin
              $error("the readout never decoded the damaged word");
              errors++;
            end
            @(posedge clk);
            #1;
            ctl_if.flush = 1'b1;
            repeat (8) @(posedge clk);
          end
          while (errors_seen == 0 && waited < 2000) begin
            @(posedge clk);
            waited++;
          end
          if (errors_seen == 0) begin
            $error("no ACC_DED report from the readout");
            errors++;
          end
        end else begin
          while (beat_sent < beat_limit) @(posedge clk);
          repeat (60) @(posedge clk);
        end
        if (out_tile > ded_tile) begin
          $error("tile %0d finished before the flush", ded_tile);
          errors++;
        end

        // flush
        @(posedge clk);
        #1;
        ctl_if.flush = 1'b1;
        repeat (4) @(posedge clk);
        #1;
        if (!ctl_if.acc_idle) begin
          $error("acc_idle low while flushing");
          errors++;
        end
        ctl_if.flush = 1'b0;
        tiles.delete();
        beats.delete();
        expected.delete();
        matched.delete();
        info.delete();
        residue_fail.delete();
        error_code.delete();
        error_addr.delete();
        tile_sent        = 0;
        beat_sent        = 0;
        out_tile         = 0;
        out_in_tile      = 0;
        errors_seen      = 0;
        beat_limit       = -1;
        mag_sets         = 0;
        mag_count        = 0;
        sram_tiles       = 0;
        bypass_tiles     = 0;
        skip_values_tile = -1;
      end

      // a clean layer
      mode_w_chunks = -1;
      add_layer(9, 11, 40, 0, 1, 1'b0, 1'b1, -1, -1, 1, 40, 60);
    end

    wait_done();
    if (scenario == "ecc" && ce_total != 10) begin
      $error("acc_ce counted %0d corrections, expected 10", ce_total);
      errors++;
    end
    if (scenario != "ecc" && ce_total != 0) begin
      $error("acc_ce counted %0d corrections without an injected error", ce_total);
      errors++;
    end
    // The top round is taken at a beat a cycle, 128 cycles. The lower round leaves at a beat a
    // cycle too, behind the drain queue, stage P1 and the output queue, so its last output beat
    // is taken 128 + 3 cycles after its first beat entered. One cycle of slack gives 132.
    if (scenario == "rate_hf") begin
      $display("top round %0d cycles, lower round to the last output beat %0d cycles",
               top_last - top_first + 1, out_end - lower_first + 1);
      if (top_first < 0 || top_last - top_first + 1 > 128) begin
        $error("top round of 128 beats took %0d cycles", top_last - top_first + 1);
        errors++;
      end
      if (lower_first < 0 || out_end < 0 || out_end - lower_first + 1 > 132) begin
        $error("lower round of 128 beats left in %0d cycles, bound 132", out_end - lower_first + 1);
        errors++;
      end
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
    $display("%0d cycles of high-first beats held for sets owed to ended tiles", owed_waits);
    $display("%0d cycles with three ended tiles owing their sets", full_cycles);
    $display("%0d next-layer starts before the last drained beat", late_starts);
    if (scenario == "sparse_hf" && late_starts == 0) begin
      $error("no layer end came before its tile's last drained beat");
      errors++;
    end
    if ($test$plusargs("expect_full") && full_cycles == 0) begin
      $error("no three ended tiles owed their sets at once");
      errors++;
    end
    if ($test$plusargs("expect_owed") && owed_waits == 0) begin
      $error("no high-first beat met a set owed to an ended tile");
      errors++;
    end
    // No layer of this bench enables speculation, so no bias window is ever requested.
    if (bias_requests != 0) begin
      $error("%0d bias window requests without speculation", bias_requests);
      errors++;
    end
    // Without forwarded biases no output qualifies, but every high-first tile since the last flush
    // gets its decision.
    begin
      int high_first_tiles;
      high_first_tiles = 0;
      foreach (tiles[i]) high_first_tiles += int'(tiles[i].high_first);
      $display("%0d decisions for %0d high-first tiles", decisions, high_first_tiles);
      if (dropped_total != 0 || decisions != high_first_tiles) begin
        $error("%0d decisions and %0d drops, expected %0d and none", decisions, dropped_total,
               high_first_tiles);
        errors++;
      end
    end
    errors += jnp_sva_pkg::failures;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
