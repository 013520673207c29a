// Checkers of the sparsity monitor: the choice handshake and the estimator.
module jnp_monitor_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       choice_valid,
    input logic       choice_ready,
    input logic       mode_w,
    input logic       high_first,
    input logic       depthwise,
    input logic       report,
    input logic       deciding,
    input logic       pairing,
    input logic       split_weights,
    input logic       word_has_act,
    input logic       word_has_wgt,
    input logic       dividing,
    input logic [8:0] density,
    input logic       scaling,
    input logic       dense_carry
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // A layer start replaces the offer left over from the last super-tile of the layer before.
  jnp_handshake_sva #(
      .WIDTH(2)
  ) u_choice_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush || start),
      .valid(choice_valid),
      .ready(choice_ready),
      .data ({mode_w, high_first})
  );

  depthwise_mode_a_a :
  assert property (choice_valid && choice_ready && depthwise |-> !mode_w && !high_first)
  else begin
    jnp_sva_pkg::failures++;
    $error("a depthwise layer took mode W or high-first order");
  end

  // Only the row port shares itself between the operands of a super-tile, but for the upper
  // lanes of split weight groups.
  tally_word_port_a :
  assert property (pairing && !split_weights |-> !(word_has_act && word_has_wgt))
  else begin
    jnp_sva_pkg::failures++;
    $error("the word port carried both operands of a super-tile");
  end

  report_while_deciding_a :
  assert property (report |-> !deciding)
  else begin
    jnp_sva_pkg::failures++;
    $error("a super-tile was reported before the previous choice was decided");
  end

  density_bound_a :
  assert property (!dividing && $past(dividing) |-> density <= 9'd256)
  else begin
    jnp_sva_pkg::failures++;
    $error("nonzero fraction %0d/256 above one", density);
  end

  dense_settled_a :
  assert property (scaling |-> !dense_carry)
  else begin
    jnp_sva_pkg::failures++;
    $error("dense cycles scaled before the carry of their lower half was added");
  end

endmodule

bind jnp_monitor jnp_monitor_sva u_monitor_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .start(ctl.start),
    .choice_valid(choice.valid),
    .choice_ready(choice.ready),
    .mode_w(choice.mode_w),
    .high_first(choice.high_first),
    .depthwise(ctl.cfg.layer_type == LAYER_DWCONV),
    .report(report),
    .deciding(choice_busy),
    .pairing(estimate_start),
    .split_weights(ctl.cfg.act_prec == jnp_pkg::PREC_INT4 && ctl.cfg.wgt_prec == jnp_pkg::PREC_INT4
        && ctl.cfg.layer_type != jnp_pkg::LAYER_DWCONV),
    .word_has_act(word_head.act_words != '0),
    .word_has_wgt(word_head.wgt_words != '0),
    .dividing(state == EST_DIVIDE),
    .density(density),
    .scaling(state == EST_SCALE),
    .dense_carry(dense_carry)
);
