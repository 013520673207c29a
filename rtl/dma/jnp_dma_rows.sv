// Walks the rows of a 4-D transfer and plans the byte alignment of each row.
module jnp_dma_rows
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter bit STORE = 1'b0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            purge,
    input  logic            xfer_valid,
    output logic            xfer_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The direction was used to pick the walker.
    input  xfer_t           xfer,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [3:0] xfer_tag,
    output logic            plan_valid,
    input  logic            plan_ready,
    output row_plan_t       plan,
    output logic            busy
);

  localparam int LOW_W = 32;
  localparam int HIGH_W = AXI_ADDR_W - LOW_W;

  // WALKER STATE
  // A memory address adds its stride in the low 32 bits only. The carry out is kept in a flag
  // and added to the high bits at the next step and at the plan, to keep every add within 32 bits.
  logic                   active;
  logic [           15:0] left1;
  logic [           15:0] left2;
  logic [           15:0] left3;
  logic [           15:0] count1;
  logic [           15:0] count2;
  logic [ AXI_ADDR_W-1:0] ext_line;
  logic [ AXI_ADDR_W-1:0] ext_plane;
  logic [ AXI_ADDR_W-1:0] ext_cube;
  logic                   line_carry;
  logic                   plane_carry;
  logic                   cube_carry;
  logic [           31:0] ext_stride1;
  logic [           31:0] ext_stride2;
  logic [           31:0] ext_stride3;
  logic [SPAD_ADDR_W-1:0] spad_line;
  logic [SPAD_ADDR_W-1:0] spad_plane;
  logic [SPAD_ADDR_W-1:0] spad_cube;
  logic [SPAD_ADDR_W-1:0] spad_stride1;
  logic [SPAD_ADDR_W-1:0] spad_stride2;
  logic [SPAD_ADDR_W-1:0] spad_stride3;
  logic [           15:0] size_m1;
  logic [            3:0] tag;

  logic                   last1;
  logic                   last2;
  logic                   last3;
  logic                   step;
  logic                   load;
  logic [     HIGH_W-1:0] line_high;
  logic [     HIGH_W-1:0] plane_high;
  logic [     HIGH_W-1:0] cube_high;
  logic [        LOW_W:0] ext_next1;
  logic [        LOW_W:0] ext_next2;
  logic [        LOW_W:0] ext_next3;
  logic [SPAD_ADDR_W-1:0] spad_next1;
  logic [SPAD_ADDR_W-1:0] spad_next2;
  logic [SPAD_ADDR_W-1:0] spad_next3;

  assign last1 = left1 == 16'd1;
  assign last2 = left2 == 16'd1;
  assign last3 = left3 == 16'd1;
  assign step = active && (!plan_valid || plan_ready);
  assign xfer_ready = !active && !purge;
  assign busy = active || plan_valid;

  // The walker fields load whenever the walker is idle and a transfer waits, also during a purge.
  // The purge arrives late from the command processor, and this keeps it off their enables.
  assign load = xfer_valid && !active;

  assign line_high = ext_line[AXI_ADDR_W-1:LOW_W] + HIGH_W'(line_carry);
  assign plane_high = ext_plane[AXI_ADDR_W-1:LOW_W] + HIGH_W'(plane_carry);
  assign cube_high = ext_cube[AXI_ADDR_W-1:LOW_W] + HIGH_W'(cube_carry);
  assign ext_next1 = {1'b0, ext_line[LOW_W-1:0]} + {1'b0, ext_stride1};
  assign ext_next2 = {1'b0, ext_plane[LOW_W-1:0]} + {1'b0, ext_stride2};
  assign ext_next3 = {1'b0, ext_cube[LOW_W-1:0]} + {1'b0, ext_stride3};
  assign spad_next1 = spad_line + spad_stride1;
  assign spad_next2 = spad_plane + spad_stride2;
  assign spad_next3 = spad_cube + spad_stride3;

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      active <= 1'b0;
    end else if (xfer_valid && xfer_ready) begin
      active <= 1'b1;
    end else if (step && last1 && last2 && last3) begin
      active <= 1'b0;
    end
  end

  // ROW STEP
  always_ff @(posedge clk) begin
    if (load) begin
      left1 <= xfer.count1;
      left2 <= xfer.count2;
      left3 <= xfer.count3;
      count1 <= xfer.count1;
      count2 <= xfer.count2;
      ext_line <= xfer.ext_addr;
      ext_plane <= xfer.ext_addr;
      ext_cube <= xfer.ext_addr;
      line_carry <= 1'b0;
      plane_carry <= 1'b0;
      cube_carry <= 1'b0;
      ext_stride1 <= xfer.ext_stride1;
      ext_stride2 <= xfer.ext_stride2;
      ext_stride3 <= xfer.ext_stride3;
      spad_line <= xfer.spad_addr;
      spad_plane <= xfer.spad_addr;
      spad_cube <= xfer.spad_addr;
      spad_stride1 <= xfer.spad_stride1;
      spad_stride2 <= xfer.spad_stride2;
      spad_stride3 <= xfer.spad_stride3;
      size_m1 <= xfer.size0 - 16'd1;
      tag <= xfer_tag;
    end else if (step) begin
      if (!last1) begin
        left1 <= left1 - 16'd1;
        ext_line <= {line_high, ext_next1[LOW_W-1:0]};
        line_carry <= ext_next1[LOW_W];
        spad_line <= spad_next1;
      end else if (!last2) begin
        left1 <= count1;
        left2 <= left2 - 16'd1;
        ext_line <= {plane_high, ext_next2[LOW_W-1:0]};
        ext_plane <= {plane_high, ext_next2[LOW_W-1:0]};
        line_carry <= ext_next2[LOW_W];
        plane_carry <= ext_next2[LOW_W];
        spad_line <= spad_next2;
        spad_plane <= spad_next2;
      end else begin
        left1 <= count1;
        left2 <= count2;
        left3 <= left3 - 16'd1;
        ext_line <= {cube_high, ext_next3[LOW_W-1:0]};
        ext_plane <= {cube_high, ext_next3[LOW_W-1:0]};
        ext_cube <= {cube_high, ext_next3[LOW_W-1:0]};
        line_carry <= ext_next3[LOW_W];
        plane_carry <= ext_next3[LOW_W];
        cube_carry <= ext_next3[LOW_W];
        spad_line <= spad_next3;
        spad_plane <= spad_next3;
        spad_cube <= spad_next3;
      end
    end
  end

  // ROW PLAN
  logic [ 4:0] out_low;
  logic [ 4:0] in_off;
  // verilator lint_off UNUSEDSIGNAL
  // Only the beat and word counts above the start offset are kept.
  logic [16:0] beat_end;
  logic [16:0] word_end;
  // verilator lint_on UNUSEDSIGNAL

  // Loads rotate memory bytes into scratchpad chunks, stores the other way round.
  assign in_off   = STORE ? spad_line[4:0] : ext_line[4:0];
  assign out_low  = STORE ? ext_line[4:0] : spad_line[4:0];
  assign beat_end = {12'd0, ext_line[4:0]} + {1'b0, size_m1};
  assign word_end = {13'd0, spad_line[3:0]} + {1'b0, size_m1};

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      plan_valid <= 1'b0;
    end else if (step) begin
      plan_valid <= 1'b1;
    end else if (plan_ready) begin
      plan_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      plan.ext_addr <= {line_high, ext_line[LOW_W-1:0]};
      plan.spad_addr <= spad_line;
      plan.beats_m1 <= beat_end[16:5];
      plan.words_m1 <= word_end[16:4];
      plan.align.rot <= out_low - in_off;
      plan.align.head <= out_low;
      plan.align.tail <= out_low + size_m1[4:0];
      plan.xfer_last <= last1 && last2 && last3;
      plan.tag <= tag;
    end
  end

endmodule
