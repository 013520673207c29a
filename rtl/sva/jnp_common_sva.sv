// Generic handshake and FIFO checkers, bound to the shared library.
package jnp_sva_pkg;

  // Testbenches read this count before they declare a pass.
  int unsigned failures;  // 2-state, so it starts at 0

endpackage

module jnp_handshake_sva #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,  // the offer may be withdrawn in the next cycle
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  logic stalled;

  assign stalled = rst_n && valid && !ready && !flush;

  valid_known_a :
  assert property (@(posedge clk) rst_n |-> !$isunknown(valid))
  else begin
    jnp_sva_pkg::failures++;
    $error("valid is unknown after reset");
  end

  valid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("valid withdrawn before ready");
  end

  data_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(data))
  else begin
    jnp_sva_pkg::failures++;
    $error("payload changed while waiting for ready");
  end

endmodule

module jnp_fifo_sva #(
    parameter int DEPTH = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       push,
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] next_count;

  assign next_count = flush ? '0 : count + COUNT_W'(push) - COUNT_W'(pop);

  no_push_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("push into a full FIFO");
  end

  no_pop_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("pop from an empty FIFO");
  end

  count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("count above depth");
  end

  count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(next_count))
  else begin
    jnp_sva_pkg::failures++;
    $error("count does not follow push, pop and flush");
  end

endmodule

// FIFO
bind jnp_fifo jnp_fifo_sva #(
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .count(count)
);

bind jnp_fifo jnp_handshake_sva #(
    .WIDTH(WIDTH)
) u_in_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
);

bind jnp_fifo jnp_handshake_sva #(
    .WIDTH(WIDTH)
) u_out_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

// SKID BUFFER
bind jnp_skid jnp_fifo_sva #(
    .DEPTH(2)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(1'b0),
    .push (push),
    .pop  (pop),
    .count({1'b0, out_valid} + {1'b0, skid_valid})
);

bind jnp_skid jnp_handshake_sva #(
    .WIDTH(WIDTH)
) u_in_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(1'b0),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
);

bind jnp_skid jnp_handshake_sva #(
    .WIDTH(WIDTH)
) u_out_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(1'b0),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

// ORDER AND LOSS
// One word at a time is followed from its push to its pop. It must leave exactly when the words
// ahead of it have left, with the data it entered with. The same checks are proven on the formal
// wrappers of jnp_fifo and jnp_skid, where any word may be followed. The data is compared with ===
// because some writers leave unused fields unknown (descriptor entries of the DMA burst order).
module jnp_order_sva #(
    parameter int WIDTH   = 1,
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               push,
    input logic               pop,
    input logic [  WIDTH-1:0] in_data,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked;
  logic               leaving;

  assign leaving = tracking && pop && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop) begin
        tracking <= ahead != '0;
        ahead    <= ahead - 1'b1;
      end
    end else if (push) begin
      tracking <= 1'b1;
      tracked  <= in_data;
      ahead    <= count - COUNT_W'(pop);
    end
  end

  order_a :
  assert property (@(posedge clk) disable iff (!rst_n) leaving |-> out_data === tracked)
  else begin
    jnp_sva_pkg::failures++;
    $error("word left out of order or changed");
  end

  held_a :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tracking |-> count > ahead)
  else begin
    jnp_sva_pkg::failures++;
    $error("word lost: %0d held, %0d ahead of the followed word", count, ahead);
  end

endmodule

bind jnp_fifo jnp_order_sva #(
    .WIDTH  (WIDTH),
    .COUNT_W($clog2(DEPTH + 1))
) u_order_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .push    (push),
    .pop     (pop),
    .in_data (in_data),
    .out_data(out_data),
    .count   (count)
);

bind jnp_skid jnp_order_sva #(
    .WIDTH  (WIDTH),
    .COUNT_W(2)
) u_order_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (1'b0),
    .push    (push),
    .pop     (pop),
    .in_data (in_data),
    .out_data(out_data),
    .count   ({1'b0, out_valid} + {1'b0, skid_valid})
);
