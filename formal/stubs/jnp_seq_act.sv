// Activation walker stand-in with free outputs that is idle after a flush, for the sequencer's drain.
module jnp_seq_act
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input layer_t     cfg,
    input feed_plan_t plan,

    input  logic      tile_valid,
    output logic      tile_pop,
    input  tile_rec_t tile,

    output logic       item_valid,
    input  logic       item_ready,
    output feed_item_t item,

    output logic       odd_valid,
    input  logic       odd_ready,
    output feed_item_t odd,

    input  logic              cut,
    input  logic [UNIT_W-1:0] cut_target,
    output logic [UNIT_W-1:0] unit,
    input  logic              decided,
    input  logic              dropped,
    output logic              waiting,

    output logic idle
);

  // Undriven nets take one free value a cycle in the proof.
  wire free_tile_pop;
  wire free_item_valid;
  wire feed_item_t free_item;
  wire free_odd_valid;
  wire feed_item_t free_odd;
  wire [UNIT_W-1:0] free_unit;
  wire free_waiting;
  wire free_idle;

  assign tile_pop   = free_tile_pop;
  assign item_valid = free_item_valid;
  assign item       = free_item;
  assign odd_valid  = free_odd_valid;
  assign odd        = free_odd;
  assign unit       = free_unit;
  assign waiting    = free_waiting;
  assign idle       = free_idle;

  // DRAIN
  // The walker's own drain, proven by the act task of the drain job, is the only rule the
  // outputs keep.
  logic drained;  // reset or flush in the previous cycle

  always_ff @(posedge clk) drained <= !rst_n || flush;

  m_drained :
  assume property (@(posedge clk) !rst_n || !drained || idle && !item_valid && !odd_valid);

endmodule
