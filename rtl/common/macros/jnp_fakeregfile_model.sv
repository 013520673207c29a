// Simulation model of a fakeregfile macro with one read and one write port.
module jnp_fakeregfile_model #(
    parameter int WORDS = 32,
    parameter int BITS  = 46
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && $isunknown(waddr_in)) begin
      for (int i = 0; i < WORDS; i++) mem[i] <= 'x;
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the row written on the same edge returns the old contents. The read port is
  // X on idle cycles, so the wrapper must hold its own copy.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

  // BACKDOOR
  function automatic logic [BITS-1:0] peek(input logic [$clog2(WORDS)-1:0] ram_row);
    return mem[ram_row];
  endfunction

  function automatic void poke(input logic [$clog2(WORDS)-1:0] ram_row,
                               input logic [BITS-1:0] ram_word);
    mem[ram_row] = ram_word;
  endfunction

endmodule
