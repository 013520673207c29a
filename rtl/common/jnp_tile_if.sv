// Tile descriptors from the sequencer to the accumulator unit, in compute order.
interface jnp_tile_if;
  import jnp_pkg::*;

  logic  valid;
  logic  ready;
  tile_t tile;

  modport seq(output valid, tile, input ready);
  modport acc(input valid, tile, output ready);
endinterface
