// Checkers of the loop sequencer: stream handshakes, fetch slots and tile records.
module jnp_seq_sva
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          row_valid,
    input logic                          row_ready,
    input logic       [ SPAD_WORD_W-1:0] row_data,
    input word_meta_t                    row_meta,
    input logic                          word_valid,
    input logic                          word_ready,
    input logic       [ SPAD_WORD_W-1:0] word_data,
    input word_meta_t                    word_meta,
    input logic                          tile_valid,
    input logic                          tile_ready,
    input tile_t                         tile,
    input logic                          row_req_valid,
    input logic                          row_req_ready,
    input logic       [SPAD_WADDR_W-1:0] row_req_addr,
    input logic                          row_req_write,
    input logic                          word_req_valid,
    input logic                          word_req_ready,
    input logic       [SPAD_WADDR_W-1:0] word_req_addr,
    input logic                          word_req_write,
    input logic                          choice_valid,
    input logic                          choice_ready,
    input logic                          row_from_act,
    input logic                          row_from_wgt,
    input logic                          row_from_odd,
    input logic                          depthwise,
    input logic                          word_from_act,
    input logic                          word_from_wgt,
    input logic                          act_pop,
    input logic                          wgt_pop,
    input logic                          drop_valid,
    input logic       [   SPEC_ID_W-1:0] spec_issued,
    input logic       [   SPEC_ID_W-1:0] spec_decided,
    input logic                          act_cut,
    input logic                          wgt_cut,
    input logic                          act_high_first,
    input logic                          wgt_high_first,
    input logic       [   SPEC_ID_W-1:0] act_spec_id,
    input logic       [   SPEC_ID_W-1:0] wgt_spec_id,
    input logic                          act_valid,
    input logic                          wgt_valid,
    input logic                          spec_allowed,
    input logic                          emit,
    input logic                          emit_high_first,
    input logic                          emit_hold_lower,
    input logic                          act_hold_lower,
    input logic                          wgt_hold_lower,
    input logic                          act_waiting,
    input logic                          wgt_waiting,
    input logic                          act_decided,
    input logic                          wgt_decided
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // HANDSHAKES
  jnp_handshake_sva #(
      .WIDTH(SPAD_WORD_W + $bits(word_meta_t))
  ) u_row_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(row_valid),
      .ready(row_ready),
      .data ({row_data, row_meta})
  );

  jnp_handshake_sva #(
      .WIDTH(SPAD_WORD_W + $bits(word_meta_t))
  ) u_word_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(word_valid),
      .ready(word_ready),
      .data ({word_data, word_meta})
  );

  jnp_handshake_sva #(
      .WIDTH($bits(tile_t))
  ) u_tile_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(tile_valid),
      .ready(tile_ready),
      .data (tile)
  );

  jnp_handshake_sva #(
      .WIDTH(SPAD_WADDR_W + 1)
  ) u_row_req_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(row_req_valid),
      .ready(row_req_ready),
      .data ({row_req_addr, row_req_write})
  );

  jnp_handshake_sva #(
      .WIDTH(SPAD_WADDR_W + 1)
  ) u_word_req_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(word_req_valid),
      .ready(word_req_ready),
      .data ({word_req_addr, word_req_write})
  );

  // REQUESTS AND TILES
  reads_only_a :
  assert property ((row_req_valid || word_req_valid) |-> !row_req_write && !word_req_write)
  else begin
    jnp_sva_pkg::failures++;
    $error("the sequencer requested a write");
  end

  choice_taken_when_offered_a :
  assert property (choice_ready |-> choice_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("choice taken while none is offered");
  end

  // PATH SELECT
  one_walker_a :
  assert property (!(row_from_act && row_from_wgt) && !(word_from_act && word_from_wgt)
                   && !(row_from_act && word_from_act) && !(row_from_wgt && word_from_wgt))
  else begin
    jnp_sva_pkg::failures++;
    $error("a fetch port selects two walkers or a walker feeds two ports");
  end

  odd_rows_depthwise_a :
  assert property (row_from_odd |-> depthwise && !row_from_act && word_from_act)
  else begin
    jnp_sva_pkg::failures++;
    $error("odd patch rows on the row port outside a depthwise tile on the word port");
  end

  act_pop_routed_a :
  assert property (act_pop |-> row_from_act || word_from_act)
  else begin
    jnp_sva_pkg::failures++;
    $error("the activation walker finished a tile that no port was serving");
  end

  wgt_pop_routed_a :
  assert property (wgt_pop |-> row_from_wgt || word_from_wgt)
  else begin
    jnp_sva_pkg::failures++;
    $error("the weight walker finished a tile that no port was serving");
  end

  // EARLY TILE END
  decision_for_issued_tile_a :
  assert property (drop_valid |-> spec_decided != spec_issued)
  else begin
    jnp_sva_pkg::failures++;
    $error("a speculation decision arrived for a tile that was never issued");
  end

  cut_on_high_first_a :
  assert property ((!act_cut || act_valid && act_high_first)
                   && (!wgt_cut || wgt_valid && wgt_high_first))
  else begin
    jnp_sva_pkg::failures++;
    $error("a walker cuts a tile in merged order");
  end

  cut_same_tile_a :
  assert property (act_cut && wgt_cut |-> act_spec_id == wgt_spec_id)
  else begin
    jnp_sva_pkg::failures++;
    $error("the walkers cut different tiles");
  end

  // LOWER PASSES HELD
  hold_only_predicted_a :
  assert property (emit && emit_hold_lower |-> spec_allowed && emit_high_first)
  else begin
    jnp_sva_pkg::failures++;
    $error("a tile outside speculation was set to wait for its decision");
  end

  wait_only_predicted_a :
  assert property ((!act_waiting || act_valid && act_high_first && act_hold_lower && spec_allowed)
                   && (!wgt_waiting || wgt_valid && wgt_high_first && wgt_hold_lower
                       && spec_allowed))
  else begin
    jnp_sva_pkg::failures++;
    $error("a walker waits on a tile that was not predicted to drop");
  end

  act_wait_ends_on_decision_a :
  assert property (act_waiting && !act_decided |=> act_waiting)
  else begin
    jnp_sva_pkg::failures++;
    $error("the activation walker left its wait before the tile was decided");
  end

  wgt_wait_ends_on_decision_a :
  assert property (wgt_waiting && !wgt_decided |=> wgt_waiting)
  else begin
    jnp_sva_pkg::failures++;
    $error("the weight walker left its wait before the tile was decided");
  end

  no_cut_while_held_a :
  assert property ((!act_cut || !act_hold_lower) && (!wgt_cut || !wgt_hold_lower))
  else begin
    jnp_sva_pkg::failures++;
    $error("a tile that holds its lower passes was cut by a late decision");
  end

  tile_has_pixels_a :
  assert property (tile_valid |-> tile.pe_active != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile descriptor without active PEs");
  end

endmodule

module jnp_seq_fetch_sva
  import jnp_feed_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic [FETCH_COUNT_W-1:0] slot_count,
    input logic [FETCH_COUNT_W-1:0] data_count,
    input logic [FETCH_COUNT_W-1:0] in_flight,
    input logic                     rsp_valid,
    input logic                     pop,
    input logic                     head_fetch
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every read in flight and every word waiting holds a reserved slot
  slots_bound_a :
  assert property (disable iff (!rst_n || flush) slot_count <= FETCH_COUNT_W'(FETCH_DEPTH)
                   && {1'b0, data_count} + {1'b0, in_flight} <= {1'b0, slot_count})
  else begin
    jnp_sva_pkg::failures++;
    $error("fetch slots out of bounds: %0d slots, %0d words, %0d in flight", slot_count,
           data_count, in_flight);
  end

  response_expected_a :
  assert property (rsp_valid |-> in_flight != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("read data returned without a read in flight");
  end

  response_has_slot_a :
  assert property (rsp_valid && !flush |-> data_count < slot_count)
  else begin
    jnp_sva_pkg::failures++;
    $error("read data returned without a reserved slot");
  end

  data_before_pop_a :
  assert property (pop && head_fetch |-> data_count != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("fetched word passed on before its data returned");
  end

endmodule

module jnp_seq_queue_sva (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic full,
    input logic pop,
    input logic valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); queue_push_a :
  assert property (push |-> !full)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile record pushed into a full queue");
  end

  queue_pop_a :
  assert property (pop |-> valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("tile record popped from an empty queue");
  end

endmodule

// A tile whose lower passes come from the weight buffer must walk them all, so no decision
// may cut it or hold it.
module jnp_seq_wgt_sva
  import jnp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             walking,
    input logic             passes_held,
    input logic             cut,
    input logic             hold_lower,
    input logic             tile_valid,
    input logic             split,
    input logic [DIM_W-1:0] c0
);

  localparam int GROUP_BITS = $clog2(LANES);  // log2 of the channels of a weight group

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); replayed_uncut_a :
  assert property (walking && passes_held |-> !cut && !hold_lower)
  else begin
    jnp_sva_pkg::failures++;
    $error("a tile with replayed weight passes was cut or held for its decision");
  end

  // The upper walker forms its first channel as c0 | 16, which is c0 + 16 only when c0 is a
  // multiple of the 32-channel group. Both tiles of a layer's last super-tile are split, so
  // the second one starts 32 channels past a multiple of 64.
  split_tile_aligned_a :
  assert property (tile_valid && split |-> c0[GROUP_BITS-1:0] == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("split tile starts at channel %0d, not a multiple of %0d", c0, LANES);
  end

endmodule

// The pooling stage keeps open windows for one band of 8 output rows, which blocks of more than
// 8 rows would overrun. A split tile sends its upper weight lanes after every activation word,
// so all of its blocks must fit the patch buffer at once. The plan stays ready after its layer
// while the next layer's fields come in, so both are checked as the plan turns ready.
module jnp_seq_plan_sva
  import jnp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ready,
    input logic             pooled,
    input logic [      2:0] width_log2,
    input logic             split_weights,
    input logic             hold,
    input logic [DIM_W-1:0] blocks
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); pooled_block_rows_a :
  assert property ($rose(ready) && pooled |-> width_log2 >= 3'd3)
  else begin
    jnp_sva_pkg::failures++;
    $error("a pooled layer took blocks of more than 8 rows");
  end

  split_fits_a :
  assert property ($rose(ready) && split_weights |-> hold || blocks <= DIM_W'(2))
  else begin
    jnp_sva_pkg::failures++;
    $error("split weight groups in a layer whose blocks do not fit the patch buffer");
  end

endmodule

bind jnp_seq jnp_seq_sva u_seq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (ctl.flush),
    .row_valid      (row_out.valid),
    .row_ready      (row_out.ready),
    .row_data       (row_out.data),
    .row_meta       (row_out.meta),
    .word_valid     (word_out.valid),
    .word_ready     (word_out.ready),
    .word_data      (word_out.data),
    .word_meta      (word_out.meta),
    .tile_valid     (tile.valid),
    .tile_ready     (tile.ready),
    .tile           (tile.tile),
    .row_req_valid  (spad_row.req_valid),
    .row_req_ready  (spad_row.req_ready),
    .row_req_addr   (spad_row.req_addr),
    .row_req_write  (spad_row.req_write),
    .word_req_valid (spad_word.req_valid),
    .word_req_ready (spad_word.req_ready),
    .word_req_addr  (spad_word.req_addr),
    .word_req_write (spad_word.req_write),
    .choice_valid   (choice.valid),
    .choice_ready   (choice.ready),
    .row_from_act   (row_from_act),
    .row_from_wgt   (row_from_wgt),
    .row_from_odd   (row_from_odd),
    .depthwise      (plan.depthwise),
    .word_from_act  (word_from_act),
    .word_from_wgt  (word_from_wgt),
    .act_pop        (act_pop),
    .wgt_pop        (wgt_pop),
    .drop_valid     (spec.drop_valid),
    .spec_issued    (spec_issued),
    .spec_decided   (spec_decided),
    .act_cut        (act_cut),
    .wgt_cut        (wgt_cut),
    .act_high_first (act_tile.high_first),
    .wgt_high_first (wgt_tile.high_first),
    .act_spec_id    (act_tile.spec_id),
    .wgt_spec_id    (wgt_tile.spec_id),
    .act_valid      (act_valid),
    .wgt_valid      (wgt_valid),
    .spec_allowed   (spec_allowed),
    .emit           (emit),
    .emit_high_first(high_first),
    .emit_hold_lower(record.hold_lower),
    .act_hold_lower (act_tile.hold_lower),
    .wgt_hold_lower (wgt_tile.hold_lower),
    .act_waiting    (act_waiting),
    .wgt_waiting    (wgt_waiting),
    .act_decided    (act_decided),
    .wgt_decided    (wgt_decided)
);

bind jnp_seq_fetch jnp_seq_fetch_sva u_fetch_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .slot_count(slot_count),
    .data_count(data_count),
    .in_flight (in_flight),
    .rsp_valid (spad.rsp_valid),
    .pop       (pop),
    .head_fetch(head.fetch)
);

bind jnp_seq_queue jnp_seq_queue_sva u_queue_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .full (full),
    .pop  (pop),
    .valid(valid)
);

bind jnp_seq_wgt jnp_seq_wgt_sva u_wgt_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .walking    (state != WGT_IDLE),
    .passes_held(passes_held),
    .cut        (cut),
    .hold_lower (tile.hold_lower),
    .tile_valid (tile_valid),
    .split      (split),
    .c0         (tile.c0)
);

bind jnp_seq_plan jnp_seq_plan_sva u_plan_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (ready),
    .pooled       (pooled),
    .width_log2   (plan.width_log2),
    .split_weights(plan.split_weights),
    .hold         (plan.hold),
    .blocks       (plan.blocks)
);
