// Checkers of the distribution network: ring flow control, credits, lanes and buffers.
module jnp_dist_sva
  import jnp_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 flush,
    input logic [            1:0]               row_valid,
    input logic                                 ring_ok,
    input logic [QUEUE_LANES-1:0]               q_valid,
    input logic [QUEUE_LANES-1:0][PE_IDX_W-1:0] q_pe,
    input logic                                 row_in_ready,
    input logic                                 word_in_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); rows_with_ring_ok_a :
  assert property (row_valid != '0 |-> ring_ok)
  else begin
    jnp_sva_pkg::failures++;
    $error("ring rows sent while ring_ok is low");
  end

  rows_in_order_a :
  assert property (row_valid[1] |-> row_valid[0])
  else begin
    jnp_sva_pkg::failures++;
    $error("row 1 sent without row 0");
  end

  for (genvar a = 0; a < QUEUE_LANES; a++) begin : g_lane
    for (genvar b = a + 1; b < QUEUE_LANES; b++) begin : g_other
      distinct_pe_a :
      assert property (q_valid[a] && q_valid[b] |-> q_pe[a] != q_pe[b])
      else begin
        jnp_sva_pkg::failures++;
        $error("lanes %0d and %0d both fill PE %0d", a, b, q_pe[a]);
      end
    end
  end

  flush_drains_a :
  assert property (flush |-> row_in_ready && word_in_ready)
  else begin
    jnp_sva_pkg::failures++;
    $error("words refused during a flush");
  end

endmodule

module jnp_dist_patch_sva
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic [QUEUE_DEPTH-1:0] credit_level  [NUM_PE],
    input logic [     NUM_PE-1:0] spend,
    input logic [     NUM_PE-1:0] q_pop,
    input logic                   take,
    input logic                   first,
    input logic                   last,
    input logic [            1:0] half_full,
    input logic                   write_half,
    input logic                   read_half,
    input logic                   issue,
    input logic                   hold,
    input logic                   at_start,
    input logic                   at_end,
    input logic                   direct_take,
    input logic                   read_idle,
    input logic [            3:0] replay,
    input logic [            3:0] replays,
    input logic                   fill_take,
    input logic                   weights_valid,
    input logic                   data_valid,
    input logic [            8:0] blocks_written,
    input logic [            8:0] read_block,
    input logic                   write_done,
    input logic                   split,
    input logic                   odd_take,
    input logic                   odd_full,
    input logic [            7:0] word_banks,
    input logic [            7:0] odd_banks,
    input logic                   marker_pop,
    input logic                   pass_held,
    input logic                   read_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // CREDITS
  // A level is a thermometer, so it can never count more than QUEUE_DEPTH credits.
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    logic [2:0] credit;

    assign credit = 3'($countones(credit_level[p]));

    credit_level_a :
    assert property ((credit_level[p] & (credit_level[p] + 1'b1)) == '0)
    else begin
      jnp_sva_pkg::failures++;
      $error("PE %0d holds a credit level of %b", p, credit_level[p]);
    end

    credit_spent_a :
    assert property (spend[p] |-> credit != '0)
    else begin
      jnp_sva_pkg::failures++;
      $error("queue word sent to PE %0d without a credit", p);
    end

    credit_returned_a :
    assert property (q_pop[p] |-> credit - 3'(spend[p]) < 3'(QUEUE_DEPTH))
    else begin
      jnp_sva_pkg::failures++;
      $error("PE %0d returned a credit it did not hold", p);
    end
  end

  // PATCH HALVES
  write_free_half_a :
  assert property (take |-> !half_full[write_half])
  else begin
    jnp_sva_pkg::failures++;
    $error("patch word written into a full half");
  end

  read_full_half_a :
  assert property (issue |-> half_full[read_half]
      || (write_half == read_half || write_done) && blocks_written > read_block)
  else begin
    jnp_sva_pkg::failures++;
    $error("queue words read from a block that is not written");
  end

  // MODE W WORDS AND HELD HALVES
  direct_after_patch_a :
  assert property (direct_take |-> read_idle && half_full == '0 && !take)
  else begin
    jnp_sva_pkg::failures++;
    $error("mode W word passed while mode A words wait in the patch buffer");
  end

  replay_bound_a :
  assert property (issue |-> replay <= replays)
  else begin
    jnp_sva_pkg::failures++;
    $error("held half issued for tile %0d of %0d", replay, replays);
  end

  // HELD WEIGHTS
  fill_after_patch_a :
  assert property (fill_take |-> read_idle && half_full == '0 && !take)
  else begin
    jnp_sva_pkg::failures++;
    $error("held weight word buffered while mode A words wait in the patch buffer");
  end

  weights_alone_a :
  assert property (weights_valid |-> !data_valid && !direct_take)
  else begin
    jnp_sva_pkg::failures++;
    $error("held weights and other queue words delivered in the same cycle");
  end

  patch_order_a :
  assert property (take |-> (first == at_start) && (last ? at_end : !at_end || hold))
  else begin
    jnp_sva_pkg::failures++;
    $error("patch word order differs from the plan: first %b last %b", first, last);
  end

  // PASS MARKERS
  // A marker names a block of a held top pass, so that pass must be whole in the half it reads.
  marker_on_held_a :
  assert property (marker_pop |-> pass_held && read_full)
  else begin
    jnp_sva_pkg::failures++;
    $error("pass marker taken while the read half holds no whole high-first top pass");
  end

  // ODD ROW WRITE PATH
  odd_only_split_a :
  assert property (odd_take |-> split && !odd_full)
  else begin
    jnp_sva_pkg::failures++;
    $error("odd patch row written outside a split patch or into a full half");
  end

  one_write_a_bank_a :
  assert property ((word_banks & odd_banks) == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("both patch write paths wrote one bank in the same cycle");
  end

endmodule

module jnp_dist_patch_odd_sva (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic take,
    input logic last,
    input logic at_end
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); odd_order_a :
  assert property (take |-> last == at_end)
  else begin
    jnp_sva_pkg::failures++;
    $error("odd patch rows end at a word other than the plan's last");
  end

endmodule

module jnp_dist_weights_sva
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  fill_take,
    input logic [WEIGHT_ROW_W:0] fill_rows,
    input logic [WEIGHT_ROW_W:0] written,
    input logic [WEIGHT_ROW_W:0] released,
    input logic [WEIGHT_ROW_W:0] read_row,
    input logic [           3:0] replay,
    input logic [           3:0] replays,
    input logic                  issue
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); fill_room_a :
  assert property (fill_take |-> (WEIGHT_ROW_W + 1)'(fill_rows - released) < (WEIGHT_ROW_W + 1)'(WEIGHT_ROWS))
  else begin
    jnp_sva_pkg::failures++;
    $error("held weight written over a row that a tile still reads");
  end

  read_written_a :
  assert property (issue |-> (WEIGHT_ROW_W + 1)'(read_row - released) < (WEIGHT_ROW_W + 1)'(written - released))
  else begin
    jnp_sva_pkg::failures++;
    $error("weight row %0d read before it was written", read_row);
  end

  replay_count_a :
  assert property (issue |-> replay <= replays)
  else begin
    jnp_sva_pkg::failures++;
    $error("held weights replayed for tile %0d of %0d", replay, replays);
  end

endmodule

module jnp_dist_rows_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        take,
    input logic        last,
    input logic        depthwise,
    input logic [ 5:0] lane,
    input logic [ 5:0] group_size,
    input logic [ 5:0] mag_size,
    input logic        mag_valid,
    input logic [ 5:0] mag_index,
    input logic [31:0] mag_value,
    input logic        mag_last,
    input logic        mag_ready,
    input logic        sums_end,
    input logic        tile_end,
    input logic [ 5:0] stored,
    input logic [ 5:0] ram_words,
    input logic [ 1:0] head_words,
    input logic        reading,
    input logic        head_push
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); group_size_a :
  assert property (take |-> (last == (depthwise || lane == group_size - 1'b1)) && lane < group_size)
  else begin
    jnp_sva_pkg::failures++;
    $error("transposer group of the wrong size ends at lane %0d", lane);
  end

  mag_index_a :
  assert property (mag_valid && $past(
      mag_valid && mag_ready && !mag_last
  ) |-> mag_index == $past(
      mag_index
  ) + 1'b1)
  else begin
    jnp_sva_pkg::failures++;
    $error("magnitude sums of a tile out of order");
  end

  mag_last_a :
  assert property (mag_valid |-> mag_last == ((mag_index + 1'b1) % mag_size == '0))
  else begin
    jnp_sva_pkg::failures++;
    $error("magnitude sum %0d marked last %b", mag_index, mag_last);
  end

  mag_hold_a :
  assert property (mag_valid && !mag_ready |=> mag_valid && $stable(
      {mag_index, mag_value, mag_last}
  ))
  else begin
    jnp_sva_pkg::failures++;
    $error("magnitude sum %0d changed while held", $past(mag_index));
  end

  // ONE SET PER TILE
  logic summed;  // the open tile has started its set
  logic set_out;  // a set is still leaving

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      summed  <= 1'b0;
      set_out <= 1'b0;
    end else begin
      if (take) summed <= (summed || sums_end) && !tile_end;
      if (take && sums_end) set_out <= 1'b1;
      else if (mag_valid && mag_ready && mag_last) set_out <= 1'b0;
    end
  end

  one_set_per_tile_a :
  assert property (take && sums_end |-> !summed)
  else begin
    jnp_sva_pkg::failures++;
    $error("a second set of magnitude sums in one tile");
  end

  set_before_tile_end_a :
  assert property (take && tile_end |-> summed || sums_end)
  else begin
    jnp_sva_pkg::failures++;
    $error("a tile ended without its magnitude sums");
  end

  set_started_a :
  assert property (take && sums_end |-> !set_out || mag_valid && mag_ready && mag_last)
  else begin
    jnp_sva_pkg::failures++;
    $error("a set of magnitude sums started over one still leaving");
  end

  sums_only_in_set_a :
  assert property (mag_valid |-> set_out)
  else begin
    jnp_sva_pkg::failures++;
    $error("a magnitude sum outside a set");
  end

  // WORD BUFFER
  buffer_count_a :
  assert property (stored <= 6'd32 && stored == ram_words + 6'(head_words) + 6'(reading))
  else begin
    jnp_sva_pkg::failures++;
    $error("word buffer holds %0d words, %0d stored, %0d at the head, %0d read", stored, ram_words,
           head_words, reading);
  end

  head_room_a :
  assert property (head_push |-> head_words != 2'd2)
  else begin
    jnp_sva_pkg::failures++;
    $error("word pushed into a full head");
  end

endmodule

bind jnp_dist jnp_dist_sva u_dist_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (ctl.flush),
    .row_valid    (ring.row_valid),
    .ring_ok      (ring.ring_ok),
    .q_valid      (ring.q_valid),
    .q_pe         (ring.q_pe),
    .row_in_ready (row_in.ready),
    .word_in_ready(word_in.ready)
);

bind jnp_dist_patch jnp_dist_patch_sva u_patch_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .credit_level(u_credits.level),
    .spend(spend),
    .q_pop(q_pop),
    .take(take),
    .first(word_in.meta.first),
    .last(word_in.meta.last),
    .half_full(half_full),
    .write_half(write_half),
    .read_half(read_half),
    .issue(issue),
    .hold(word_in.meta.tag[TAG_HOLD]),
    .at_start(block_start && u_walker.fill_base == '0),
    .at_end(next_plane == '0 && row_end),
    .direct_take(direct_take),
    .read_idle(state == READ_IDLE),
    .replay(replay),
    .replays(replays),
    .fill_take     (word_in.valid && word_in.ready && !flush && word_in.meta.operand
        && word_in.meta.tag[TAG_HOLD_WEIGHTS]),
    .weights_valid(weights_valid),
    .data_valid(data_valid),
    .blocks_written(blocks_written),
    .read_block(read_block),
    .write_done(write_done),
    .split(split),
    .odd_take(odd_take),
    .odd_full(half_full[odd_half] || odd_written[odd_half]),
    .word_banks(bank_we),
    .odd_banks(bank_odd),
    .marker_pop(marker_pop),
    .pass_held(pass_held),
    .read_full(half_full[read_half])
);

// The odd rows end in the last plane that has two rows or more.
bind jnp_dist_patch_odd jnp_dist_patch_odd_sva u_odd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .take(take),
    .last(in_last),
    .at_end((u_walker.next_plane == '0 || u_walker.next_plane >= 2'd2 && plan.rows_odd < 8'd2)
        && u_walker.row_end)
);

bind jnp_dist_weights jnp_dist_weights_sva u_weights_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .fill_take(fill_take),
    .fill_rows(fill_words[WEIGHT_ROW_W+3:3]),
    .written  (written),
    .released (released),
    .read_row (read_row),
    .replay   (replay),
    .replays  (replays),
    .issue    (issue)
);

bind jnp_dist_rows jnp_dist_rows_sva u_rows_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .take      (take),
    .last      (row_in.meta.last),
    .depthwise (plan.depthwise),
    .lane      (lane),
    .group_size(row_lanes),
    .mag_size  (mag_size),
    .mag_valid (mag_valid),
    .mag_index (mag_index),
    .mag_value (mag_value),
    .mag_last  (mag_last),
    .mag_ready (mag_ready),
    .sums_end  (sums_end),
    .tile_end  (row_in.meta.last && row_in.meta.tag[TAG_TILE_END]),
    .stored    (stored),
    .ram_words (ram_words),
    .head_words(head_words),
    .reading   (reading),
    .head_push (bypass || reading)
);
