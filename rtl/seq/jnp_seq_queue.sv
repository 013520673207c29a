// Two-entry queue of tile records.
module jnp_seq_queue
  import jnp_feed_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    input  logic      push,
    input  tile_rec_t push_rec,
    output logic      full,
    output logic      valid,
    input  logic      pop,
    output tile_rec_t head
);

  tile_rec_t       second;
  logic      [1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) count <= '0;
    else count <= count + 2'(push) - 2'(pop);
  end

  // The head is a register of its own, so the walkers and the path select read it without a
  // pointer mux. An empty head loads push_rec even without a push.
  // The second entry takes every push into a queue of one, also when the head pops in that
  // cycle and the push goes to the head instead, so the late pop stays off its enable.
  always_ff @(posedge clk) begin
    if (count == '0 || (pop && count == 2'd1)) head <= push_rec;
    else if (pop) head <= second;
    if (push && count == 2'd1) second <= push_rec;
  end

  assign full  = count == 2'd2;
  assign valid = count != '0;

endmodule
