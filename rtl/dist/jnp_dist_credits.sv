// Queue credits of every PE, as the distribution network counts them.
module jnp_dist_credits
  import jnp_pkg::*;
#(
    parameter int CREDIT_W = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic [NUM_PE-1:0] spend,
    input  logic [NUM_PE-1:0] q_pop,
    output logic [NUM_PE-1:0] has_credit
);

  // COUNTS
  // has_credit is registered beside the count rather than decoded from it, because it gates
  // the ready of the word port.
  logic [CREDIT_W-1:0] credit     [NUM_PE];
  logic [CREDIT_W-1:0] credit_next[NUM_PE];

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      credit_next[p] = credit[p] - CREDIT_W'(spend[p]) + CREDIT_W'(q_pop[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PE; p++) credit[p] <= CREDIT_W'(QUEUE_DEPTH);
      has_credit <= '1;
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        credit[p] <= credit_next[p];
        has_credit[p] <= credit_next[p] != '0;
      end
    end
  end

endmodule
