// Order and loss checks of jnp_fifo for the proof.
module jnp_fifo_formal #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;

  jnp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // The proof starts in reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset :
  assume property (@(posedge clk) started || !rst_n);

  // TRACKED WORD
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
        ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracking <= 1'b1;
      tracked <= in_data;
      ahead <= count - COUNT_W'(pop);
    end
  end

  a_order :
  assert property (@(posedge clk) !rst_n || !leaving || out_data == tracked);
  a_held :
  assert property (@(posedge clk) !rst_n || !tracking || count > ahead);
  a_count :
  assert property (@(posedge clk) !rst_n || count <= COUNT_W'(DEPTH));
  a_valid :
  assert property (@(posedge clk) !rst_n || out_valid == (count != '0));

endmodule
