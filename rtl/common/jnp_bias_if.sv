// Bias and multiplier sign forwarded from the post-processor for speculation.
interface jnp_bias_if;
  import jnp_pkg::*;

  logic                       valid;
  bias_fwd_t                  fwd;

  modport vpu(output valid, fwd);
  modport acc(input valid, fwd);
endinterface
