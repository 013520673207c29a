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

  (* anyseq *)logic   free_ready;
  (* anyseq *)logic   free_valid;
  (* anyseq *)burst_t free_burst;
  (* anyseq *)logic   free_busy;

  assign plan_ready = free_ready;
  assign burst_valid = free_valid;
  assign burst = free_burst;
  assign busy = free_busy;

endmodule
