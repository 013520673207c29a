// Feed testbench with the patch of a super-tile held across its array tiles.
module tb_feed_hold;

  tb_feed #(.HOLD_PATCH(1'b1)) u_tb ();

endmodule
