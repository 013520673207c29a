// Encoder of the (137,128) SECDED code, with an input that writes a poisoned word.
module jnp_secded137_enc
  import jnp_secded_pkg::*;
(
    input  logic [SECDED137_DATA_W-1:0] data,
    input  logic                        poison,
    output logic [SECDED137_CODE_W-1:0] code
);

  logic [SECDED137_HAMMING_W-1:0] hamming;
  logic                           parity;

  // HAMMING BITS
  always_comb begin
    hamming = '0;
    for (int i = 0; i < SECDED137_DATA_W; i++) begin
      hamming ^= {SECDED137_HAMMING_W{data[i]}} & SECDED137_COLUMN[i];
    end
  end

  // OVERALL PARITY
  assign parity = ^{hamming, data};

  // A poisoned word has all check bits inverted, which gives syndrome all ones with odd parity.
  assign code   = {parity ^ poison, hamming ^ {SECDED137_HAMMING_W{poison}}, data};

endmodule
