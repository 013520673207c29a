// Max and average pooling over the saturated outputs, with a buffer of partial windows.
module jnp_vpu_pool
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic begin_layer,
    input logic advance,

    // LAYER
    input logic                    pool_en,
    input logic                    pool_max,     // 1 max, 0 average
    input logic [             1:0] pool_size,
    input logic [             1:0] pool_stride,
    input logic [       DIM_W-1:0] pooled_h,
    input logic [       DIM_W-1:0] pooled_w,
    input logic [ POOL_ADDR_W-1:0] groups,       // channel groups of 16
    input logic [ POOL_ADDR_W-1:0] row_entries,  // pooled_w * groups
    input logic [             2:0] elem_log2,
    input logic [SPAD_WADDR_W-1:0] out_words,    // words per pixel
    input logic [SPAD_WADDR_W-1:0] out_base,     // word address

    // RESULTS IN
    input  logic                                            in_valid,
    input  logic           [LANES_OUT-1:0][OUT_VALUE_W-1:0] in_value,
    input  pack_meta_t                                      in_meta,
    input  beat_position_t                                  in_position,
    output logic                                            in_ready,

    // POOLED RESULTS OUT
    output logic                                        out_valid,
    output logic       [LANES_OUT-1:0][OUT_VALUE_W-1:0] out_value,
    output pack_meta_t                                  out_meta,
    output logic                                        busy
);

  localparam int GROUP_W = DIM_W - 4;

  // one step of the walk, from window choice to write-back
  typedef struct packed {
    logic                                  update;  // a window holds the pixel
    logic                                  last;    // last step of the layer
    logic                                  rotate;  // first channel at lane 8 of the entry
    logic [POOL_HALVES-1:0]                halves;  // entry halves the beat carries
    logic [DIM_W-1:0]                      py;
    logic [DIM_W-1:0]                      px;
    logic [GROUP_W-1:0]                    group;
    logic [LANES_OUT-1:0][OUT_VALUE_W-1:0] values;  // in entry lane order
    pack_meta_t                            meta;
  } step_t;

  // BUFFER CLEAR
  // Every entry is written free before the first beat of a pooled layer, because a flushed
  // layer can leave windows open and the RAM has no reset.
  logic                   sweep_active;
  logic [POOL_ADDR_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweep_active <= 1'b0;
      sweep_addr   <= '0;
    end else if (begin_layer && pool_en) begin
      sweep_active <= 1'b1;
      sweep_addr   <= '0;
    end else if (sweep_active) begin
      sweep_active <= sweep_addr != POOL_ADDR_W'(POOL_ENTRIES - 1);
      sweep_addr   <= sweep_addr + 1'b1;
    end
  end

  // WINDOW RANGE
  // Pooled rows py with py*S <= y <= py*S + P - 1, clipped to the pooled output.
  function automatic logic [DIM_W+1:0] window_range(
      input logic [DIM_W-1:0] coord, input logic [1:0] size, input logic [1:0] stride,
      input logic [DIM_W-1:0] limit);
    logic [DIM_W-1:0] high;
    logic [DIM_W-1:0] low;
    logic signed [DIM_W:0] first_row;
    logic [DIM_W-1:0] span;

    high = stride == 2'd2 ? coord >> 1 : coord;
    if (high > limit - 1'b1) high = limit - 1'b1;
    first_row = $signed({1'b0, coord}) - $signed({{(DIM_W - 1) {1'b0}}, size}) + (DIM_W + 1)'(1);
    if (first_row <= 0) low = '0;
    else if (stride == 2'd2) low = DIM_W'((first_row + (DIM_W + 1)'(1)) >>> 1);
    else low = DIM_W'(first_row);
    span = high - low;
    return {high >= low ? 2'(span + 1'b1) : 2'd0, high};
  endfunction

  // WALK
  // A beat stays here for one step per window that holds its pixel, and one step if none does.
  logic                                          walk_valid;
  logic       [  LANES_OUT-1:0][OUT_VALUE_W-1:0] walk_values;
  pack_meta_t                                    walk_meta;
  logic       [    GROUP_W-1:0]                  walk_group;
  logic                                          walk_rotate;
  logic       [POOL_HALVES-1:0]                  walk_halves;
  logic                                          walk_layer_last;
  logic       [      DIM_W-1:0]                  walk_row_high;
  logic       [      DIM_W-1:0]                  walk_col_high;
  logic       [            1:0]                  walk_rows;
  logic       [            1:0]                  walk_cols;
  logic       [            1:0]                  walk_dy;
  logic       [            1:0]                  walk_dx;
  logic                                          walk_last_col;
  logic                                          walk_last_step;
  logic                                          take;
  logic       [      DIM_W+1:0]                  row_range;
  logic       [      DIM_W+1:0]                  col_range;

  // Lanes of a beat that starts at channel 8 of its group are turned to the entry lanes.
  logic       [  LANES_OUT-1:0][OUT_VALUE_W-1:0] turned_value;
  logic       [  LANES_OUT-1:0]                  turned_valid;

  always_comb begin
    for (int l = 0; l < LANES_OUT; l++) begin
      turned_value[l] = in_value[4'(l)-4'(in_position.c0[3]*HALF_LANES)];
      turned_valid[l] = in_meta.lane_valid[4'(l)-4'(in_position.c0[3]*HALF_LANES)];
    end
  end

  assign row_range      = window_range(in_position.y, pool_size, pool_stride, pooled_h);
  assign col_range      = window_range(in_position.x, pool_size, pool_stride, pooled_w);
  assign walk_last_col  = walk_cols == '0 || walk_dx == walk_cols - 1'b1;
  assign walk_last_step = walk_last_col && (walk_rows == '0 || walk_dy == walk_rows - 1'b1);
  assign in_ready       = !sweep_active && (!walk_valid || walk_last_step);
  assign take           = advance && in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) walk_valid <= 1'b0;
    else if (advance && (!walk_valid || walk_last_step)) walk_valid <= take;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      walk_values     <= turned_value;
      walk_rotate     <= in_position.c0[3];
      walk_halves     <= {|turned_valid[LANES_OUT-1:HALF_LANES], |turned_valid[HALF_LANES-1:0]};
      walk_meta       <= in_meta;
      walk_group      <= GROUP_W'(in_position.c0 >> 4);
      walk_layer_last <= in_meta.last;
      walk_row_high   <= row_range[DIM_W-1:0];
      walk_col_high   <= col_range[DIM_W-1:0];
      walk_rows       <= row_range[DIM_W+1:DIM_W];
      walk_cols       <= col_range[DIM_W+1:DIM_W];
      walk_dy         <= '0;
      walk_dx         <= '0;
    end else if (advance && walk_valid) begin
      if (walk_last_col) begin
        walk_dx <= '0;
        walk_dy <= walk_dy + 1'b1;
      end else begin
        walk_dx <= walk_dx + 1'b1;
      end
    end
  end

  // STEP PIPELINE
  // s1 pooled position, s2 slot products, s3 entry address and read, s4 read data,
  // s5 merge, s6 write-back.
  localparam int STEP_STAGES = 6;

  logic [STEP_STAGES:1] step_valid;
  step_t step[STEP_STAGES:1];
  logic [POOL_ADDR_W-1:0] row_offset_s2;
  logic [POOL_ADDR_W-1:0] col_offset_s2;
  logic [POOL_ADDR_W-1:0] entry_addr[STEP_STAGES:3];
  logic [POOL_SLOT_W-1:0] slot_s1;
  logic forward_young;  // step now at s6
  logic forward_middle;  // one step past s6
  logic forward_old;  // two steps past s6
  logic [POOL_ENTRY_W-1:0] read_data;
  pool_entry_t read_entry_s5;
  pool_entry_t merged_s6;
  logic finish_s6;
  pool_entry_t history[2];  // merged one and two steps before s6
  logic [POOL_ADDR_W-1:0] history_addr[2];
  logic history_valid;  // step one past s6 was an update

  always_ff @(posedge clk) begin
    if (!rst_n || clear) step_valid <= '0;
    else if (advance) step_valid <= {step_valid[STEP_STAGES-1:1], walk_valid};
  end

  // Row slot
  // Windows whose rows start in one 8-row band of blocks use slots 0 to 8/S-1, except the
  // last few, which reach the next band and alternate between two sets of slots by the band
  // parity. The open windows of one column then never share a slot.
  logic [POOL_SLOT_W-1:0] band_row;
  logic                   band_odd;
  logic [POOL_SLOT_W-1:0] edge_first;
  logic [POOL_SLOT_W-1:0] edge_count;

  always_comb begin
    if (pool_stride == 2'd2) begin
      band_row   = POOL_SLOT_W'(step[1].py[1:0]);
      band_odd   = step[1].py[2];
      edge_count = pool_size == 2'd3 ? POOL_SLOT_W'(1) : POOL_SLOT_W'(0);
      edge_first = POOL_SLOT_W'(4) - edge_count;
    end else begin
      band_row   = POOL_SLOT_W'(step[1].py[2:0]);
      band_odd   = step[1].py[3];
      edge_count = pool_size == 2'd3 ? POOL_SLOT_W'(2) : POOL_SLOT_W'(1);
      edge_first = POOL_SLOT_W'(8) - edge_count;
    end
    if (band_row >= edge_first && band_odd) slot_s1 = band_row + edge_count;
    else slot_s1 = band_row;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      step[1].update <= walk_valid && walk_rows != '0 && walk_cols != '0 && walk_halves != '0;
      step[1].rotate <= walk_rotate;
      step[1].halves <= walk_halves;
      step[1].last   <= walk_layer_last && walk_last_step;
      step[1].py     <= walk_row_high - DIM_W'(walk_dy);
      step[1].px     <= walk_col_high - DIM_W'(walk_dx);
      step[1].group  <= walk_group;
      step[1].values <= walk_values;
      step[1].meta   <= walk_meta;

      for (int s = 2; s <= STEP_STAGES; s++) step[s] <= step[s-1];

      row_offset_s2 <= POOL_ADDR_W'(slot_s1 * row_entries);
      col_offset_s2 <= POOL_ADDR_W'(step[1].px[POOL_ADDR_W-1:0] * groups) + POOL_ADDR_W'(step[1].group);

      entry_addr[3] <= row_offset_s2 + col_offset_s2;
      for (int s = 4; s <= STEP_STAGES; s++) entry_addr[s] <= entry_addr[s-1];
    end
  end

  // Entry read
  // A read misses the writes of the three steps ahead of it, so those are forwarded at the
  // merge, youngest first. Matches are found one stage early to keep the merge short.
  jnp_ram_1r1w #(
      .WIDTH(POOL_ENTRY_W),
      .DEPTH(POOL_ENTRIES)
  ) u_buffer (
      .clk  (clk),
      .we   (sweep_active || advance && step_valid[6] && step[6].update),
      .waddr(sweep_active ? sweep_addr : entry_addr[6]),
      .wdata(sweep_active ? '0 : merged_s6),
      .re   (advance && step_valid[3] && step[3].update),
      .raddr(entry_addr[3]),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      read_entry_s5 <= read_data;
      forward_young  <= step_valid[5] && step[5].update && entry_addr[5] == entry_addr[4];
      forward_middle <= step_valid[6] && step[6].update && entry_addr[6] == entry_addr[4];
      forward_old    <= history_valid && history_addr[0] == entry_addr[4];
    end
  end

  // Merge
  pool_entry_t                    previous;
  pool_entry_t                    merged;
  logic        [POOL_COUNT_W-1:0] window_pixels;
  logic signed [  POOL_SUM_W-1:0] incoming;
  logic                           complete;

  assign window_pixels = pool_size == 2'd3 ? POOL_COUNT_W'(9) : POOL_COUNT_W'(4);

  always_comb begin
    if (forward_young) previous = merged_s6;
    else if (forward_middle) previous = history[0];
    else if (forward_old) previous = history[1];
    else previous = read_entry_s5;

    complete = 1'b1;
    for (int h = 0; h < POOL_HALVES; h++) begin
      merged.count[h] = previous.count[h] + POOL_COUNT_W'(step[5].halves[h]);
      if (step[5].halves[h] && merged.count[h] != window_pixels) complete = 1'b0;
    end
    for (int l = 0; l < LANES_OUT; l++) begin
      incoming = POOL_SUM_W'($signed(step[5].values[l]));
      if (!step[5].halves[l/HALF_LANES]) merged.sums[l] = previous.sums[l];
      else if (previous.count[l/HALF_LANES] == '0) merged.sums[l] = incoming;
      else if (pool_max) begin
        merged.sums[l] = $signed(previous.sums[l]) > incoming ? previous.sums[l] : incoming;
      end else begin
        merged.sums[l] = previous.sums[l] + incoming;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      merged_s6 <= merged;
      finish_s6 <= complete;
      for (int h = 0; h < POOL_HALVES; h++) begin
        if (complete && step[5].halves[h]) merged_s6.count[h] <= '0;
      end
      history[0]      <= merged_s6;
      history[1]      <= history[0];
      history_addr[0] <= entry_addr[6];
      history_addr[1] <= history_addr[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) history_valid <= '0;
    else if (advance) history_valid <= step_valid[6] && step[6].update;
  end

  // FINISH
  // A window that is complete, or the last step of the layer, goes on to the output.
  // Averages of nine multiply by (2^21 + 1) / 9 = 1 + 56 * 4161, which is exact for every sum
  // of nine INT16 values. The product is built from shifted adds over three stages, and a
  // window of four takes its shift through the same adds.
  localparam int FINISH_STAGES = 5;

  logic  [ FINISH_STAGES:1]                  finish_valid;
  step_t                                     finish_step      [FINISH_STAGES:1];
  logic  [ FINISH_STAGES:1]                  finish_window;
  logic  [   LANES_OUT-1:0]                  negative_f1;
  logic  [   LANES_OUT-1:0][ POOL_MAG_W-1:0] magnitude_f1;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] maximum_f1;
  logic  [   LANES_OUT-1:0]                  negative_f2;
  logic  [   LANES_OUT-1:0][ POOL_MAG_W-1:0] magnitude_f2;
  logic  [   LANES_OUT-1:0][SEVENFOLD_W-1:0] sevenfold_f2;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] maximum_f2;
  logic  [   LANES_OUT-1:0]                  negative_f3;
  logic  [   LANES_OUT-1:0][NINTH_SUM_W-1:0] upper_f3;
  logic  [   LANES_OUT-1:0][SEVENFOLD_W-1:0] lower_f3;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] maximum_f3;
  logic  [   LANES_OUT-1:0]                  negative_f4;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] average_f4;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] maximum_f4;
  logic  [SPAD_WADDR_W-1:0]                  row_start_f1;
  logic  [SPAD_WADDR_W-1:0]                  pixel_f2;
  logic  [SPAD_WADDR_W-1:0]                  pixel_words_f3;
  logic  [SPAD_WADDR_W-1:0]                  word_in_pixel_f3;
  logic  [SPAD_WADDR_W-1:0]                  offset_f4;
  logic  [   LANES_OUT-1:0][OUT_VALUE_W-1:0] result_f5;
  logic  [SPAD_WADDR_W-1:0]                  addr_f5;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) finish_valid <= '0;
    else if (advance) begin
      finish_valid <= {
        finish_valid[FINISH_STAGES-1:1],
        step_valid[6] && (step[6].update && finish_s6 || step[6].last)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      finish_step[1]   <= step[6];
      finish_window[1] <= step[6].update && finish_s6;
      for (int s = 2; s <= FINISH_STAGES; s++) begin
        finish_step[s]   <= finish_step[s-1];
        finish_window[s] <= finish_window[s-1];
      end
    end
  end

  // Magnitude and rounding bias
  // A negative sum takes its inverse, and the missing one joins the bias.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        logic                  negative;
        logic [POOL_MAG_W-1:0] folded;
        logic [           2:0] bias;
        negative = merged_s6.sums[l][POOL_SUM_W-1];
        folded = negative ? ~merged_s6.sums[l][POOL_MAG_W-1:0] : merged_s6.sums[l][POOL_MAG_W-1:0];
        bias = (pool_size == 2'd3 ? 3'd4 : 3'd2) + 3'(negative);
        negative_f1[l]  <= negative;
        magnitude_f1[l] <= folded + POOL_MAG_W'(bias);
        maximum_f1[l]   <= merged_s6.sums[l][OUT_VALUE_W-1:0];
      end
      row_start_f1 <= SPAD_WADDR_W'(step[6].py * pooled_w);
    end
  end

  // Seven times the magnitude
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        negative_f2[l]  <= negative_f1[l];
        maximum_f2[l]   <= maximum_f1[l];
        magnitude_f2[l] <= magnitude_f1[l];
        sevenfold_f2[l] <= {magnitude_f1[l], 3'b000} - SEVENFOLD_W'(magnitude_f1[l]);
      end
      pixel_f2 <= row_start_f1 + SPAD_WADDR_W'(finish_step[1].px);
    end
  end

  // Upper and lower terms
  // For a window of nine the upper term is 65 times the sevenfold, and the lower term is the
  // sevenfold plus an eighth of the magnitude. The average is (upper + lower / 64) / 4096,
  // with both divides taken as right shifts.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        negative_f3[l] <= negative_f2[l];
        maximum_f3[l]  <= maximum_f2[l];
        if (pool_size == 2'd3) begin
          upper_f3[l] <= NINTH_SUM_W'({sevenfold_f2[l], 6'd0}) + NINTH_SUM_W'(sevenfold_f2[l]);
          lower_f3[l] <= sevenfold_f2[l] + SEVENFOLD_W'(magnitude_f2[l] >> 3);
        end else begin
          upper_f3[l] <= NINTH_SUM_W'({magnitude_f2[l], 10'd0});
          lower_f3[l] <= '0;
        end
      end
      pixel_words_f3 <= pixel_f2 * out_words;
      word_in_pixel_f3 <= SPAD_WADDR_W'({finish_step[2].group, finish_step[2].rotate, 3'b000} >> elem_log2);
    end
  end

  // Quotient
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        negative_f4[l] <= negative_f3[l];
        maximum_f4[l]  <= maximum_f3[l];
        average_f4[l]  <= OUT_VALUE_W'((upper_f3[l] + NINTH_SUM_W'(lower_f3[l] >> 6)) >> 12);
      end
      offset_f4 <= pixel_words_f3 + word_in_pixel_f3;
    end
  end

  // Sign, selection and output address
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        if (pool_max) result_f5[l] <= maximum_f4[l];
        else result_f5[l] <= negative_f4[l] ? -average_f4[l] : average_f4[l];
      end
      addr_f5 <= out_base + offset_f4;
    end
  end

  // A layer-end step without a finished window writes no bytes.
  always_comb begin
    out_valid = finish_valid[FINISH_STAGES];
    for (int l = 0; l < LANES_OUT; l++) begin
      out_value[l] = result_f5[4'(l)+4'(finish_step[FINISH_STAGES].rotate*HALF_LANES)];
    end
    out_meta      = finish_step[FINISH_STAGES].meta;
    out_meta.last = finish_step[FINISH_STAGES].last;
    out_meta.addr = addr_f5;
    if (!finish_window[FINISH_STAGES]) begin
      out_meta.lane_valid = '0;
      out_meta.fill       = 1'b0;
    end
  end

  assign busy = sweep_active || walk_valid || step_valid != '0 || finish_valid != '0;

endmodule
