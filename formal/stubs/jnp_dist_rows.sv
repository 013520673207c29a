// Ring row stand-in with free outputs, for proofs of the network's drain flag.
module jnp_dist_rows
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       plan_ready,
    input feed_plan_t plan,

    jnp_slice_if.dst buffer_in,
    jnp_slice_if.dst upper_in,

    output logic      [1:0] row_valid,
    output ring_row_t [1:0] row,
    input  logic            ring_ok,

    output logic        mag_valid,
    output logic [ 5:0] mag_index,
    output logic [31:0] mag_value,
    output logic        mag_last,
    input  logic        mag_ready,

    output logic idle
);

  // Undriven nets take one free value a cycle in the proof.
  wire free_ready;
  wire free_upper_ready;
  wire [1:0] free_row_valid;
  wire ring_row_t [1:0] free_row;
  wire free_mag_valid;
  wire [5:0] free_mag_index;
  wire [31:0] free_mag_value;
  wire free_mag_last;
  wire free_idle;

  assign buffer_in.ready = free_ready;
  assign upper_in.ready = free_upper_ready;
  assign row_valid = free_row_valid;
  assign row = free_row;
  assign mag_valid = free_mag_valid;
  assign mag_index = free_mag_index;
  assign mag_value = free_mag_value;
  assign mag_last = free_mag_last;
  assign idle = free_idle;

endmodule
