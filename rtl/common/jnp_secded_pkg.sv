// SECDED check matrices, written by jnp_secded_pkg.py beside this file (edit the script).
package jnp_secded_pkg;

  // A code word is {parity, hamming, data}. Column i is the Hamming syndrome of a flip of
  // data bit i, and Hamming bit j has the unit column 1 << j. The parity bit makes the
  // whole word even. A poisoned word stores every check bit inverted.

  // SECDED137: 128 data bits, 8 Hamming bits, row weights 50 50 50 50 50 50 50 50
  localparam int SECDED137_DATA_W = 128;
  localparam int SECDED137_HAMMING_W = 8;
  localparam int SECDED137_CODE_W = 137;

  localparam logic [7:0] SECDED137_COLUMN[128] = '{
      8'h03, 8'h0c, 8'h30, 8'hc0, 8'h05, 8'h0a, 8'h50, 8'ha0,  // 0-7
      8'h06, 8'h09, 8'h60, 8'h90, 8'h11, 8'h22, 8'h44, 8'h88,  // 8-15
      8'h12, 8'h21, 8'h48, 8'h84, 8'h14, 8'h28, 8'h41, 8'h82,  // 16-23
      8'h18, 8'h24, 8'h42, 8'h81, 8'h07, 8'h38, 8'hc1, 8'h0e,  // 24-31
      8'h70, 8'h83, 8'h1c, 8'he0, 8'h0b, 8'h34, 8'hc2, 8'h0d,  // 32-39
      8'hb0, 8'h43, 8'h2c, 8'hd0, 8'h13, 8'h4c, 8'ha1, 8'h16,  // 40-47
      8'h68, 8'h85, 8'h1a, 8'h61, 8'h86, 8'h58, 8'ha2, 8'h15,  // 48-55
      8'ha8, 8'h45, 8'h2a, 8'h51, 8'h8a, 8'h54, 8'ha4, 8'h19,  // 56-63
      8'h62, 8'h89, 8'h26, 8'h52, 8'h8c, 8'h31, 8'hc4, 8'h23,  // 64-71
      8'h98, 8'h46, 8'h29, 8'h91, 8'h4a, 8'h64, 8'h92, 8'h25,  // 72-79
      8'hc8, 8'h32, 8'h49, 8'h94, 8'h0f, 8'hf0, 8'h17, 8'he8,  // 80-87
      8'h1b, 8'he4, 8'h1d, 8'he2, 8'h1e, 8'he1, 8'h27, 8'hd8,  // 88-95
      8'h2b, 8'hd4, 8'h2d, 8'hd2, 8'h2e, 8'hd1, 8'h33, 8'hcc,  // 96-103
      8'h35, 8'hca, 8'h36, 8'hc9, 8'h39, 8'hc6, 8'h3a, 8'hc5,  // 104-111
      8'h3c, 8'hc3, 8'h47, 8'hb8, 8'h4b, 8'hb4, 8'h4d, 8'hb2,  // 112-119
      8'h4e, 8'hb1, 8'h53, 8'hac, 8'h55, 8'haa, 8'h56, 8'ha9  // 120-127
  };

  // SECDED39: 32 data bits, 6 Hamming bits, row weights 13 14 13 14 14 13
  localparam int SECDED39_DATA_W = 32;
  localparam int SECDED39_HAMMING_W = 6;
  localparam int SECDED39_CODE_W = 39;

  localparam logic [5:0] SECDED39_COLUMN[32] = '{
      6'h03, 6'h0c, 6'h30, 6'h05, 6'h0a, 6'h11, 6'h22, 6'h14,  // 0-7
      6'h28, 6'h06, 6'h09, 6'h12, 6'h21, 6'h18, 6'h24, 6'h07,  // 8-15
      6'h38, 6'h0b, 6'h34, 6'h0d, 6'h32, 6'h0e, 6'h31, 6'h13,  // 16-23
      6'h2c, 6'h15, 6'h2a, 6'h16, 6'h29, 6'h19, 6'h26, 6'h1a  // 24-31
  };

endpackage
