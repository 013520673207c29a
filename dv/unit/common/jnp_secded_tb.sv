// Testbench of both SECDED codecs.
module jnp_secded_tb;

  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic done_137;
  logic done_39;
  int   errors_137;
  int   errors_39;

  jnp_secded_bench #(
      .CODE_W(137),
      .SEED  (11)
  ) u_bench_137 (
      .done  (done_137),
      .errors(errors_137)
  );

  jnp_secded_bench #(
      .CODE_W(39),
      .SEED  (12)
  ) u_bench_39 (
      .done  (done_39),
      .errors(errors_39)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    fork
      begin
        wait (done_137 === 1'b1 && done_39 === 1'b1);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog expired");
      end
    join_any
    disable fork;
    if (errors_137 == 0 && errors_39 == 0) $display("TEST PASSED common_secded");
    else $error("%0d errors in SECDED137, %0d in SECDED39", errors_137, errors_39);
    $finish;
  end

endmodule
