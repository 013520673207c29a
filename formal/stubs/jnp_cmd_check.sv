// Validation stand-in with free outputs, for proofs of the command processor's sequencing.
module jnp_cmd_check
  import jnp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         cancel,
    input  logic      [DESC_BYTES*8-1:0] desc,
    input  logic      [  AXI_ADDR_W-1:0] desc_addr,
    input  logic                         before_tail,
    output logic                         done,
    output logic                         fail,
    output sub_code_e                    sub,
    output layer_t                       layer,
    output xfer_t     [  XFER_SLOTS-1:0] xfer,
    output logic      [  XFER_SLOTS-1:0] xfer_en
);

  // Undriven nets take one free value a cycle in the proof, so a verdict may come at any time.
  wire free_done;
  wire free_fail;
  wire sub_code_e free_sub;
  wire layer_t free_layer;
  wire xfer_t [XFER_SLOTS-1:0] free_xfer;
  wire [XFER_SLOTS-1:0] free_xfer_en;

  assign done = free_done;
  assign fail = free_fail;
  assign sub = free_sub;
  assign layer = free_layer;
  assign xfer = free_xfer;
  assign xfer_en = free_xfer_en;

endmodule
