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

  tile_rec_t       entry [2];
  logic            rd;
  logic            wr;
  logic      [1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd <= 1'b0;
      wr <= 1'b0;
      count <= '0;
    end else begin
      if (push) wr <= !wr;
      if (pop) rd <= !rd;
      count <= count + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entry[wr] <= push_rec;
  end

  assign full  = count == 2'd2;
  assign valid = count != '0;
  assign head  = entry[rd];

endmodule
