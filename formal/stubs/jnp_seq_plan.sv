// Layer plan stand-in with free outputs, for proofs of the network's drain flag.
module jnp_seq_plan
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    input  layer_t     cfg,
    output logic       ready,
    output feed_plan_t plan
);

  // Undriven nets take one free value a cycle in the proof.
  wire free_ready;
  wire feed_plan_t free_plan;

  assign ready = free_ready;
  assign plan  = free_plan;

endmodule
