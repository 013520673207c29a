// Drained output groups from the PE array into the accumulator unit.
interface jnp_drain_if;
  import jnp_pkg::*;

  logic        valid;
  logic        ready;
  drain_beat_t beat;

  modport pe(output valid, beat, input ready);
  modport acc(input valid, beat, output ready);
endinterface
