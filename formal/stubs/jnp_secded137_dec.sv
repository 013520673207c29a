// Decoder stand-in for proofs that never look at scratchpad data.
module jnp_secded137_dec
  import jnp_pkg::*;
(
    input  logic [SPAD_CODE_W-1:0] code,
    output logic [SPAD_WORD_W-1:0] data,
    output logic                   corrected,
    output logic                   uncorrectable,
    output logic                   poisoned
);

  assign data          = code[SPAD_WORD_W-1:0];
  assign corrected     = 1'b0;
  assign uncorrectable = 1'b0;
  assign poisoned      = 1'b0;

endmodule
