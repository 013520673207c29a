// Testbench of the FIFO and the skid buffer.
module jnp_queue_tb;

  localparam int BENCHES = 4;
  localparam int WATCHDOG_CYCLES = 30000;

  logic               clk;
  logic               rst_n;
  logic [BENCHES-1:0] done;
  int                 errors   [BENCHES];
  int                 transfers[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // BENCHES
  jnp_queue_bench #(
      .SKID (1'b0),
      .DEPTH(4)
  ) u_fifo_4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .done     (done[0]),
      .errors   (errors[0]),
      .transfers(transfers[0])
  );

  jnp_queue_bench #(
      .SKID (1'b0),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .done     (done[1]),
      .errors   (errors[1]),
      .transfers(transfers[1])
  );

  jnp_queue_bench #(
      .SKID (1'b0),
      .DEPTH(5),
      .WIDTH(70)
  ) u_fifo_5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .done     (done[2]),
      .errors   (errors[2]),
      .transfers(transfers[2])
  );

  jnp_queue_bench #(
      .SKID (1'b1),
      .DEPTH(2)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .done     (done[3]),
      .errors   (errors[3]),
      .transfers(transfers[3])
  );

  // RESULT
  initial begin
    int total;
    fork
      wait (&done === 1'b1);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog expired");
      end
    join_any
    disable fork;
    total = 0;
    for (int i = 0; i < BENCHES; i++) begin
      $display("bench %0d: %0d transfers, %0d errors", i, transfers[i], errors[i]);
      total += errors[i];
      if (transfers[i] < 1000) begin
        $error("bench %0d moved too little data", i);
        total++;
      end
    end
    if (jnp_sva_pkg::failures != 0) begin
      $error("%0d assertion failures", jnp_sva_pkg::failures);
      total++;
    end
    if (total == 0) $display("TEST PASSED common_queue");
    $finish;
  end

endmodule
