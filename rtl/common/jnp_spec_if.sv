// Speculation decisions from the accumulator unit to the PE array and the sequencer.
interface jnp_spec_if;
  import jnp_pkg::*;

  logic              top_pass_done;  // PE array: lower round held until drop_valid
  logic              drop_valid;  // one cycle per high-first tile, in issue order
  logic [NUM_PE-1:0] drop;  // group of PE p is irrelevant
  logic              tile_dropped;  // with drop_valid: every group holding an output dropped

  modport acc(output drop_valid, drop, tile_dropped, input top_pass_done);
  modport pe(input drop_valid, drop, tile_dropped, output top_pass_done);
  modport seq(input drop_valid, tile_dropped);
endinterface
