// PE array testbench with speculation built in.
module tb_pe_spec;

  tb_pe_array #(.SPEC_BUILT(1'b1)) u_tb ();

endmodule
