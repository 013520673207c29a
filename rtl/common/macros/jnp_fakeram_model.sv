// Simulation model of a one-port fakeram macro.
module jnp_fakeram_model #(
    parameter int WORDS = 256,
    parameter int BITS  = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  // The Liberty view does not say what the read port drives on a write or idle cycle, so the
  // model drives X then and the wrapper must hold its own copy.
  // Unknown controls on an enabled cycle spoil the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && $isunknown({we_in, addr_in})) begin
      for (int i = 0; i < WORDS; i++) mem[i] <= 'x;
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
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
