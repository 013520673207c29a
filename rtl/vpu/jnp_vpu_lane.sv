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
  // The operands split into a signed high half and an unsigned low half.
  logic signed [31:0] prod_hh_s2;
  logic signed [32:0] prod_hl_s2;
  logic signed [32:0] prod_lh_s2;
  logic        [31:0] prod_ll_s2;
  logic        [ 5:0] shift_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s2 <= $signed(value_s1[31:16]) * $signed(mult_s1[31:16]);
      prod_hl_s2 <= $signed(value_s1[31:16]) * $signed({1'b0, mult_s1[15:0]});
      prod_lh_s2 <= $signed({1'b0, value_s1[15:0]}) * $signed(mult_s1[31:16]);
      prod_ll_s2 <= value_s1[15:0] * mult_s1[15:0];
      shift_s2   <= shift_s1;
    end
  end

  // MIDDLE TERMS
  logic signed [31:0] prod_hh_s3;
  logic signed [33:0] middle_s3;
  logic        [31:0] prod_ll_s3;
  logic        [ 5:0] shift_s3;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s3 <= prod_hh_s2;
      middle_s3  <= prod_hl_s2 + prod_lh_s2;
      prod_ll_s3 <= prod_ll_s2;
      shift_s3   <= shift_s2;
    end
  end

  // LOW AND HIGH HALVES
  logic [32:0] low_s4;
  logic [31:0] high_s4;
  logic [ 5:0] shift_s4;

  always_ff @(posedge clk) begin
    if (advance) begin
      low_s4   <= {1'b0, prod_ll_s3} + {1'b0, middle_s3[15:0], 16'h0000};
      high_s4  <= prod_hh_s3 + 32'($signed(middle_s3[33:16]));
      shift_s4 <= shift_s3;
    end
  end

  // CARRY INTO HIGH HALF
  logic [63:0] product_s5;
  logic [ 5:0] shift_s5;

  always_ff @(posedge clk) begin
    if (advance) begin
      product_s5 <= {high_s4 + 32'(low_s4[32]), low_s4[31:0]};
      shift_s5   <= shift_s4;
    end
  end

  // ROUNDING SHIFT
  // The arithmetic shift rounds toward minus infinity. Adding the half bit back gives ties
  // away from zero, except that a negative product rounds up only past an exact tie.
  logic [63:0] shifted;
  logic [63:0] below_shift;
  logic        half_bit;
  logic        sticky;

  assign shifted     = $signed(product_s5) >>> shift_s5;
  assign below_shift = ~({64{1'b1}} << shift_s5);
  assign half_bit    = |(product_s5 & (below_shift ^ (below_shift >> 1)));
  assign sticky      = |(product_s5 & (below_shift >> 1));

  logic [31:0] quotient_s6;
  logic        round_up_s6;
  logic        negative_s6;
  logic        fits_s6;

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient_s6 <= shifted[31:0];
      round_up_s6 <= half_bit && (!product_s5[63] || sticky);
      negative_s6 <= product_s5[63];
      fits_s6     <= &shifted[63:31] || ~|shifted[63:31];
    end
  end

  // SATURATE TO 32 BITS AND RELU
  logic [31:0] rounded;
  logic [31:0] clipped;

  assign rounded = quotient_s6 + 32'(round_up_s6);

  always_comb begin
    if (!fits_s6) clipped = negative_s6 ? INT32_MIN : INT32_MAX;
    else if (round_up_s6 && quotient_s6 == INT32_MAX) clipped = INT32_MAX;
    else clipped = rounded;
    if (relu_en && clipped[31]) clipped = '0;
  end

  logic [31:0] clipped_s7;

  always_ff @(posedge clk) begin
    if (advance) clipped_s7 <= clipped;
  end

  // TABLE SEGMENT COMPARES
  logic [TABLE_SEGMENTS-1:1] at_or_above_s8;
  logic [              31:0] clipped_s8;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 1; i < TABLE_SEGMENTS; i++) begin
        at_or_above_s8[i] <= $signed(clipped_s7) >= $signed(breakpoints[i]);
      end
      clipped_s8 <= clipped_s7;
    end
  end

  // SEGMENT SELECT
  logic [TABLE_IDX_W-1:0] segment;
  logic [           15:0] slope_s9;
  logic [           31:0] offset_s9;
  logic [           31:0] clipped_s9;

  assign segment = TABLE_IDX_W'($countones(at_or_above_s8));

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_s9   <= slopes[segment];
      offset_s9  <= offsets[segment];
      clipped_s9 <= clipped_s8;
    end
  end

  // SLOPE PRODUCTS
  logic signed [31:0] slope_high_s10;
  logic signed [32:0] slope_low_s10;
  logic        [31:0] offset_s10;
  logic        [31:0] clipped_s10;

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_high_s10 <= $signed(clipped_s9[31:16]) * $signed(slope_s9);
      slope_low_s10  <= $signed({1'b0, clipped_s9[15:0]}) * $signed(slope_s9);
      offset_s10     <= offset_s9;
      clipped_s10    <= clipped_s9;
    end
  end

  logic [47:0] scaled_s11;
  logic [31:0] offset_s11;
  logic [31:0] clipped_s11;

  always_ff @(posedge clk) begin
    if (advance) begin
      scaled_s11[47:16] <= slope_high_s10 + 32'(slope_low_s10 >>> 16);
      scaled_s11[15:0]  <= slope_low_s10[15:0];
      offset_s11        <= offset_s10;
      clipped_s11       <= clipped_s10;
    end
  end

  // ROUND AND ADD OFFSET, LOW WORD
  logic        table_round;
  logic [32:0] table_low_s12;
  logic [ 7:0] scaled_top_s12;
  logic        offset_negative_s12;
  logic [31:0] clipped_s12;

  assign table_round = scaled_s11[7] && (!scaled_s11[47] || |scaled_s11[6:0]);

  always_ff @(posedge clk) begin
    if (advance) begin
      table_low_s12       <= {1'b0, scaled_s11[39:8]} + {1'b0, offset_s11} + 33'(table_round);
      scaled_top_s12      <= scaled_s11[47:40];
      offset_negative_s12 <= offset_s11[31];
      clipped_s12         <= clipped_s11;
    end
  end

  // HIGH BYTE
  logic [TABLE_VALUE_W-1:0] table_value_s13;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (table_en) begin
        table_value_s13[TABLE_VALUE_W-1:32] <=
            scaled_top_s12 + {8{offset_negative_s12}} + 8'(table_low_s12[32]);
        table_value_s13[31:0] <= table_low_s12[31:0];
      end else begin
        table_value_s13 <= TABLE_VALUE_W'($signed(clipped_s12));
      end
    end
  end

  // SATURATE TO OUTPUT PRECISION
  logic [OUT_VALUE_W-1:0] saturated;

  always_comb begin
    logic fits;
    logic negative;
    negative = table_value_s13[TABLE_VALUE_W-1];
    case (out_prec)
      PREC_INT4: begin
        fits = &table_value_s13[TABLE_VALUE_W-1:3] || ~|table_value_s13[TABLE_VALUE_W-1:3];
        saturated = negative ? 16'hfff8 : 16'h0007;
      end
      PREC_INT8: begin
        fits = &table_value_s13[TABLE_VALUE_W-1:7] || ~|table_value_s13[TABLE_VALUE_W-1:7];
        saturated = negative ? 16'hff80 : 16'h007f;
      end
      default: begin
        fits = &table_value_s13[TABLE_VALUE_W-1:15] || ~|table_value_s13[TABLE_VALUE_W-1:15];
        saturated = negative ? 16'h8000 : 16'h7fff;
      end
    endcase
    if (fits) saturated = table_value_s13[OUT_VALUE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (advance) result <= saturated;
  end

endmodule
