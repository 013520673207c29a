// Pixel block of the streamed tile, and the mask of its pixels that lie inside the layer.
module jnp_dist_pixels
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    // verilator lint_off UNUSEDSIGNAL
    // The plan and the layer serve every part of the network, and each reads its own fields.
    input feed_plan_t plan,
    input layer_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic step,  // a tile starts a new block, the first one included
    input logic load,  // form the mask of the present block
    input logic chain,  // the next half follows at once
    input logic chain_step,  // and starts a new block
    output logic [NUM_PE-1:0] active
);

  // BLOCK POSITION
  logic [ DIM_W-1:0] block_y;
  logic [ DIM_W-1:0] block_x;
  logic              block_seen;
  logic [ DIM_W-1:0] next_y;
  logic [ DIM_W-1:0] next_x;
  logic [NUM_PE-1:0] active_here;  // mask of the present block position
  logic [NUM_PE-1:0] active_next;  // and of the one after it
  logic              row_done;

  // LAYER STEPS
  // The block steps and the first block column that ends a row are registered, so a step holds
  // one compare or one add. The plan settles in its shape state, several cycles ahead of its
  // ready and of the first block step.
  logic [ DIM_W-1:0] step_x;
  logic [ DIM_W-1:0] step_y;
  logic [ DIM_W-1:0] last_x;

  always_ff @(posedge clk) begin
    step_x <= DIM_W'(1) << plan.width_log2;
    step_y <= DIM_W'(NUM_PE) >> plan.width_log2;
    last_x <= cfg.out_w > step_x ? cfg.out_w - step_x : '0;
  end

  assign row_done = block_x >= last_x;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      block_y <= '0;
      block_x <= '0;
      block_seen <= 1'b0;
    end else if (step) begin
      block_seen <= 1'b1;
      if (block_seen) begin
        if (row_done) begin
          block_x <= '0;
          block_y <= block_y + step_y;
        end else begin
          block_x <= block_x + step_x;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      active <=
          pixel_mask(plan.width_log2, clip_left(cfg.out_h, block_y), clip_left(cfg.out_w, block_x));
    end else if (chain) begin
      active <= chain_step && block_seen ? active_next : active_here;
    end
  end

  // NEXT BLOCK
  // Both masks settle two cycles after a block step, and halves are at least eight issues
  // long.
  always_ff @(posedge clk) begin
    if (row_done) begin
      next_x <= '0;
      next_y <= block_y + step_y;
    end else begin
      next_x <= block_x + step_x;
      next_y <= block_y;
    end
    active_here <= pixel_mask(
        plan.width_log2, clip_left(cfg.out_h, block_y), clip_left(cfg.out_w, block_x)
    );
    active_next <= pixel_mask(
        plan.width_log2, clip_left(cfg.out_h, next_y), clip_left(cfg.out_w, next_x)
    );
  end

endmodule
