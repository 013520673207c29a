// RAM stand-in whose read data is an undriven net, free in every cycle of a proof.
module jnp_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter bit READ_HOLD = 1'b1  // the free read data needs no hold
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // Undriven nets take one free value a cycle in the proof. A variable marked anyseq would not,
  // because the front end turns it into unknown constants, one for each use.
  wire [WIDTH-1:0] value;

  always_ff @(posedge clk) begin
    if (re) rdata <= value;
  end

endmodule
