// Property checks of one SECDED code, for jnp_secded_tb.
module jnp_secded_bench #(
    parameter int CODE_W = 137,
    parameter int SEED   = 1
) (
    output logic done,
    output int   errors
);
  import jnp_secded_pkg::*;

  localparam int DATA_W = CODE_W == 137 ? SECDED137_DATA_W : SECDED39_DATA_W;
  localparam int HAMMING_W = CODE_W - DATA_W - 1;
  localparam int SINGLE_WORDS = CODE_W == 137 ? 300 : 2000;
  localparam int PAIR_WORDS = CODE_W == 137 ? 3 : 40;
  localparam int RANDOM_PAIRS = 20000;

  logic [DATA_W-1:0] enc_data;
  logic              enc_poison;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic              corrected;
  logic              uncorrectable;
  logic              poisoned;

  // DEVICES UNDER TEST
  if (CODE_W == 137) begin : g_dut
    jnp_secded137_enc u_enc (
        .data  (enc_data),
        .poison(enc_poison),
        .code  (enc_code)
    );
    jnp_secded137_dec u_dec (
        .code         (dec_code),
        .data         (dec_data),
        .corrected    (corrected),
        .uncorrectable(uncorrectable),
        .poisoned     (poisoned)
    );
  end else begin : g_dut
    jnp_secded39_enc u_enc (
        .data  (enc_data),
        .poison(enc_poison),
        .code  (enc_code)
    );
    jnp_secded39_dec u_dec (
        .code         (dec_code),
        .data         (dec_data),
        .corrected    (corrected),
        .uncorrectable(uncorrectable),
        .poisoned     (poisoned)
    );
  end

  // REFERENCE
  function automatic logic [HAMMING_W-1:0] published_column(input int index);
    if (CODE_W == 137) return HAMMING_W'(SECDED137_COLUMN[index]);
    return HAMMING_W'(SECDED39_COLUMN[index%SECDED39_DATA_W]);
  endfunction

  // Syndrome of a stored word, from the published table and the code layout.
  function automatic logic [HAMMING_W-1:0] syndrome_of(input logic [CODE_W-1:0] word);
    logic [HAMMING_W-1:0] syndrome;
    syndrome = word[DATA_W+:HAMMING_W];
    for (int i = 0; i < DATA_W; i++) if (word[i]) syndrome ^= published_column(i);
    return syndrome;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("SECDED%0d: %s", CODE_W, what);
  endtask

  task automatic encode(input logic [DATA_W-1:0] data, input logic poison,
                        output logic [CODE_W-1:0] code);
    enc_data   = data;
    enc_poison = poison;
    #1;
    code = enc_code;
  endtask

  task automatic decode(input logic [CODE_W-1:0] code);
    dec_code = code;
    #1;
  endtask

  task automatic expect_flags(input logic [DATA_W-1:0] data, input logic [2:0] flags,
                              input string what);
    if (dec_data !== data || {corrected, uncorrectable, poisoned} !== flags) begin
      fail($sformatf("%s: data %h flags %b%b%b", what, dec_data, corrected, uncorrectable, poisoned
           ));
    end
  endtask

  task automatic expect_double(input string what);
    if ({corrected, uncorrectable, poisoned} !== 3'b010) begin
      fail($sformatf("%s: flags %b%b%b", what, corrected, uncorrectable, poisoned));
    end
  endtask

  // STIMULUS
  initial begin
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] other;
    logic [CODE_W-1:0] sum;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] data_b;
    logic [HAMMING_W-1:0] column;
    logic [HAMMING_W-1:0] seen[$];

    done   = 1'b0;
    errors = 0;
    void'($urandom(SEED));

    // Published table: weight, all ones, distinct columns
    for (int i = 0; i < DATA_W; i++) begin
      column = published_column(i);
      if ($countones(column) < 2) fail($sformatf("column %0d has weight below 2", i));
      if (&column) fail($sformatf("column %0d is all ones", i));
      foreach (seen[j]) if (seen[j] == column) fail($sformatf("column %0d repeats", i));
      seen.push_back(column);
    end

    // Zero is a code word
    encode('0, 1'b0, code);
    if (code !== '0) fail("zero data does not encode to zero");
    decode('0);
    expect_flags('0, 3'b000, "zero word");

    // Encoder against the published table
    for (int n = 0; n < 2000; n++) begin
      data = random_data();
      encode(data, 1'b0, code);
      if (code[DATA_W-1:0] !== data) fail("data bits not stored as given");
      if (syndrome_of(code) != '0) fail($sformatf("syndrome of encoded %h is not zero", data));
      if (^code !== 1'b0) fail($sformatf("parity of encoded %h is odd", data));
      data_b = random_data();
      encode(data_b, 1'b0, other);
      encode(data ^ data_b, 1'b0, sum);
      if (sum !== (code ^ other)) fail("encoder is not linear");
    end

    // Clean words
    for (int n = 0; n < 2000; n++) begin
      data = random_data();
      encode(data, 1'b0, code);
      decode(code);
      expect_flags(data, 3'b000, "clean word");
    end

    // Every single-bit error
    for (int n = 0; n < SINGLE_WORDS; n++) begin
      data = random_data();
      encode(data, 1'b0, code);
      for (int i = 0; i < CODE_W; i++) begin
        decode(code ^ (CODE_W'(1) << i));
        expect_flags(data, 3'b100, $sformatf("single error at %0d", i));
      end
    end

    // Every double-bit error on a few words
    for (int n = 0; n < PAIR_WORDS; n++) begin
      data = n == 0 ? '0 : random_data();
      encode(data, 1'b0, code);
      for (int i = 0; i < CODE_W; i++) begin
        for (int j = i + 1; j < CODE_W; j++) begin
          decode(code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j));
          expect_double($sformatf("double error at %0d and %0d", i, j));
        end
      end
    end

    // Random double-bit errors
    for (int n = 0; n < RANDOM_PAIRS; n++) begin
      int i;
      int j;
      data = random_data();
      encode(data, 1'b0, code);
      i = $urandom_range(CODE_W - 1);
      j = (i + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      decode(code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j));
      expect_double($sformatf("double error at %0d and %0d", i, j));
    end

    // Poison
    for (int n = 0; n < 500; n++) begin
      data = n == 0 ? '0 : random_data();
      encode(data, 1'b1, code);
      if (syndrome_of(code) != '1 || ^code !== 1'b1) fail("poisoned word has the wrong pattern");
      decode(code);
      if (poisoned !== 1'b1 || uncorrectable !== 1'b1 || corrected !== 1'b0) begin
        fail($sformatf("poison not reported: flags %b%b%b", corrected, uncorrectable, poisoned));
      end
      decode(code ^ (CODE_W'(1) << $urandom_range(CODE_W - 1)));
      if (uncorrectable !== 1'b1 || corrected !== 1'b0) begin
        fail("poisoned word with a flipped bit is not uncorrectable");
      end
    end

    done = 1'b1;
  end

endmodule
