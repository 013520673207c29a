// Testbench of the single-port RAM wrapper in flop and macro mappings.
module jnp_ram_sp_tb;

  localparam int BENCHES = 10;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  // width, depth, expected macro (-1 for flops), expected tiles
  localparam int SHAPE[BENCHES][4] = '{
      '{16, 64, -1, 0},
      '{64, 64, -1, 0},
      '{20, 100, -1, 0},
      '{137, 2048, 5, 4},
      '{39, 2048, 5, 1},
      '{100, 1000, 3, 12},
      '{256, 256, 0, 1},
      '{64, 128, 4, 1},
      '{40, 300, 4, 3},
      '{32, 256, 2, 1}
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
    jnp_ram_sp_bench #(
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
    if (total == 0) $display("TEST PASSED common_ram_sp");
    $finish;
  end

endmodule
