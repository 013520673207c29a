// Weight walker stand-in with free outputs that is idle after a flush, for the sequencer's drain.
module jnp_seq_wgt
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter bit UPPER = 1'b0
) (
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
  wire [UNIT_W-1:0] free_unit;
  wire free_waiting;
  wire free_idle;

  assign tile_pop   = free_tile_pop;
  assign item_valid = free_item_valid;
  assign item       = free_item;
  assign unit       = free_unit;
  assign waiting    = free_waiting;
  assign idle       = free_idle;

  // DRAIN
  // The walker's own drain, proven by the wgt and upper tasks of the drain job, is the only
  // rule the outputs keep.
  logic drained;  // reset or flush in the previous cycle

  always_ff @(posedge clk) drained <= !rst_n || flush;

  m_drained :
  assume property (@(posedge clk) !rst_n || !drained || idle && !item_valid);

endmodule
