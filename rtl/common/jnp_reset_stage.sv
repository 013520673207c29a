// Registered copy of the block reset that drives the reset net of one unit.
module jnp_reset_stage (
    input  logic clk,
    input  logic rst_n,
    output logic unit_rst_n
);

  // The copy has no reset of its own. It follows rst_n one cycle late, so it is low from the second
  // reset edge on whatever it held at power-up.
  always_ff @(posedge clk) unit_rst_n <= rst_n;

endmodule
