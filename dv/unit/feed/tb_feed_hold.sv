// Feed testbench with the patch and the weights of a super-tile held across its array tiles.
module tb_feed_hold;

  tb_feed #(
      .HOLD_PATCH  (1'b1),
      .HOLD_WEIGHTS(1'b1)
  ) u_tb ();

endmodule
