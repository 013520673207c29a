// Speculation decisions from the accumulator unit to the PE array and the sequencer.
interface jnp_spec_if;
  import jnp_pkg::*;

  logic              drop_valid;  // one cycle per high-first tile, in issue order
  logic [NUM_PE-1:0] drop;  // group of PE p is irrelevant
  logic              tile_dropped;  // with drop_valid: every group holding an output dropped

  modport acc(output drop_valid, drop, tile_dropped);
  modport pe(input drop_valid, drop, tile_dropped);
  modport seq(input drop_valid, tile_dropped);
endinterface
