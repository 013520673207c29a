// Queue credits of every PE, as the distribution network counts them.
module jnp_dist_credits
  import jnp_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic [NUM_PE-1:0] spend,
    input  logic [NUM_PE-1:0] q_pop,
    output logic [NUM_PE-1:0] has_credit
);

  // LEVELS
  // Each count is kept as a thermometer (bit k set while more than k credits are left), so a
  // spend or a return only shifts it and has_credit is a flop. A binary count put an add and a
  // compare behind the late spend, and the flags missed the clock in the whole block.
  logic [QUEUE_DEPTH-1:0] level[NUM_PE];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PE; p++) level[p] <= '1;
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        if (spend[p] && !q_pop[p]) level[p] <= level[p] >> 1;
        else if (q_pop[p] && !spend[p]) level[p] <= {level[p][QUEUE_DEPTH-2:0], 1'b1};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) has_credit[p] = level[p][0];
  end

endmodule
