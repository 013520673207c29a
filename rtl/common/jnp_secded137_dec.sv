// Combinational decoder of the (137,128) SECDED code.
module jnp_secded137_dec
  import jnp_secded_pkg::*;
(
    input  logic [SECDED137_CODE_W-1:0] code,
    output logic [SECDED137_DATA_W-1:0] data,
    output logic                        corrected,      // one bit was wrong and is fixed
    output logic                        uncorrectable,  // two bits wrong, or poisoned
    output logic                        poisoned
);

  localparam int DATA_W = SECDED137_DATA_W;
  localparam int HAMMING_W = SECDED137_HAMMING_W;

  logic [HAMMING_W-1:0] syndrome;
  logic                 odd;
  logic [   DATA_W-1:0] flip;
  logic                 data_hit;
  logic                 check_hit;

  // SYNDROME
  always_comb begin
    syndrome = code[DATA_W+:HAMMING_W];
    for (int i = 0; i < DATA_W; i++) begin
      syndrome ^= {HAMMING_W{code[i]}} & SECDED137_COLUMN[i];
    end
  end

  assign odd = ^code;

  // CORRECTION
  always_comb begin
    for (int i = 0; i < DATA_W; i++) begin
      flip[i] = syndrome == SECDED137_COLUMN[i];
    end
  end

  assign data_hit = |flip;
  assign check_hit = $onehot0(syndrome);  // a Hamming or parity bit, or no error
  assign data = code[DATA_W-1:0] ^ (odd ? flip : '0);

  // FLAGS
  assign corrected = odd && (data_hit || check_hit);
  assign uncorrectable = odd ? !(data_hit || check_hit) : syndrome != '0;
  assign poisoned = odd && &syndrome;

endmodule
