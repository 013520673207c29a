// Skip mode and slice order chosen by the sparsity monitor for the next super-tile.
interface jnp_choice_if;
  import jnp_pkg::*;

  logic valid;  // choice for the next super-tile is ready
  logic ready;  // the sequencer took it
  logic mode_w;
  logic high_first;
  logic super_tile_end;  // from the sequencer, one cycle

  modport monitor(output valid, mode_w, high_first, input ready, super_tile_end);
  modport seq(input valid, mode_w, high_first, output ready, super_tile_end);
endinterface
