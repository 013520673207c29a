// Patch and queue fill stand-in with free outputs, for proofs of the network's drain flag.
module jnp_dist_patch
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       plan_ready,
    input feed_plan_t plan,
    input layer_t     cfg,

    jnp_slice_if.dst word_in,

    input  logic        odd_valid,
    output logic        odd_ready,
    input  slice_word_t odd_word,
    input  logic        odd_last,

    output logic        [QUEUE_LANES-1:0]               q_valid,
    output logic        [QUEUE_LANES-1:0][PE_IDX_W-1:0] q_pe,
    output queue_word_t [QUEUE_LANES-1:0]               q_word,
    output logic        [QUEUE_LANES-1:0]               q_active,
    output logic                                        q_mode_w,
    input  logic        [     NUM_PE-1:0]               q_pop,

    output logic idle
);

  // Undriven nets take one free value a cycle in the proof.
  wire free_ready;
  wire free_odd_ready;
  wire [QUEUE_LANES-1:0] free_q_valid;
  wire [QUEUE_LANES-1:0][PE_IDX_W-1:0] free_q_pe;
  wire queue_word_t [QUEUE_LANES-1:0] free_q_word;
  wire [QUEUE_LANES-1:0] free_q_active;
  wire free_q_mode_w;
  wire free_idle;

  assign word_in.ready = free_ready;
  assign odd_ready = free_odd_ready;
  assign q_valid = free_q_valid;
  assign q_pe = free_q_pe;
  assign q_word = free_q_word;
  assign q_active = free_q_active;
  assign q_mode_w = free_q_mode_w;
  assign idle = free_idle;

endmodule
