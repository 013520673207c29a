// Speculation decisions from the accumulator unit to the PE array.
interface jnp_spec_if;
  import jnp_pkg::*;

  logic                       top_pass_done;  // PE array: every group finished its top pass
  logic                       drop_valid;     // one cycle, decision for the current tile
  logic [NUM_PE-1:0]          drop;           // group of PE p is irrelevant

  modport acc(output drop_valid, drop, input top_pass_done);
  modport pe(input drop_valid, drop, output top_pass_done);
endinterface
