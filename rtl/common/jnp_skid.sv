// Two-entry skid buffer that registers both valid and ready.
module jnp_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             push;
  logic             pop;

  assign in_ready = rst_n && !skid_valid;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!skid_valid) begin
      out_valid <= push || (out_valid && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (pop) out_data <= skid_data;
    end else if (push && (!out_valid || pop)) begin
      out_data <= in_data;
    end
  end

  // SKID REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) skid_valid <= 1'b0;
    else if (skid_valid) skid_valid <= !pop;
    else skid_valid <= push && out_valid && !pop;
  end

  always_ff @(posedge clk) begin
    if (push && out_valid && !pop) skid_data <= in_data;
  end

endmodule
