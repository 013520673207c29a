// Finished output beats from the accumulator unit into the vector post-processor.
interface jnp_out_if;
  import jnp_pkg::*;

  logic      valid;
  logic      ready;
  out_beat_t beat;

  modport acc(output valid, beat, input ready);
  modport vpu(input valid, beat, output ready);
endinterface
