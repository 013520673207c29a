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

  (* anyseq *) logic free_ready;
  (* anyseq *) logic free_valid;
  (* anyseq *) row_plan_t free_plan;
  (* anyseq *) logic free_busy;

  assign xfer_ready = free_ready;
  assign plan_valid = free_valid;
  assign plan = free_plan;
  assign busy = free_busy;

endmodule
