// Burst splitter stand-in with free outputs, for proofs of the DMA control.
module jnp_dma_bursts
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      purge,
    input  logic      plan_valid,
    output logic      plan_ready,
    input  row_plan_t plan,
    output logic      burst_valid,
    input  logic      burst_ready,
    output burst_t    burst,
    output logic      busy
);

  // Undriven nets take one free value a cycle in the proof. A variable marked anyseq would not,
  // because the front end turns it into unknown constants, one for each use.
  wire free_ready;
  wire free_valid;
  wire burst_t free_burst;
  wire free_busy;

  // With QUIET_IN_DRAIN defined, the stand-in falls idle in the first cycle of a drain, as the
  // real unit is meant to.
  logic quiet;

`ifdef QUIET_IN_DRAIN
  assign quiet = purge;
`else
  assign quiet = 1'b0;
`endif

  assign plan_ready = quiet ? 1'b1 : free_ready;
  assign burst_valid = quiet ? 1'b0 : free_valid;
  assign burst = free_burst;
  assign busy = quiet ? 1'b0 : free_busy;

endmodule
