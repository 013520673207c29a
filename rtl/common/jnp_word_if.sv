// Operand words from the sequencer into the recoder.
interface jnp_word_if;
  import jnp_pkg::*;

  logic                         valid;
  logic                         ready;
  logic       [SPAD_WORD_W-1:0] data;
  prec_e                        prec;
  word_meta_t                   meta;

  modport src(output valid, data, prec, meta, input ready);
  modport dst(input valid, data, prec, meta, output ready);
endinterface
