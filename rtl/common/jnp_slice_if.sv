// Recoded slice words from the recoder into the distribution network.
interface jnp_slice_if;
  import jnp_pkg::*;

  logic        valid;
  logic        ready;
  slice_word_t word;
  word_meta_t  meta;

  modport src(output valid, word, meta, input ready);
  modport dst(input valid, word, meta, output ready);
  modport mon(input valid, ready, word, meta);
endinterface
