// Registered copy of the block reset that drives the reset net of one unit.
module jnp_reset_stage (
    input  logic clk,
    input  logic rst_n,
    output logic unit_rst_n
);

  // The copy has no reset of its own. It follows rst_n one cycle late, so it is low from the second
  // reset edge on whatever it held at power-up. It is kept, because synthesis otherwise joins the
  // stages of all units with each other and with any other register of rst_n into one flop.
  (* keep *) logic stage;

  always_ff @(posedge clk) stage <= rst_n;

  assign unit_rst_n = stage;

endmodule
