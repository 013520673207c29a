// Checkers of the sparsity monitor: the choice handshake and the estimator.
module jnp_monitor_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       choice_valid,
    input logic       choice_ready,
    input logic       mode_w,
    input logic       high_first,
    input logic       dividing,
    input logic [8:0] density
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  jnp_handshake_sva #(
      .WIDTH(2)
  ) u_choice_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .valid(choice_valid),
      .ready(choice_ready),
      .data ({mode_w, high_first})
  );

  mode_a_merged_a :
  assert property (choice_valid |-> !mode_w && !high_first)
  else begin
    jnp_sva_pkg::failures++;
    $error("the monitor offered a mode that is not built");
  end

  density_bound_a :
  assert property (!dividing && $past(dividing) |-> density <= 9'd256)
  else begin
    jnp_sva_pkg::failures++;
    $error("nonzero fraction %0d/256 above one", density);
  end

endmodule

bind jnp_monitor jnp_monitor_sva u_monitor_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (ctl.flush),
    .choice_valid(choice.valid),
    .choice_ready(choice.ready),
    .mode_w      (choice.mode_w),
    .high_first  (choice.high_first),
    .dividing    (state == EST_DIVIDE),
    .density     (density)
);
