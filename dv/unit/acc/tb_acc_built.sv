// Accumulator unit testbench with speculation built.
module tb_acc_built;

  tb_acc #(.SPEC_BUILT(1'b1)) u_bench ();

endmodule
