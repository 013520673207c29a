// Order and loss checks of jnp_skid for the proof.
module jnp_skid_formal #(
    parameter int WIDTH = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             push;
  logic             pop;
  logic [      1:0] count;

  jnp_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // RESET
  // The proof starts in reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset :
  assume property (@(posedge clk) started || !rst_n);

  // WORDS HELD
  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= count + 2'(push) - 2'(pop);
  end

  // TRACKED WORD
  logic             tracking;
  logic [      1:0] ahead;
  logic [WIDTH-1:0] tracked;
  logic             leaving;

  assign leaving = tracking && pop && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop) begin
        tracking <= ahead != '0;
        ahead <= ahead - 1'b1;
      end
    end else if (push && pick) begin
      tracking <= 1'b1;
      tracked <= in_data;
      ahead <= count - 2'(pop);
    end
  end

  a_order :
  assert property (@(posedge clk) !rst_n || !leaving || out_data == tracked);
  a_held :
  assert property (@(posedge clk) !rst_n || !tracking || count > ahead);
  a_count :
  assert property (@(posedge clk) !rst_n || count <= 2'd2);
  a_valid :
  assert property (@(posedge clk) !rst_n || out_valid == (count != '0));
  a_ready :
  assert property (@(posedge clk) !rst_n || in_ready == (count != 2'd2));

endmodule
