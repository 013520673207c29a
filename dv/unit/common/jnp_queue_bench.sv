// Random traffic through one FIFO or skid buffer, checked against a queue model.
module jnp_queue_bench #(
    parameter bit SKID   = 1'b0,
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 24,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   transfers
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               flush;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  // DEVICE UNDER TEST
  if (SKID) begin : g_dut
    jnp_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end else begin : g_dut
    jnp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $error("%s of depth %0d at %0t: %s", SKID ? "skid" : "fifo", DEPTH, $time, what);
    end
  endtask

  // TRAFFIC AND MODEL
  initial begin
    logic [WIDTH-1:0] model     [$];
    logic             holding;
    int               valid_pct;
    int               ready_pct;

    done = 1'b0;
    errors = 0;
    transfers = 0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    holding = 1'b0;

    // Nothing is accepted in reset
    while (rst_n !== 1'b1) begin
      @(negedge clk);
      in_valid = 1'b1;
      #1;
      if (rst_n === 1'b0 && in_ready !== 1'b0) fail("in_ready asserted in reset");
    end
    in_valid = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Traffic mix changes every 500 cycles, with a full-rate phase at the end
      if (cycle % 500 == 0) begin
        valid_pct = $urandom_range(10, 100);
        ready_pct = $urandom_range(10, 100);
      end
      if (cycle >= CYCLES - 400) begin
        valid_pct = 100;
        ready_pct = 100;
      end

      if (!holding) begin
        in_valid = $urandom_range(99) < valid_pct;
        in_data  = WIDTH'($urandom());
      end
      out_ready = $urandom_range(99) < ready_pct;
      flush = !SKID && cycle < CYCLES - 400 && $urandom_range(63) == 0;
      #1;

      // Outputs against the model
      if (out_valid !== (model.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d held", out_valid, model.size()));
      end
      if (out_valid && out_data !== model[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));
      end
      if (!SKID && count !== COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (!SKID && in_ready !== (!flush && model.size() < DEPTH)) fail("in_ready wrong");
      if (SKID && in_ready !== (model.size() < 2)) fail("in_ready wrong");

      // Throughput at full rate
      if (DEPTH > 1 && cycle >= CYCLES - 300 && !(in_ready && out_valid)) begin
        fail("full-rate traffic stalled");
      end

      // Transfers at the coming edge
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        transfers++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
      if (flush) model.delete();
      holding = in_valid && !in_ready && !flush;
    end

    done = 1'b1;
  end

endmodule
