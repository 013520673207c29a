// Bias and multiplier sign of one channel window, fetched by the post-processor for speculation.
interface jnp_bias_if;
  import jnp_pkg::*;

  // request from the accumulator unit
  logic                  req_valid;
  logic                  req_ready;
  logic      [DIM_W-7:0] req_window;  // channels req_window * 64 to req_window * 64 + 63

  // one entry a cycle for every channel of the window below OUT_C, in channel order
  logic                  valid;
  bias_fwd_t             fwd;
  logic                  last;  // last entry of the window

  modport vpu(input req_valid, req_window, output req_ready, valid, fwd, last);
  modport acc(output req_valid, req_window, input req_ready, valid, fwd, last);
endinterface
