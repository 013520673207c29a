// Store reader stand-in with free outputs, for proofs of the DMA control.
module jnp_dma_st
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 10
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               drain,
    input  logic                               plan_valid,
    output logic                               plan_ready,
    input  row_plan_t                          plan,
           jnp_spad_if.client                  spad_rd0,
           jnp_spad_if.client                  spad_rd1,
    output logic                               wbeat_valid,
    input  logic                               wbeat_ready,
    output logic              [AXI_DATA_W-1:0] wbeat_data,
    output logic              [AXI_STRB_W-1:0] wbeat_strb,
    output logic                               idle
);

  // Undriven nets take one free value a cycle in the proof. A variable marked anyseq would not,
  // because the front end turns it into unknown constants, one for each use.
  wire free_plan_ready;
  wire free_wbeat;
  wire [AXI_STRB_W-1:0] free_strb;
  wire [1:0] free_valid;
  wire free_idle;

  // With QUIET_IN_DRAIN defined, the stand-in falls idle in the first cycle of a drain, as the
  // real unit is meant to.
  logic quiet;

`ifdef QUIET_IN_DRAIN
  assign quiet = drain;
`else
  assign quiet = 1'b0;
`endif

  assign plan_ready = quiet ? 1'b1 : free_plan_ready;
  assign wbeat_valid = free_wbeat;
  assign wbeat_data = '0;
  assign wbeat_strb = free_strb;
  assign idle = quiet ? 1'b1 : free_idle;

  assign spad_rd0.req_valid = free_valid[0];
  assign spad_rd0.req_write = 1'b0;
  assign spad_rd0.req_addr = '0;
  assign spad_rd0.req_wdata = '0;
  assign spad_rd0.req_wmask = '0;
  assign spad_rd1.req_valid = free_valid[1];
  assign spad_rd1.req_write = 1'b0;
  assign spad_rd1.req_addr = '0;
  assign spad_rd1.req_wdata = '0;
  assign spad_rd1.req_wmask = '0;

endmodule
