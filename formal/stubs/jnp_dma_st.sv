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

  (* anyseq *) logic free_plan_ready;
  (* anyseq *) logic free_wbeat;
  (* anyseq *) logic [AXI_STRB_W-1:0] free_strb;
  (* anyseq *) logic [1:0] free_valid;
  (* anyseq *) logic free_idle;

  assign plan_ready = free_plan_ready;
  assign wbeat_valid = free_wbeat;
  assign wbeat_data = '0;
  assign wbeat_strb = free_strb;
  assign idle = free_idle;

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
