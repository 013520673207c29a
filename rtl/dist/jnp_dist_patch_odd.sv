// Second write path of the patch buffer, for the odd rows of a split depthwise patch.
module jnp_dist_patch_odd
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter int ENTRY_W = 256,
    parameter int BANK_ADDR_W = 7
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    // verilator lint_off UNUSEDSIGNAL
    // The plan serves every part of the network, and each reads its own fields.
    input feed_plan_t                    plan,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          split,
    input logic                          open,       // the plan of the layer is ready
    input logic       [             1:0] half_busy,  // full, or its odd rows are written
    input logic                          word_half,  // half the word port writes
    input logic                          word_take,
    input logic       [PATCH_BANK_W-1:0] word_bank,

    input  logic               in_valid,
    output logic               in_ready,
    input  logic [ENTRY_W-1:0] in_entry,
    input  logic               in_last,

    output logic                   take,
    output logic                   half,
    output logic                   filled_half,
    output logic                   write_done,
    output logic [PATCH_BANKS-1:0] bank_we,
    output logic [BANK_ADDR_W-1:0] waddr,
    output logic [    ENTRY_W-1:0] wdata,
    output logic                   idle
);

  // COUNTERS
  // The counters walk the even row above each odd row, so they start at zero like those of
  // the word port, and the pitch is added to the write address. An odd word waits when the
  // word port writes the same bank in that cycle, because the word port's ready comes from
  // flops alone.
  logic [PATCH_ADDR_W-1:0] addr;
  logic [PATCH_ADDR_W-1:0] write_addr;
  logic                    block_start;

  jnp_dist_walker #(
      .ODD_ROWS(1'b1)
  ) u_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .plan       (plan),
      .split      (1'b1),
      .take       (take),
      .last       (in_last),
      .addr       (addr),
      .next_plane (),
      .row_end    (),
      .block_start(block_start)
  );

  assign write_addr = addr + PATCH_ADDR_W'(plan.pitch);

  assign in_ready = open && split && !half_busy[half]
      && !(word_take && word_bank == write_addr[PATCH_BANK_W-1:0]);
  assign take = in_valid && in_ready && !flush;

  // The word port alone moves through the halves in other layers, so the odd rows follow it
  // there and start a split layer on its half.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) half <= 1'b0;
    else if (!split) half <= word_half;
    else if (take && in_last) half <= !half;
  end

  // WRITE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_we <= '0;
      write_done <= 1'b0;
    end else begin
      bank_we <= take ? PATCH_BANKS'(1) << write_addr[PATCH_BANK_W-1:0] : '0;
      write_done <= take && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      filled_half <= half;
      waddr <= {half, write_addr[PATCH_ADDR_W-1:PATCH_BANK_W]};
      wdata <= in_entry;
    end
  end

  assign idle = block_start && !write_done;

endmodule
