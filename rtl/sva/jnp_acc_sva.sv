// Assertions on the accumulator unit and its SRAM.
module jnp_acc_sva
  import jnp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   tile_valid,
    input logic                   tile_ready,
    input logic                   tile_mode_w,
    input logic                   rec_high_first,
    input logic      [       6:0] tile_pixels,
    input logic      [NUM_PE-1:0] tile_pe_active,
    input logic                   drain_ready,
    input logic                   drain_valid,     // head of the drain queue
    input logic                   drain_top,
    input logic                   out_valid,
    input logic                   out_ready,
    input out_beat_t              out_beat,
    input logic                   err_valid,
    input err_code_e              err_code,
    input logic                   ded_valid,
    input logic                   bypass_push,
    input logic                   sram_push,
    input logic                   drain_in,        // beat accepted from the PE array
    input logic                   drain_in_top,
    input logic                   drain_in_last,
    input logic                   decision,
    input logic                   out_push,
    input logic                   out_space,
    input logic                   write_push,
    input logic                   write_space,
    input logic                   region_push,
    input logic                   region_space,
    input logic                   meta_push,
    input logic                   meta_space,
    input logic                   tile_push,
    input logic                   tile_space,
    input logic                   rec_pop,
    input logic                   rec_valid
);

  logic in_tile;
  logic [3:0] top_rounds;  // top rounds accepted, less the decisions sent

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !tile_ready && !drain_ready)
  else begin
    jnp_sva_pkg::failures++;
    $error("a port accepts a transfer in reset");
  end

  // TILE DESCRIPTORS
  // Every tile has at least one active PE.
  a_top_pass_tile :
  assert property (drain_valid && drain_top && rec_valid |-> rec_high_first)
  else begin
    jnp_sva_pkg::failures++;
    $error("top-pass beat drained for a merged-order tile");
  end

  // The lanes of a mode W tile hold its pixels.
  a_tile_w_pixels :
  assert property (tile_valid && tile_mode_w |-> tile_pixels <= 7'(LANES))
  else begin
    jnp_sva_pkg::failures++;
    $error("mode W tile of %0d pixels", tile_pixels);
  end

  a_tile_active :
  assert property (tile_valid |-> tile_pe_active != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile without an active PE");
  end

  // OUTPUT HANDSHAKE
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("output beat withdrawn before ready");
  end

  a_out_stable :
  assert property (out_valid && !out_ready |=> $stable(out_beat))
  else begin
    jnp_sva_pkg::failures++;
    $error("output beat changed while waiting for ready");
  end

  a_out_lanes :
  assert property (out_valid |-> out_beat.lane_valid != '0 ||
                    out_beat.layer_last && out_beat.tile_first && out_beat.tile_last)
  else begin
    jnp_sva_pkg::failures++;
    $error("output beat without a valid channel that does not end the layer");
  end

  // TILE ORDER AT THE OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n || flush) in_tile <= 1'b0;
    else if (out_valid && out_ready) in_tile <= !out_beat.tile_last;
  end

  a_tile_first :
  assert property (out_valid |-> out_beat.tile_first == !in_tile)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile_first does not open the tile");
  end

  a_layer_last :
  assert property (out_valid && out_beat.layer_last |-> out_beat.tile_last)
  else begin
    jnp_sva_pkg::failures++;
    $error("layer_last without tile_last");
  end

  a_one_source :
  assert property (!(bypass_push && sram_push))
  else begin
    jnp_sva_pkg::failures++;
    $error("bypass and SRAM beats pushed in the same cycle");
  end

  // DECISION ORDER
  // The end of a tile frees the magnitude sums and the bias window of its decision, so no beat
  // after a top round arrives before that round's decision has been sent.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) top_rounds <= '0;
    else top_rounds <= top_rounds + 4'(drain_in && drain_in_top && drain_in_last) - 4'(decision);
  end

  a_decided_first :
  assert property (drain_in && !drain_in_top |-> top_rounds == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("a beat after a top round arrived before the round's decision");
  end

  // QUEUES WITHOUT BACKPRESSURE
  // These queues are pushed against credits, so a push into a full queue would be lost.
  a_out_space :
  assert property (out_push |-> out_space)
  else begin
    jnp_sva_pkg::failures++;
    $error("output queue overflow");
  end

  a_write_space :
  assert property (write_push |-> write_space)
  else begin
    jnp_sva_pkg::failures++;
    $error("write buffer overflow");
  end

  a_region_space :
  assert property (region_push |-> region_space)
  else begin
    jnp_sva_pkg::failures++;
    $error("region record overflow");
  end

  a_meta_space :
  assert property (meta_push |-> meta_space)
  else begin
    jnp_sva_pkg::failures++;
    $error("read tag overflow");
  end

  a_tile_space :
  assert property (tile_push |-> tile_space)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile queue overflow");
  end

  // PAIRING
  a_descriptor_first :
  assert property (rec_pop |-> rec_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile finished without its descriptor");
  end

  // ERRORS
  a_err_code :
  assert property (err_valid |-> err_code inside {ERR_ACC_DED, ERR_RESIDUE})
  else begin
    jnp_sva_pkg::failures++;
    $error("unexpected error code %0d", err_code);
  end

  // A double-bit error decoded from the SRAM is reported in the next cycle, also when a flush
  // has risen meanwhile.
  a_ded_reported :
  assert property (@(posedge clk) disable iff (!rst_n) ded_valid |=> err_valid &&
                   err_code == ERR_ACC_DED)
  else begin
    jnp_sva_pkg::failures++;
    $error("double-bit error of the accumulator SRAM not reported");
  end

endmodule

module jnp_acc_sram_sva
  import jnp_acc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  wr_valid,
    input logic                  wr_grant,
    input logic                  rd_valid,
    input logic                  rd_grant,
    input logic [HALF_LANES-1:0] rd_lanes
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every bank does the same access in a cycle, so one grant means one access per bank.
  a_one_access :
  assert property (!(wr_grant && rd_grant))
  else begin
    jnp_sva_pkg::failures++;
    $error("read and write granted in the same cycle");
  end

  a_grant_requested :
  assert property ((!wr_grant || wr_valid) && (!rd_grant || rd_valid))
  else begin
    jnp_sva_pkg::failures++;
    $error("grant without a request");
  end

  a_no_starve :
  assert property (rd_valid && wr_valid |-> wr_grant || rd_grant)
  else begin
    jnp_sva_pkg::failures++;
    $error("both ports waiting and neither granted");
  end

  // A read of a half beat without a used lane would skip the check of every word it returns.
  a_read_checked :
  assert property (rd_grant |-> rd_lanes != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("SRAM read granted without a lane that carries an output");
  end

endmodule


// Assertions on the speculation decisions.
module jnp_acc_spec_sva
  import jnp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              mag_valid,
    input logic              mag_ready,
    input logic [      31:0] mag_value,
    input logic              mag_last,
    input logic              sums_full,     // the sums of the write slot are still in use
    input logic              sums_pop,
    input logic              sums_empty,
    input logic              beat_take,
    input logic              beat_hold,
    input logic              lower_take,    // a beat of a high-first tile's lower round
    input logic              drop_valid,
    input logic [NUM_PE-1:0] drop,
    input logic [       6:0] dropped,
    input logic              tile_dropped,
    input logic              mode_a_take,   // a mode A beat taken
    input logic [       2:0] c0_low         // low bits of that tile's first channel
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush); sums_refused :
  assert property (mag_valid && sums_full |-> !mag_ready)
  else begin
    jnp_sva_pkg::failures++;
    $error("magnitude sum taken with every slot in use");
  end

  mag_hold :
  assert property (mag_valid && !mag_ready |=> mag_valid && $stable(mag_value) && $stable(mag_last))
  else begin
    jnp_sva_pkg::failures++;
    $error("magnitude sum changed while held");
  end

  sums_underflow :
  assert property (sums_pop |-> !sums_empty)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile ended without magnitude sums");
  end

  // The lower round does not read the sums or the bias window.
  held_take :
  assert property (beat_take && !lower_take |-> !beat_hold)
  else begin
    jnp_sva_pkg::failures++;
    $error("beat taken while its sums were missing");
  end

  drop_count :
  assert property (drop_valid |-> dropped == 7'($countones(drop)))
  else begin
    jnp_sva_pkg::failures++;
    $error("GROUPS_DROPPED increment differs from the decision");
  end

  whole_tile_decided :
  assert property (tile_dropped |-> drop_valid && drop != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile_dropped without a dropped group");
  end

  // Mode A lanes read the bias table in runs of eight channels.
  mode_a_aligned :
  assert property (mode_a_take |-> c0_low == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("mode A tile starts at channel offset %0d", c0_low);
  end

  count_only_on_decision :
  assert property (!drop_valid |-> dropped == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("GROUPS_DROPPED increment without a decision");
  end

endmodule

bind jnp_acc_spec jnp_acc_spec_sva u_spec_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .mag_valid   (mag_valid),
    .mag_ready   (mag_ready),
    .mag_value   (mag_value),
    .mag_last    (mag_last),
    .sums_full   (sums_complete[sums_write]),
    .sums_pop    (sums_pop),
    .sums_empty  (!sums_complete[sums_read]),
    .beat_take   (beat_take),
    .beat_hold   (beat_hold),
    .lower_take  (tile.high_first && !beat.top_pass),
    .drop_valid  (drop_valid),
    .drop        (drop),
    .dropped     (dropped),
    .tile_dropped(tile_dropped),
    .mode_a_take (beat_take && !tile.mode_w && tile.high_first),
    .c0_low      (tile.c0[2:0])
);

// Assertions on the bias windows.
module jnp_acc_bias_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       req_valid,
    input logic       req_ready,
    input logic [9:0] req_window,
    input logic       fwd_valid,
    input logic       load_active,
    input logic       slots_full,
    input logic       tile_push,
    input logic       release_empty  // a tile leaves a bank that has no users
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_window))
  else begin
    jnp_sva_pkg::failures++;
    $error("bias window request withdrawn or changed before ready");
  end

  response_requested :
  assert property (fwd_valid |-> load_active)
  else begin
    jnp_sva_pkg::failures++;
    $error("bias entry without an outstanding request");
  end

  slot_room :
  assert property (tile_push |-> !slots_full)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile accepted with every tile slot in use");
  end

  users_counted :
  assert property (!release_empty)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile released a bank without users");
  end

endmodule

bind jnp_acc_bias jnp_acc_bias_sva u_bias_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_window   (req_window),
    .fwd_valid    (fwd_valid),
    .load_active  (load_active),
    .slots_full   (write_ptr - read_ptr == (PTR_W + 1)'(TILE_SLOTS)),
    .tile_push    (tile_push),
    .release_empty(head_end && head_eligible && bank_users[head_bank] == '0)
);

// ACCUMULATOR UNIT
bind jnp_acc jnp_acc_sva u_acc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .tile_valid    (tile.valid),
    .tile_ready    (tile.ready),
    .tile_mode_w   (tile.tile.mode_w),
    .rec_high_first(rec.tile.high_first),
    .tile_pixels   (tile.tile.pixels),
    .tile_pe_active(tile.tile.pe_active),
    .drain_ready   (drain.ready),
    .drain_valid   (beat_valid),
    .drain_top     (beat.top_pass),
    .out_valid     (out.valid),
    .out_ready     (out.ready),
    .out_beat      (out.beat),
    .err_valid     (err.valid),
    .err_code      (err.code),
    .ded_valid     (ded_valid),
    .bypass_push   (p1_valid && !p1_sram && p1_emit),
    .sram_push     (meta_pop),
    .drain_in      (drain.valid && drain.ready),
    .drain_in_top  (drain.beat.top_pass),
    .drain_in_last (drain.beat.tile_last),
    .decision      (spec.drop_valid),
    .out_push      (out_push),
    .out_space     (u_out.in_ready),
    .write_push    (write_push),
    .write_space   (u_writes.in_ready),
    .region_push   (u_regions.in_valid),
    .region_space  (u_regions.in_ready),
    .meta_push     (u_meta.in_valid),
    .meta_space    (u_meta.in_ready),
    .tile_push     (u_intake.u_queue.in_valid),
    .tile_space    (u_intake.u_queue.in_ready),
    .rec_pop       (rec_pop),
    .rec_valid     (rec_valid)
);

bind jnp_acc_sram jnp_acc_sram_sva u_sram_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_grant(wr_grant),
    .rd_valid(rd_valid),
    .rd_grant(rd_grant),
    .rd_lanes(rd_lanes)
);
