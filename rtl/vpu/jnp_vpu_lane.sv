// One post-processing lane, from accumulator value to saturated output.
module jnp_vpu_lane
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    advance,
    input  logic                                    bias_en,
    input  logic                                    relu_en,
    input  logic                                    table_en,
    input  prec_e                                   out_prec,
    input  logic         [TABLE_SEGMENTS-1:1][31:0] breakpoints,
    input  logic         [TABLE_SEGMENTS-1:0][15:0] slopes,
    input  logic         [TABLE_SEGMENTS-1:0][31:0] offsets,
    input  logic         [         ACC_W-1:0]       acc,
    input  quant_param_t                            param,
    output logic         [   OUT_VALUE_W-1:0]       result
);

  localparam logic [31:0] INT32_MAX = 32'h7fff_ffff;
  localparam logic [31:0] INT32_MIN = 32'h8000_0000;

  // BIAS
  logic signed [31:0] value_s1;
  logic        [31:0] mult_s1;
  logic        [ 5:0] shift_s1;

  always_ff @(posedge clk) begin
    if (advance) begin
      value_s1 <= bias_en ? acc + param.bias : acc;
      mult_s1  <= param.multiplier;
      shift_s1 <= param.shift;
    end
  end

  // PARTIAL PRODUCTS
  // The value splits into a signed high half and an unsigned low half, and the multiplier
  // into a signed top byte and three unsigned bytes.
  logic signed [23:0] part_hh_high_s2;
  logic signed [24:0] part_hh_low_s2;
  logic signed [24:0] part_hl_high_s2;
  logic signed [24:0] part_hl_low_s2;
  logic signed [24:0] part_lh_high_s2;
  logic        [23:0] part_lh_low_s2;
  logic        [23:0] part_ll_high_s2;
  logic        [23:0] part_ll_low_s2;
  logic        [ 5:0] shift_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      part_hh_high_s2 <= $signed(value_s1[31:16]) * $signed(mult_s1[31:24]);
      part_hh_low_s2  <= $signed(value_s1[31:16]) * $signed({1'b0, mult_s1[23:16]});
      part_hl_high_s2 <= $signed(value_s1[31:16]) * $signed({1'b0, mult_s1[15:8]});
      part_hl_low_s2  <= $signed(value_s1[31:16]) * $signed({1'b0, mult_s1[7:0]});
      part_lh_high_s2 <= $signed({1'b0, value_s1[15:0]}) * $signed(mult_s1[31:24]);
      part_lh_low_s2  <= value_s1[15:0] * mult_s1[23:16];
      part_ll_high_s2 <= value_s1[15:0] * mult_s1[15:8];
      part_ll_low_s2  <= value_s1[15:0] * mult_s1[7:0];
      shift_s2        <= shift_s1;
    end
  end

  // HALF PRODUCTS
  logic signed [31:0] prod_hh_s3;
  logic signed [32:0] prod_hl_s3;
  logic signed [32:0] prod_lh_s3;
  logic        [31:0] prod_ll_s3;
  logic        [ 5:0] shift_s3;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s3 <= {part_hh_high_s2, 8'h00} + 32'(part_hh_low_s2);
      prod_hl_s3 <= {part_hl_high_s2, 8'h00} + 33'(part_hl_low_s2);
      prod_lh_s3 <= {part_lh_high_s2, 8'h00} + 33'({1'b0, part_lh_low_s2});
      prod_ll_s3 <= {part_ll_high_s2, 8'h00} + 32'(part_ll_low_s2);
      shift_s3   <= shift_s2;
    end
  end

  // MIDDLE TERMS
  logic signed [31:0] prod_hh_s4;
  logic signed [33:0] middle_s4;
  logic        [31:0] prod_ll_s4;
  logic        [ 5:0] shift_s4;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s4 <= prod_hh_s3;
      middle_s4  <= prod_hl_s3 + prod_lh_s3;
      prod_ll_s4 <= prod_ll_s3;
      shift_s4   <= shift_s3;
    end
  end

  // LOW AND HIGH HALVES
  logic [32:0] low_s5;
  logic [31:0] high_s5;
  logic [ 5:0] shift_s5;

  always_ff @(posedge clk) begin
    if (advance) begin
      low_s5   <= {1'b0, prod_ll_s4} + {1'b0, middle_s4[15:0], 16'h0000};
      high_s5  <= prod_hh_s4 + 32'($signed(middle_s4[33:16]));
      shift_s5 <= shift_s4;
    end
  end

  // CARRY INTO HIGH HALF
  logic [63:0] product_s6;
  logic [ 5:0] shift_s6;

  always_ff @(posedge clk) begin
    if (advance) begin
      product_s6 <= {high_s5 + 32'(low_s5[32]), low_s5[31:0]};
      shift_s6   <= shift_s5;
    end
  end

  // ROUNDING SHIFT
  // The arithmetic shift rounds toward minus infinity. Adding the half bit back gives ties
  // away from zero, except that a negative product rounds up only past an exact tie.
  logic [63:0] shifted;
  logic [63:0] below_shift;
  logic        half_bit;
  logic        sticky;

  assign shifted     = $signed(product_s6) >>> shift_s6;
  assign below_shift = ~({64{1'b1}} << shift_s6);
  assign half_bit    = |(product_s6 & (below_shift ^ (below_shift >> 1)));
  assign sticky      = |(product_s6 & (below_shift >> 1));

  logic [31:0] quotient_s7;
  logic        round_up_s7;
  logic        negative_s7;
  logic        fits_s7;

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient_s7 <= shifted[31:0];
      round_up_s7 <= half_bit && (!product_s6[63] || sticky);
      negative_s7 <= product_s6[63];
      fits_s7     <= &shifted[63:31] || ~|shifted[63:31];
    end
  end

  // SATURATE TO 32 BITS AND RELU
  logic [31:0] rounded;
  logic [31:0] clipped;

  assign rounded = quotient_s7 + 32'(round_up_s7);

  always_comb begin
    if (!fits_s7) clipped = negative_s7 ? INT32_MIN : INT32_MAX;
    else if (round_up_s7 && quotient_s7 == INT32_MAX) clipped = INT32_MAX;
    else clipped = rounded;
    if (relu_en && clipped[31]) clipped = '0;
  end

  logic [31:0] clipped_s8;

  always_ff @(posedge clk) begin
    if (advance) clipped_s8 <= clipped;
  end

  // TABLE SEGMENT COMPARES
  logic [TABLE_SEGMENTS-1:1] at_or_above_s9;
  logic [              31:0] clipped_s9;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 1; i < TABLE_SEGMENTS; i++) begin
        at_or_above_s9[i] <= $signed(clipped_s8) >= $signed(breakpoints[i]);
      end
      clipped_s9 <= clipped_s8;
    end
  end

  // SEGMENT SELECT
  logic [TABLE_IDX_W-1:0] segment;
  logic [           15:0] slope_s10;
  logic [           31:0] offset_s10;
  logic [           31:0] clipped_s10;

  assign segment = TABLE_IDX_W'($countones(at_or_above_s9));

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_s10   <= slopes[segment];
      offset_s10  <= offsets[segment];
      clipped_s10 <= clipped_s9;
    end
  end

  // SLOPE PRODUCTS
  // The slope splits into a signed top byte and an unsigned low byte.
  logic signed [23:0] slope_part_hh_s11;
  logic signed [24:0] slope_part_hl_s11;
  logic signed [24:0] slope_part_lh_s11;
  logic        [23:0] slope_part_ll_s11;
  logic        [31:0] offset_s11;
  logic        [31:0] clipped_s11;

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_part_hh_s11 <= $signed(clipped_s10[31:16]) * $signed(slope_s10[15:8]);
      slope_part_hl_s11 <= $signed(clipped_s10[31:16]) * $signed({1'b0, slope_s10[7:0]});
      slope_part_lh_s11 <= $signed({1'b0, clipped_s10[15:0]}) * $signed(slope_s10[15:8]);
      slope_part_ll_s11 <= clipped_s10[15:0] * slope_s10[7:0];
      offset_s11        <= offset_s10;
      clipped_s11       <= clipped_s10;
    end
  end

  logic signed [31:0] slope_high_s12;
  logic signed [32:0] slope_low_s12;
  logic        [31:0] offset_s12;
  logic        [31:0] clipped_s12;

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_high_s12 <= {slope_part_hh_s11, 8'h00} + 32'(slope_part_hl_s11);
      slope_low_s12  <= {slope_part_lh_s11, 8'h00} + 33'({1'b0, slope_part_ll_s11});
      offset_s12     <= offset_s11;
      clipped_s12    <= clipped_s11;
    end
  end

  logic [47:0] scaled_s13;
  logic [31:0] offset_s13;
  logic [31:0] clipped_s13;

  always_ff @(posedge clk) begin
    if (advance) begin
      scaled_s13[47:16] <= slope_high_s12 + 32'(slope_low_s12 >>> 16);
      scaled_s13[15:0]  <= slope_low_s12[15:0];
      offset_s13        <= offset_s12;
      clipped_s13       <= clipped_s12;
    end
  end

  // ROUND AND ADD OFFSET, LOW WORD
  logic        table_round;
  logic [32:0] table_low_s14;
  logic [ 7:0] scaled_top_s14;
  logic        offset_negative_s14;
  logic [31:0] clipped_s14;

  assign table_round = scaled_s13[7] && (!scaled_s13[47] || |scaled_s13[6:0]);

  always_ff @(posedge clk) begin
    if (advance) begin
      table_low_s14       <= {1'b0, scaled_s13[39:8]} + {1'b0, offset_s13} + 33'(table_round);
      scaled_top_s14      <= scaled_s13[47:40];
      offset_negative_s14 <= offset_s13[31];
      clipped_s14         <= clipped_s13;
    end
  end

  // HIGH BYTE
  logic [TABLE_VALUE_W-1:0] table_value_s15;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (table_en) begin
        table_value_s15[TABLE_VALUE_W-1:32] <=
            scaled_top_s14 + {8{offset_negative_s14}} + 8'(table_low_s14[32]);
        table_value_s15[31:0] <= table_low_s14[31:0];
      end else begin
        table_value_s15 <= TABLE_VALUE_W'($signed(clipped_s14));
      end
    end
  end

  // SATURATE TO OUTPUT PRECISION
  logic [OUT_VALUE_W-1:0] saturated;

  always_comb begin
    logic fits;
    logic negative;
    negative = table_value_s15[TABLE_VALUE_W-1];
    case (out_prec)
      PREC_INT4: begin
        fits = &table_value_s15[TABLE_VALUE_W-1:3] || ~|table_value_s15[TABLE_VALUE_W-1:3];
        saturated = negative ? 16'hfff8 : 16'h0007;
      end
      PREC_INT8: begin
        fits = &table_value_s15[TABLE_VALUE_W-1:7] || ~|table_value_s15[TABLE_VALUE_W-1:7];
        saturated = negative ? 16'hff80 : 16'h007f;
      end
      default: begin
        fits = &table_value_s15[TABLE_VALUE_W-1:15] || ~|table_value_s15[TABLE_VALUE_W-1:15];
        saturated = negative ? 16'h8000 : 16'h7fff;
      end
    endcase
    if (fits) saturated = table_value_s15[OUT_VALUE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (advance) result <= saturated;
  end

endmodule
