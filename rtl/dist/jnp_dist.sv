// Distribution network: ring rows, queue words, skip counts and magnitude sums.
module jnp_dist
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_ctl_if.net   ctl,
          jnp_stats_if.net stats,
          jnp_slice_if.dst row_in,
          jnp_slice_if.dst word_in,
          jnp_ring_if.net  ring,
          jnp_mag_if.net   mag
);

  // Words still inside the recoder pipeline when a flush starts are taken and dropped
  // before idle is reported, so none of them reaches the next layer.
  localparam int FLUSH_QUIET = 8;

  feed_plan_t plan;
  logic       plan_ready;
  logic       flush;
  logic       rows_idle;
  logic       patch_idle;

  assign flush = ctl.flush;

  jnp_seq_plan u_plan (
      .clk  (clk),
      .rst_n(rst_n),
      .start(ctl.start),
      .cfg  (ctl.cfg),
      .ready(plan_ready),
      .plan (plan)
  );

  // ROW PORT SPLIT
  // The row port carries activations only in mode W and in a split depthwise patch, and
  // depthwise layers never run in mode W.
  jnp_slice_if row_words ();
  logic row_to_patch;  // odd patch rows of a split depthwise tile
  logic patch_row_ready;

  assign row_to_patch = plan.depthwise && !row_in.meta.operand;
  assign row_words.valid = row_in.valid && !row_to_patch;
  assign row_words.word = row_in.word;
  assign row_words.meta = row_in.meta;
  assign row_in.ready = flush || (row_to_patch ? patch_row_ready : row_words.ready);

  // WORD PORT SPLIT
  // The upper lanes of a split weight group arrive on the word port and go to the rows.
  jnp_slice_if patch_words ();
  jnp_slice_if upper_words ();
  logic word_to_rows;

  assign word_to_rows = word_in.meta.operand && !word_in.meta.high_first
      && word_in.meta.position == POSITION_UPPER;
  assign patch_words.valid = word_in.valid && !word_to_rows;
  assign patch_words.word = word_in.word;
  assign patch_words.meta = word_in.meta;
  assign upper_words.valid = word_in.valid && word_to_rows;
  assign upper_words.word = word_in.word;
  assign upper_words.meta = word_in.meta;
  assign word_in.ready = flush || (word_to_rows ? upper_words.ready : patch_words.ready);

  // ROWS
  jnp_dist_rows u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (ctl.start),
      .plan_ready(plan_ready),
      .plan      (plan),
      .buffer_in (row_words),
      .upper_in  (upper_words),
      .row_valid (ring.row_valid),
      .row       (ring.row),
      .ring_ok   (ring.ring_ok),
      .mag_valid (mag.valid),
      .mag_index (mag.index),
      .mag_value (mag.mag),
      .mag_last  (mag.last),
      .mag_ready (mag.ready),
      .idle      (rows_idle)
  );

  // QUEUE WORDS
  logic [QUEUE_LANES-1:0] lane_active;
  logic                   lanes_mode_w;

  jnp_dist_patch u_patch (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (ctl.start),
      .plan_ready(plan_ready),
      .plan      (plan),
      .cfg       (ctl.cfg),
      .word_in   (patch_words),
      .odd_valid (row_in.valid && row_to_patch),
      .odd_ready (patch_row_ready),
      .odd_word  (row_in.word),
      .odd_last  (row_in.meta.last),
      .q_valid   (ring.q_valid),
      .q_pe      (ring.q_pe),
      .q_word    (ring.q_word),
      .q_active  (lane_active),
      .q_mode_w  (lanes_mode_w),
      .q_pop     (ring.q_pop),
      .idle      (patch_idle)
  );

  // SKIPPED SLICES
  // Widened depthwise activations carry extra high digits that are always zero, and only
  // the digits of the stored precision are counted. Weights are never widened.
  logic [      LANES-1:0]      digit_mask;
  logic [QUEUE_LANES-1:0][5:0] lane_zeros;
  logic [            8:0]      zero_sum;
  logic                        zeros_mode_w;

  always_comb begin
    logic [2:0] stored;
    logic [2:0] recoded;
    stored  = 3'd1 << (3'd5 - elems_log2(ctl.cfg.act_prec));
    recoded = 3'd1 << (3'd5 - plan.act_elems_log2);
    for (int s = 0; s < LANES; s++) digit_mask[s] = (3'(s) & (recoded - 3'd1)) < stored;
  end

  // A high-first word fills only one slice per element.
  logic [QUEUE_LANES-1:0][LANES-1:0] counted;

  always_comb begin
    for (int l = 0; l < QUEUE_LANES; l++) begin
      counted[l] = lanes_mode_w ? '1 : digit_mask;
      if (ring.q_word[l].mode.high_first) begin
        for (int s = 0; s < LANES; s++) counted[l][s] = s < int'(ring.q_word[l].rows);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < QUEUE_LANES; l++) begin
      lane_zeros[l] <= ring.q_valid[l] && lane_active[l] ?
          6'($countones(ring.q_word[l].zero_map & counted[l])) : '0;
    end
    zeros_mode_w <= lanes_mode_w;
  end

  always_comb begin
    zero_sum = '0;
    for (int l = 0; l < QUEUE_LANES; l++) zero_sum += 9'(lane_zeros[l]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats.skip_act <= '0;
      stats.skip_wgt <= '0;
    end else begin
      stats.skip_act <= zeros_mode_w ? '0 : 16'(zero_sum);
      stats.skip_wgt <= zeros_mode_w ? 16'(zero_sum) : '0;
    end
  end

  // IDLE
  logic [3:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || !flush || row_in.valid || word_in.valid) quiet <= '0;
    else if (quiet != 4'(FLUSH_QUIET)) quiet <= quiet + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ctl.dist_idle <= 1'b1;
    else if (flush) ctl.dist_idle <= quiet == 4'(FLUSH_QUIET);
    else ctl.dist_idle <= rows_idle && patch_idle && !ctl.start;
  end

endmodule
