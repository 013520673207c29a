// Synchronous FIFO with flop storage and a flush.
module jnp_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem     [DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic             full;
  logic             push;
  logic             pop;

  // HEAD AND THE WORD BEHIND IT
  logic [WIDTH-1:0] head;
  logic [WIDTH-1:0] second;
  logic [PTR_W-1:0] rd_next;

  // HANDSHAKE
  // A push is refused while flush is asserted. A pop in the same cycle still completes.
  assign full = count == COUNT_W'(DEPTH);
  assign in_ready = rst_n && !flush && !full;
  assign out_valid = count != '0;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  assign out_data = head;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // HEAD REGISTER
  // The reader sees this register rather than a DEPTH-way mux, and the word behind it is picked by
  // a registered pointer, so a late pop steers only the last 2:1 mux. An empty head loads in_data
  // even without a push, which keeps in_ready and the reset off its enable.
  always_comb begin
    second = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_next == PTR_W'(i)) second |= mem[i];
    end
  end

  always_ff @(posedge clk) begin
    if (pop && count > COUNT_W'(1)) head <= second;
    else if (pop || count == '0) head <= in_data;
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr  <= '0;
      rd_next <= DEPTH > 1 ? PTR_W'(1) : '0;
      count   <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr == LAST ? '0 : wr_ptr + 1'b1;
      if (pop) rd_next <= rd_next == LAST ? '0 : rd_next + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

endmodule
