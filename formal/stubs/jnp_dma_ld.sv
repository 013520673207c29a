// Load writer stand-in with free outputs, for proofs of the DMA control.
module jnp_dma_ld
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 4,
    parameter int PORT_DEPTH = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               drain,
    input  logic                               beat_valid,
    input  logic              [AXI_DATA_W-1:0] beat_data,
    input  logic                               beat_ok,
    input  beat_info_t                         beat_info,
    output logic                               beat_release,
    output logic                               done_valid,
    input  logic                               done_ready,
    output logic              [           3:0] done_tag,
           jnp_spad_if.client                  spad_wr0,
           jnp_spad_if.client                  spad_wr1,
    output logic                               idle
);

  // Undriven nets take one free value a cycle in the proof. A variable marked anyseq would not,
  // because the front end turns it into unknown constants, one for each use.
  wire free_release;
  wire free_done;
  wire [3:0] free_tag;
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

  assign beat_release = free_release;
  assign done_valid = quiet ? 1'b0 : free_done;
  assign done_tag = free_tag;
  assign idle = quiet ? 1'b1 : free_idle;

  assign spad_wr0.req_valid = free_valid[0];
  assign spad_wr0.req_write = 1'b1;
  assign spad_wr0.req_addr = '0;
  assign spad_wr0.req_wdata = '0;
  assign spad_wr0.req_wmask = '1;
  assign spad_wr1.req_valid = free_valid[1];
  assign spad_wr1.req_write = 1'b1;
  assign spad_wr1.req_addr = '0;
  assign spad_wr1.req_wdata = '0;
  assign spad_wr1.req_wmask = '1;

endmodule
