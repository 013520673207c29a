// Patch buffer address of one write path, walked plane by plane and row by row.
module jnp_dist_walker
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter bit ODD_ROWS = 1'b0  // the path writes the odd rows of a split patch
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    // verilator lint_off UNUSEDSIGNAL
    // The plan serves every part of the network, and each reads its own fields.
    input  feed_plan_t                    plan,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          split,
    input  logic                          take,
    input  logic                          last,        // the word ends the patch
    output logic       [PATCH_ADDR_W-1:0] addr,
    output logic       [             1:0] next_plane,
    output logic                          row_end,     // the word ends the last row of its plane
    output logic                          block_start  // no word of the block is written yet
);

  // COUNTERS
  // Each plane row starts a pitch apart, and a split patch leaves the rows of the other path
  // between them. A held patch places its blocks one after the other.
  logic [PATCH_ADDR_W-1:0] fill_base;
  logic [PATCH_ADDR_W-1:0] next_base;
  logic [             1:0] plane;
  logic [ PATCH_DIM_W-1:0] row;
  logic [ PATCH_DIM_W-1:0] col;
  logic [PATCH_ADDR_W-1:0] row_start;
  logic [ PATCH_DIM_W-1:0] plane_rows;
  logic [ PATCH_DIM_W-1:0] plane_cols;
  logic [ PATCH_DIM_W-1:0] row_step;
  logic [PATCH_ADDR_W-1:0] row_pitch;
  logic [PATCH_ADDR_W-1:0] step_pitch;  // between the rows this path writes
  logic                    last_row;

  assign plane_rows = plane[1] ? plan.rows_odd : plan.rows_even;
  assign plane_cols = plane[0] ? plan.cols_odd : plan.cols_even;
  assign next_plane = following_plane(plan.stride2, plan.rows_odd, plan.cols_odd, plane);
  assign row_step   = split ? PATCH_DIM_W'(2) : PATCH_DIM_W'(1);
  assign step_pitch = split ? row_pitch : PATCH_ADDR_W'(plan.pitch);

  // The odd path counts the even row above each odd row it writes, so it has no further row in
  // the plane once row + 3 lies past it.
  if (ODD_ROWS) begin : g_odd
    assign last_row = {1'b0, row} + (PATCH_DIM_W + 1)'(3) >= {1'b0, plane_rows};
  end else begin : g_even
    assign last_row = {1'b0, row} + {1'b0, row_step} >= {1'b0, plane_rows};
  end

  // Split patches are never held, so the odd path fills a single block.
  assign row_pitch = PATCH_ADDR_W'(plan.pitch) << 1;
  assign next_base = next_plane == '0 && !ODD_ROWS ? fill_base + plan.block_words : fill_base;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || take && last) begin
      plane <= '0;
      row <= '0;
      col <= '0;
      row_start <= '0;
      addr <= '0;
      fill_base <= '0;
    end else if (take) begin
      if (col != plane_cols - 1'b1) begin
        col  <= col + 1'b1;
        addr <= addr + 1'b1;
      end else if (!last_row) begin
        col <= '0;
        row <= row + row_step;
        row_start <= row_start + step_pitch;
        addr <= row_start + step_pitch;
      end else begin
        col <= '0;
        row <= '0;
        plane <= next_plane;
        fill_base <= next_base;
        row_start <= next_base + plan.plane_base[next_plane];
        addr <= next_base + plan.plane_base[next_plane];
      end
    end
  end

  assign row_end = last_row && col == plane_cols - 1'b1;
  assign block_start = plane == '0 && row == '0 && col == '0;

endmodule
