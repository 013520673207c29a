// Post-processing arithmetic written from the specification, for the post-processor testbench.
package vpu_ref_pkg;
  import jnp_pkg::*;

  typedef struct {
    int bias;
    int multiplier;
    int shift;
  } quant_entry_t;

  typedef struct {
    int      breakpoint[16];
    shortint slope[16];
    int      offset[16];
  } act_table_t;

  typedef struct {
    bit    bias_en;
    bit    relu_en;
    bit    table_en;
    prec_e out_prec;
  } post_options_t;

  function automatic int prec_bits(input prec_e prec);
    case (prec)
      PREC_INT4: return 4;
      PREC_INT8: return 8;
      default:   return 16;
    endcase
  endfunction

  function automatic int sat32(input longint value);
    if (value > longint'(32'sh7fff_ffff)) return 32'sh7fff_ffff;
    if (value < -longint'(64'h8000_0000)) return 32'sh8000_0000;
    return int'(value);
  endfunction

  // sign(p) * floor((|p| + 2^(s-1)) / 2^s), the magnitude kept in 65 bits
  function automatic longint round_shift(input longint p, input int s);
    logic [64:0] magnitude;
    logic [64:0] quotient;
    if (s == 0) return p;
    magnitude = p < 0 ? 65'(-p) : 65'(p);
    quotient  = (magnitude + (65'd1 << (s - 1))) >> s;
    return p < 0 ? -longint'(quotient) : longint'(quotient);
  endfunction

  function automatic int post_process(input int acc, input quant_entry_t entry,
                                      input act_table_t act_table, input post_options_t options);
    int     v;
    longint r;
    int     bits;
    longint top;
    longint bottom;
    v = options.bias_en ? acc + entry.bias : acc;
    r = round_shift(longint'(v) * longint'(entry.multiplier), entry.shift);
    if (options.relu_en && r < 0) r = 0;
    if (options.table_en) begin
      int y;
      int segment;
      y = sat32(r);
      segment = 0;
      for (int i = 1; i < 16; i++) if (act_table.breakpoint[i] <= y) segment++;
      r = round_shift(longint'(y) * longint'(act_table.slope[segment]), 8) +
          longint'(act_table.offset[segment]);
    end
    bits = prec_bits(options.out_prec);
    top = (longint'(1) << (bits - 1)) - 1;
    bottom = -(longint'(1) << (bits - 1));
    if (r > top) r = top;
    if (r < bottom) r = bottom;
    return int'(r);
  endfunction

  // signed element e of a word
  function automatic int element(input logic [SPAD_WORD_W-1:0] word, input prec_e prec,
                                 input int e);
    int     bits;
    longint raw;
    bits = prec_bits(prec);
    raw  = 0;
    for (int i = 0; i < bits; i++) raw[i] = word[e*bits+i];
    if (raw[bits-1]) raw = raw - (longint'(1) << bits);
    return int'(raw);
  endfunction

  function automatic void set_element(inout logic [SPAD_WORD_W-1:0] word, input prec_e prec,
                                      input int e, input int value);
    int bits;
    bits = prec_bits(prec);
    for (int i = 0; i < bits; i++) word[e*bits+i] = value[i];
  endfunction

  // pooled value of one window, average rounded to nearest with ties away from zero
  function automatic int pool_value(input int values[$], input bit maximum);
    int     best;
    longint sum;
    longint count;
    best = values[0];
    sum  = 0;
    foreach (values[i]) begin
      if (values[i] > best) best = values[i];
      sum += values[i];
    end
    if (maximum) return best;
    count = values.size();
    if (sum < 0) return -int'((-sum + count / 2) / count);
    return int'((sum + count / 2) / count);
  endfunction

endpackage
