`timescale 1ns / 1ps

module tb_control_check #(
    parameter int WIDTH = 12
) (
    input logic               clk,
    input logic               rst_n,   // as the design receives it
    input longint             cycle,
    input logic   [WIDTH-1:0] control
);

  int errors = 0;
  bit reset_seen = 1'b0;
  bit unknown_seen = 1'b0;

  // Every control output must be low from the first reset edge on and known at every edge after it.
  // An unknown output is reported once, because it tends to stay unknown for the rest of the run.
  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && !rst_n && control !== '0) begin
      errors++;
      $error("control outputs %b in reset at cycle %0d", control, cycle);
    end
    if (reset_seen && $isunknown(control) && !unknown_seen) begin
      unknown_seen = 1'b1;
      errors++;
      $error("unknown control output at cycle %0d: %b", cycle, control);
    end
  end

endmodule
