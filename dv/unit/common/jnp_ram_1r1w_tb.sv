// Testbench of the two-port RAM wrapper in flop and macro mappings.
module jnp_ram_1r1w_tb;

  localparam int BENCHES = 7;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  // width, depth, expected macro (-1 for flops), expected tiles
  localparam int SHAPE[BENCHES][4] = '{
      '{16, 64, -1, 0},
      '{30, 24, -1, 0},
      '{39, 2048, 2, 16},
      '{100, 100, 2, 2},
      '{90, 64, 0, 4},
      '{100, 64, 1, 2},
      '{46, 128, 2, 1}
  };

  // Read the table through a function in parameter overrides. Verilator 5.052 does not take an
  // element of a 2-D localparam as a constant there.
  function automatic int shape(int bench, int field);
    return SHAPE[bench][field];
  endfunction

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];
  int                 reads [BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar i = 0; i < BENCHES; i++) begin : g_bench
    jnp_ram_1r1w_bench #(
        .WIDTH (shape(i, 0)),
        .DEPTH (shape(i, 1)),
        .MACRO (shape(i, 2)),
        .TILES (shape(i, 3)),
        .CYCLES(CYCLES)
    ) u_bench (
        .clk   (clk),
        .done  (done[i]),
        .errors(errors[i]),
        .reads (reads[i])
    );
  end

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
    total = jnp_sva_pkg::failures;
    for (int i = 0; i < BENCHES; i++) begin
      $display("%0dx%0d: %0d reads, %0d errors", SHAPE[i][1], SHAPE[i][0], reads[i], errors[i]);
      total += errors[i];
    end
    if (total == 0) $display("TEST PASSED common_ram_1r1w");
    $finish;
  end

endmodule
