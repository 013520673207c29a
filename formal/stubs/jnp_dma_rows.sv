// Row walker stand-in with free outputs, for proofs of the DMA control.
module jnp_dma_rows
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter bit STORE = 1'b0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            purge,
    input  logic            xfer_valid,
    output logic            xfer_ready,
    input  xfer_t           xfer,
    input  logic      [3:0] xfer_tag,
    output logic            plan_valid,
    input  logic            plan_ready,
    output row_plan_t       plan,
    output logic            busy
);

  // Undriven nets take one free value a cycle in the proof. A variable marked anyseq would not,
  // because the front end turns it into unknown constants, one for each use.
  wire free_ready;
  wire free_valid;
  wire row_plan_t free_plan;
  wire free_busy;

  // With QUIET_IN_DRAIN defined, the stand-in falls idle in the first cycle of a drain, as the
  // real unit is meant to.
  logic quiet;

`ifdef QUIET_IN_DRAIN
  assign quiet = purge;
`else
  assign quiet = 1'b0;
`endif

  assign xfer_ready = quiet ? 1'b1 : free_ready;
  assign plan_valid = quiet ? 1'b0 : free_valid;
  assign plan = free_plan;
  assign busy = quiet ? 1'b0 : free_busy;

endmodule
