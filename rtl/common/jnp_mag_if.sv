// Broadcast-operand magnitude sums per output, for the speculation bound.
interface jnp_mag_if;
  import jnp_pkg::*;

  logic        valid;
  logic [ 5:0] index;  // channel of the super-tile in mode A, pixel in mode W
  logic [31:0] mag;  // sum of magnitudes over the reduction
  logic        last;  // last sum of the tile
  logic        ready;  // a sum is held while low

  modport net(output valid, index, mag, last, input ready);
  modport acc(input valid, index, mag, last, output ready);
endinterface
