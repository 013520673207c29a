// Accumulator unit: drain collection, residue check, bypass and the accumulator SRAM.
module jnp_acc
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_ctl_if.acc   ctl,
          jnp_stats_if.acc stats,
          jnp_err_if.src   err,
          jnp_tile_if.acc  tile,
          jnp_drain_if.acc drain,
          jnp_spec_if.acc  spec,
          jnp_mag_if.acc   mag,
          jnp_bias_if.acc  bias,
          jnp_out_if.acc   out
);

  localparam int BEAT_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int WRITE_DEPTH = 2;
  localparam int META_DEPTH = OUT_DEPTH;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int CREDIT_W = OUT_COUNT_W + 2;
  localparam int SLOT_W = REGION_W + PE_IDX_W + 1;
  localparam int DED_INDEX_W = ACC_ROW_W + $clog2(ACC_BANKS);

  typedef struct packed {
    logic [SLOT_W-1:0]                 slot;      // region, PE, upper beat
    logic [DRAIN_LANES-1:0][ACC_W-1:0] values;
    logic                              write;
    logic                              half1;     // lanes 8 to 15 hold valid outputs
    logic [ROTATE_W-1:0]               rotate;
    logic                              tile_end;
  } write_entry_t;

  typedef struct packed {
    tile_rec_t           rec;
    logic [REGION_W-1:0] region;
  } region_rec_t;

  typedef struct packed {
    out_beat_t beat;   // values not yet filled in
    logic      half1;
  } read_meta_t;

  logic                                                    flush;
  logic                                                    spec_hold;  // magnitude sums are late
  logic                                                    lower_round;

  // TILE QUEUE
  logic                                                    rec_valid;
  tile_rec_t                                               rec;
  logic                                                    rec_pop;
  logic                                                    intake_busy;

  // DRAIN QUEUE
  logic                                                    beat_valid;
  drain_beat_t                                             beat;
  logic                                                    beat_pop;
  logic         [ $clog2(BEAT_DEPTH+1)-1:0]                beat_count;

  // COLLECTION
  logic                                                    tile_started;
  logic                                                    tile_sram;
  logic         [             REGION_W-1:0]                tile_region;
  logic         [              BEATS_W-1:0]                tile_emitted;
  out_beat_t                                               meta;
  logic                                                    emits;
  logic                                                    route_sram;
  logic                                                    start_sram;
  logic                                                    out_credit;
  logic         [             CREDIT_W-1:0]                out_reserved;

  // STAGE P1
  logic                                                    p1_valid;
  logic                                                    p1_sram;
  logic                                                    p1_emit;
  logic                                                    p1_tile_end;
  logic                                                    p1_half1;
  logic         [             ROTATE_W-1:0]                p1_rotate;
  logic         [               SLOT_W-1:0]                p1_slot;
  out_beat_t                                               p1_beat;

  // WRITE BUFFER
  write_entry_t                                            write_in;
  logic                                                    write_push;
  logic                                                    write_valid;
  write_entry_t                                            write_head;
  logic                                                    write_pop;
  logic         [$clog2(WRITE_DEPTH+1)-1:0]                write_count;
  logic                                                    write_half;
  logic                                                    wr_valid;
  logic                                                    wr_grant;
  logic         [            ACC_ROW_W-1:0]                wr_row;
  logic         [             ROTATE_W-1:0]                wr_rotate;
  logic         [           HALF_LANES-1:0][    ACC_W-1:0] wr_data;

  // REGIONS
  region_rec_t                                             region_in;
  logic                                                    region_valid;
  region_rec_t                                             region_head;
  logic                                                    region_pop;
  logic         [               REGION_W:0]                region_count;
  logic                                                    region_push;  // tile started last cycle
  logic         [             REGION_W-1:0]                region_next;
  logic         [               REGION_W:0]                committed;
  logic                                                    commit;

  // READOUT
  logic                                                    rd_active;
  logic         [               NUM_PE-1:0]                rd_mask;  // PEs or mode W pixels left
  logic         [                      1:0]                rd_inner;  // beat of the PE or pixel
  logic                                                    rd_mode_w;
  logic         [            ACC_BANKS-1:0][ACC_ROW_W-1:0] rd_rows;
  logic         [             ROTATE_W-1:0]                rd_rotate;
  logic         [           HALF_LANES-1:0]                rd_lanes;
  logic                                                    rd_half;
  logic                                                    rd_first;
  logic         [             PE_IDX_W-1:0]                rd_pe;
  out_beat_t                                               rd_meta;
  logic                                                    rd_half1;
  logic                                                    rd_beat_last;
  logic                                                    rd_start;
  logic                                                    rd_valid;
  logic                                                    rd_grant;
  logic                                                    rd_beat_done;
  read_meta_t                                              meta_in;
  logic                                                    meta_valid;
  read_meta_t                                              meta_head;
  logic                                                    meta_pop;
  logic         [ $clog2(META_DEPTH+1)-1:0]                meta_count;

  // SRAM RETURN
  logic                                                    ret_valid;
  logic         [           HALF_LANES-1:0][    ACC_W-1:0] ret_data;
  logic                                                    ret_high;
  logic         [           HALF_LANES-1:0][    ACC_W-1:0] ret_low;
  logic                                                    sram_busy;
  logic         [                      3:0]                ce_count;
  logic                                                    ded_valid;
  logic         [          DED_INDEX_W-1:0]                ded_index;
  logic         [                      3:0]                ded_extra;

  // OUTPUT QUEUE
  logic                                                    out_push;
  out_beat_t                                               out_in;
  logic         [          OUT_COUNT_W-1:0]                out_count;

  // RESIDUE AND ERRORS
  logic                                                    fail_valid;
  logic         [           ERR_ADDR_W-1:0]                fail_addr;
  logic                                                    residue_busy;
  logic                                                    residue_pending;
  logic         [           ERR_ADDR_W-1:0]                pending_addr;

  assign flush = ctl.flush;

  // TILE INTAKE
  jnp_acc_intake u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .out_base  (ctl.cfg.out_base),
      .out_h     (ctl.cfg.out_h),
      .out_w     (ctl.cfg.out_w),
      .out_c     (ctl.cfg.out_c),
      .out_prec  (ctl.cfg.out_prec),
      .wgt_prec  (ctl.cfg.wgt_prec),
      .tile_valid(tile.valid),
      .tile_ready(tile.ready),
      .tile      (tile.tile),
      .head_valid(rec_valid),
      .head      (rec),
      .head_pop  (rec_pop),
      .busy      (intake_busy)
  );

  // DRAIN INTAKE
  jnp_fifo #(
      .WIDTH($bits(drain_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (drain.valid),
      .in_ready (drain.ready),
      .in_data  (drain.beat),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .count    (beat_count)
  );

  // ROUTING
  // A mode A tile passes straight to the post-processor unless an earlier tile is still in the
  // SRAM or the output queue is full when its first beat arrives. Then the whole tile goes
  // through the SRAM. A mode W tile drains by channel and leaves by pixel, so it is always
  // transposed in the SRAM. A high-first tile drains twice, and its first round, the top-pass
  // partial sums, serves only the decision and the residue check. The second round holds the
  // whole sums and is routed like any other tile.
  logic [DRAIN_LANES-1:0] beat_pixels;  // mode W pixels of the beat inside the output
  logic [DRAIN_LANES-1:HALF_LANES] beat_used_high;

  assign meta = beat_meta(
      rec.tile.y0,
      rec.tile.x0,
      rec.tile.width_log2,
      rec.tile.c0,
      rec.lanes,
      beat.pe,
      {
        1'b0, beat.upper
      }
  );
  assign beat_pixels = beat.upper ? rec.pixel_mask[PIXELS_W-1:DRAIN_LANES] :
      rec.pixel_mask[DRAIN_LANES-1:0];
  assign beat_used_high = rec.tile.mode_w ? beat_pixels[DRAIN_LANES-1:HALF_LANES] :
      meta.lane_valid[DRAIN_LANES-1:HALF_LANES];
  assign emits = rec.tile.pe_active[beat.pe] &&
      (rec.tile.mode_w ? beat_pixels != '0 : meta.lane_valid != '0);

  assign start_sram = region_count != '0 || region_push || rd_active || meta_count != '0 ||
      !out_credit || rec.tile.mode_w;
  assign route_sram = tile_started ? tile_sram : start_sram;

  assign out_reserved = CREDIT_W'(out_count) + CREDIT_W'(meta_count) +
      CREDIT_W'(p1_valid && !p1_sram && p1_emit);
  assign out_credit = out_reserved < CREDIT_W'(OUT_DEPTH);

  // The lower round of a high-first tile is never held for the speculation unit, whose sums and
  // bias window served the top round. Its last beat may come after the layer's last output, and
  // the next layer's start frees the bias banks.
  assign lower_round = rec.tile.high_first && !beat.top_pass;

  always_comb begin
    beat_pop = 1'b0;
    if (beat_valid && rec_valid && !flush && (!spec_hold || lower_round)) begin
      if (beat.top_pass) beat_pop = 1'b1;
      else if (!route_sram) beat_pop = out_credit || !emits;
      else
        beat_pop = write_count + 2'(p1_valid && p1_sram) < 2'(WRITE_DEPTH) &&
          (tile_started ||
           region_count + (REGION_W + 1)'(region_push) < (REGION_W + 1)'(REGIONS));
    end
  end

  assign rec_pop = beat_pop && beat.tile_last && !beat.top_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tile_started <= 1'b0;
      tile_sram    <= 1'b0;
      tile_region  <= '0;
      tile_emitted <= '0;
      region_next  <= '0;
    end else if (beat_pop && !beat.top_pass) begin
      tile_started <= !beat.tile_last;
      if (!tile_started) begin
        tile_sram   <= start_sram;
        tile_region <= region_next;
        if (start_sram) region_next <= region_next + 1'b1;
      end
      if (beat.tile_last) tile_emitted <= '0;
      else if (emits) tile_emitted <= tile_emitted + 1'b1;
    end
  end

  // STAGE P1
  always_ff @(posedge clk) begin
    if (!rst_n || flush) p1_valid <= 1'b0;
    else p1_valid <= beat_pop && !beat.top_pass;
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      p1_sram <= route_sram;
      p1_emit <= emits;
      p1_tile_end <= beat.tile_last;
      p1_half1 <= beat_used_high != '0;
      p1_rotate <= rec.tile.mode_w ? beat.pe[ROTATE_W-1:0] : '0;
      p1_slot <= {tile_started ? tile_region : region_next, beat.pe, beat.upper};
      p1_beat <= meta;
      p1_beat.values <= beat.values;
      p1_beat.tile_first <= tile_emitted == '0;
      p1_beat.tile_last <= tile_emitted + 1'b1 == rec.out_beats;
      p1_beat.layer_last <= tile_emitted + 1'b1 == rec.out_beats && rec.tile.layer_last;
    end
  end

  // REGION RECORDS
  // This queue, the write buffer, the read tags and the output queue are pushed against credits,
  // so their in_ready is left open. The entry is pushed a cycle after the first beat of its tile
  // to keep the beat decision off the queue's head register. The pending push counts as taken.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) region_push <= 1'b0;
    else region_push <= beat_pop && !beat.top_pass && !tile_started && start_sram;
  end

  always_ff @(posedge clk) begin
    region_in.rec    <= rec;
    region_in.region <= region_next;
  end

  jnp_fifo #(
      .WIDTH($bits(region_rec_t)),
      .DEPTH(REGIONS)
  ) u_regions (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (region_push),
      .in_ready (),
      .in_data  (region_in),
      .out_valid(region_valid),
      .out_ready(region_pop),
      .out_data (region_head),
      .count    (region_count)
  );

  // WRITE BUFFER
  // An inactive last beat still passes as an entry without a write, so the tile is committed.
  assign write_push = p1_valid && p1_sram && (p1_emit || p1_tile_end);

  always_comb begin
    write_in          = '0;
    write_in.slot     = p1_slot;
    write_in.values   = p1_beat.values;
    write_in.write    = p1_emit;
    write_in.half1    = p1_half1;
    write_in.rotate   = p1_rotate;
    write_in.tile_end = p1_tile_end;
  end

  jnp_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (write_push),
      .in_ready (),
      .in_data  (write_in),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_head),
      .count    (write_count)
  );

  assign wr_valid = write_valid && write_head.write;
  assign write_pop = write_valid &&
      (!write_head.write || (wr_grant && (write_half || !write_head.half1)));
  assign commit = write_pop && write_head.tile_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) write_half <= 1'b0;
    else if (write_pop) write_half <= 1'b0;
    else if (wr_grant) write_half <= 1'b1;
  end

  // READOUT
  // Tiles leave the SRAM in order, and a tile is read only after its last write. A mode A tile
  // is read by PE and a mode W tile by pixel, each with up to four beats of 16 channels.
  logic rd_pop;

  assign rd_mode_w = region_head.rec.tile.mode_w;

  always_comb begin
    rd_pe = '0;
    for (int p = NUM_PE - 1; p >= 0; p--) begin
      if (rd_mask[p]) rd_pe = PE_IDX_W'(p);
    end
  end

  assign rd_meta = beat_meta(
      region_head.rec.tile.y0,
      region_head.rec.tile.x0,
      region_head.rec.tile.width_log2,
      region_head.rec.tile.c0,
      region_head.rec.lanes,
      rd_pe,
      rd_inner
  );
  assign rd_half1 = rd_meta.lane_valid[DRAIN_LANES-1:HALF_LANES] != '0;
  assign rd_beat_last = (rd_mask & ~(NUM_PE'(1) << rd_pe)) == '0 &&
      rd_inner == region_head.rec.inner_last;

  // A tile without active PEs or pixels has nothing to read and leaves its record at once. When
  // it ends the layer, as the last mode W tiles of a block past the output do, it sends one beat
  // without valid lanes behind every earlier beat, so that the post-processor sees layer_last.
  logic [NUM_PE-1:0] rd_start_mask;
  logic              rd_empty_last;
  logic              empty_push;

  assign rd_start_mask = rd_mode_w ? NUM_PE'(region_head.rec.pixel_mask) :
      region_head.rec.tile.pe_active;
  assign rd_empty_last = rd_start_mask == '0 && region_head.rec.tile.layer_last;
  assign rd_start = !rd_active && region_valid && committed != '0 &&
      !(p1_valid && !p1_sram) && (!rd_empty_last || meta_count == '0 && out_credit);
  assign empty_push = rd_start && rd_empty_last;
  assign rd_valid = rd_active && (rd_half || out_credit);
  assign rd_beat_done = rd_grant && (rd_half || !rd_half1);
  assign rd_pop = rd_beat_done && rd_beat_last || rd_start && rd_start_mask == '0;
  assign region_pop = rd_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_active <= 1'b0;
      rd_half   <= 1'b0;
      committed <= '0;
    end else begin
      committed <= committed + (REGION_W + 1)'(commit) - (REGION_W + 1)'(rd_pop);
      if (rd_start) begin
        rd_active <= rd_start_mask != '0;
        rd_mask   <= rd_start_mask;
        rd_inner  <= '0;
        rd_half   <= 1'b0;
        rd_first  <= 1'b1;
      end else if (rd_grant) begin
        rd_half <= !rd_beat_done;
        if (rd_beat_done) begin
          rd_first <= 1'b0;
          if (rd_inner != region_head.rec.inner_last) begin
            rd_inner <= rd_inner + 1'b1;
          end else begin
            rd_inner       <= '0;
            rd_mask[rd_pe] <= 1'b0;
          end
          if (rd_beat_last) rd_active <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    meta_in                 = '0;
    meta_in.beat            = rd_meta;
    meta_in.beat.tile_first = rd_first;
    meta_in.beat.tile_last  = rd_beat_last;
    meta_in.beat.layer_last = rd_beat_last && region_head.rec.tile.layer_last;
    meta_in.half1           = rd_half1;
  end

  jnp_fifo #(
      .WIDTH($bits(read_meta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rd_grant && !rd_half),
      .in_ready (),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta_head),
      .count    (meta_count)
  );

  // ACCUMULATOR SRAM
  assign wr_row = {write_head.slot, write_half};
  assign wr_rotate = write_head.rotate;
  assign wr_data = write_half ? write_head.values[DRAIN_LANES-1:HALF_LANES] :
      write_head.values[HALF_LANES-1:0];

  // READ ROWS
  // A mode W value of channel p and pixel i sits in bank (i + p) mod 8, so that both the
  // channel's drain and the pixel's readout touch eight different banks.
  always_comb begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      if (rd_mode_w) begin
        rd_rows[b] = {
          region_head.region,
          rd_inner,
          rd_half,
          ROTATE_W'(b) - rd_pe[ROTATE_W-1:0],
          rd_pe[ROTATE_W+1:ROTATE_W]
        };
      end else begin
        rd_rows[b] = {region_head.region, rd_pe, rd_inner[0], rd_half};
      end
    end
  end

  assign rd_rotate = rd_mode_w ? rd_pe[ROTATE_W-1:0] : '0;
  assign rd_lanes = rd_half ? rd_meta.lane_valid[DRAIN_LANES-1:HALF_LANES] :
      rd_meta.lane_valid[HALF_LANES-1:0];

  jnp_acc_sram u_sram (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .wr_valid (wr_valid),
      .wr_grant (wr_grant),
      .wr_row   (wr_row),
      .wr_rotate(wr_rotate),
      .wr_data  (wr_data),
      .rd_valid (rd_valid),
      .rd_grant (rd_grant),
      .rd_rows  (rd_rows),
      .rd_rotate(rd_rotate),
      .rd_lanes (rd_lanes),
      .ret_valid(ret_valid),
      .ret_data (ret_data),
      .ce_count (ce_count),
      .ded_valid(ded_valid),
      .ded_index(ded_index),
      .ded_extra(ded_extra),
      .busy     (sram_busy)
  );

  // READ ASSEMBLY
  assign meta_pop = ret_valid && meta_valid && (ret_high || !meta_head.half1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) ret_high <= 1'b0;
    else if (ret_valid) ret_high <= !meta_pop;
  end

  always_ff @(posedge clk) begin
    if (ret_valid && !ret_high) ret_low <= ret_data;
  end

  // OUTPUT QUEUE
  always_comb begin
    out_push = 1'b0;
    out_in   = p1_beat;
    if (meta_pop) begin
      out_push = 1'b1;
      out_in   = meta_head.beat;
      if (meta_head.half1) out_in.values = {ret_data, ret_low};
      else out_in.values = {(HALF_LANES * ACC_W)'(0), ret_data};
    end else if (empty_push) begin
      out_push          = 1'b1;
      out_in            = rd_meta;
      out_in.lane_valid = '0;
      out_in.tile_first = 1'b1;
      out_in.tile_last  = 1'b1;
      out_in.layer_last = 1'b1;
    end else if (p1_valid && !p1_sram && p1_emit) begin
      out_push = 1'b1;
    end
  end

  jnp_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (out_push),
      .in_ready (),
      .in_data  (out_in),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out.beat),
      .count    (out_count)
  );

  // RESIDUE CHECK
  jnp_acc_residue u_residue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (beat_pop),
      .in_values (beat.values),
      .in_pe_last(beat.pe_last),
      .in_lane   (beat.lane_res),
      .in_wrap   (beat.wrap_res),
      .in_fault  (beat.res_fault),
      .in_last   (beat.tile_last),
      .in_addr   (rec.err_addr),
      .fail_valid(fail_valid),
      .fail_addr (fail_addr),
      .busy      (residue_busy)
  );

  // ERROR REPORT
  // A double-bit error wins a cycle shared with a residue failure, which follows one cycle later.
  // A flush does not clear the report, because a detection made before or in its first cycle
  // still counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid       <= 1'b0;
      err.code        <= ERR_NONE;
      err.addr        <= '0;
      err.extra       <= '0;
      residue_pending <= 1'b0;
    end else begin
      err.valid <= ded_valid || fail_valid || residue_pending;
      if (ded_valid) begin
        err.code  <= ERR_ACC_DED;
        err.addr  <= AXI_ADDR_W'(ded_index);
        err.extra <= ded_extra;
        if (fail_valid && !residue_pending) residue_pending <= 1'b1;
      end else if (residue_pending) begin
        err.code        <= ERR_RESIDUE;
        err.addr        <= AXI_ADDR_W'(pending_addr);
        err.extra       <= 4'(fail_valid);
        residue_pending <= 1'b0;
      end else if (fail_valid) begin
        err.code  <= ERR_RESIDUE;
        err.addr  <= AXI_ADDR_W'(fail_addr);
        err.extra <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ded_valid && fail_valid && !residue_pending) pending_addr <= fail_addr;
  end

  // COUNTERS
  assign stats.acc_ce = ce_count;

  // SPECULATION
  jnp_acc_spec u_spec (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .start            (ctl.start),
      .cfg              (ctl.cfg),
      .mag_valid        (mag.valid),
      .mag_value        (mag.mag),
      .mag_last         (mag.last),
      .mag_ready        (mag.ready),
      .tile_push        (tile.valid && tile.ready),
      .push_tile        (tile.tile),
      .req_valid        (bias.req_valid),
      .req_ready        (bias.req_ready),
      .req_window       (bias.req_window),
      .fwd_valid        (bias.valid),
      .fwd_channel      (bias.fwd.channel),
      .fwd_bias         (bias.fwd.bias),
      .fwd_mult_positive(bias.fwd.mult_positive),
      .fwd_last         (bias.last),
      .beat_take        (beat_pop),
      .beat             (beat),
      .tile             (rec.tile),
      .pixel_mask       (rec.pixel_mask),
      .beat_hold        (spec_hold),
      .drop_valid       (spec.drop_valid),
      .drop             (spec.drop),
      .tile_dropped     (spec.tile_dropped),
      .dropped          (stats.groups_dropped)
  );

  // IDLE
  assign ctl.acc_idle = !intake_busy && beat_count == '0 && !tile_started && !p1_valid &&
      write_count == '0 && region_count == '0 && !region_push && !rd_active && meta_count == '0 &&
      !sram_busy && out_count == '0 && !residue_busy && !ded_valid && !err.valid &&
      !residue_pending;

  // BACKDOOR
`ifndef SYNTHESIS
  task automatic backdoor_flip(input int word_index, input int bit_index);
    u_sram.backdoor_flip(word_index, bit_index);
  endtask
`endif
endmodule
