// One post-processing lane, from accumulator value to saturated output.
module jnp_vpu_lane
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    advance,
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
  localparam logic [15:0] SLOPE_ONE = 16'h0100;  // 1.0 with eight fraction bits

  // Product of two bytes, each taken as signed or unsigned
  function automatic logic [17:0] byte_times(input logic [7:0] a, input logic a_signed,
                                             input logic [7:0] b, input logic b_signed);
    logic signed [17:0] wide_a;
    logic signed [17:0] wide_b;
    wide_a = 18'($signed({a_signed && a[7], a}));
    wide_b = 18'($signed({b_signed && b[7], b}));
    return wide_a * wide_b;
  endfunction

  function automatic logic signed [17:0] extend(input logic [15:0] product, input logic is_signed);
    return is_signed ? 18'($signed(product)) : 18'({2'b00, product});
  endfunction

  // BIAS
  logic signed [31:0] value_s1;
  logic        [31:0] mult_s1;
  logic        [ 5:0] shift_s1;

  always_ff @(posedge clk) begin
    if (advance) begin
      value_s1 <= acc + param.bias;
      mult_s1  <= param.multiplier;
      shift_s1 <= param.shift;
    end
  end

  // BYTE PRODUCTS
  // Both operands split into four bytes, of which only the top one is signed. Every product
  // of two bytes fits in 16 bits, unsigned when neither byte is the top one.
  logic [3:0][3:0][15:0] byte_product_s2;
  logic [5:0] shift_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          byte_product_s2[i][j] <=
              16'(byte_times(value_s1[8*i+:8], i == 3, mult_s1[8*j+:8], j == 3));
        end
      end
      shift_s2 <= shift_s1;
    end
  end

  // CROSS TERMS
  // A product of two 16-bit halves is {high x high, low x low} plus the two cross terms shifted
  // by a byte. Index 0 is the low half and 1 the high half, first of the value, then of the
  // multiplier. The low bytes of both are never signed, so the diagonal is a plain concatenation.
  logic        [ 1:0][1:0][31:0] diagonal_s3;
  logic signed [17:0]            cross_s3    [2][2];
  logic        [ 5:0]            shift_s3;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int h = 0; h < 2; h++) begin
        for (int g = 0; g < 2; g++) begin
          diagonal_s3[h][g] <= {byte_product_s2[2*h+1][2*g+1], byte_product_s2[2*h][2*g]};
          cross_s3[h][g] <= extend(
              byte_product_s2[2*h+1][2*g], h == 1
          ) + extend(
              byte_product_s2[2*h][2*g+1], g == 1
          );
        end
      end
      shift_s3 <= shift_s2;
    end
  end

  // HALF PRODUCTS
  logic signed [31:0] prod_hh_s4;
  logic signed [32:0] prod_hl_s4;
  logic signed [32:0] prod_lh_s4;
  logic        [31:0] prod_ll_s4;
  logic        [ 5:0] shift_s4;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s4 <= $signed(diagonal_s3[1][1]) + 32'($signed({cross_s3[1][1], 8'h00}));
      prod_hl_s4 <= 33'($signed(diagonal_s3[1][0])) + 33'($signed({cross_s3[1][0], 8'h00}));
      prod_lh_s4 <= 33'($signed(diagonal_s3[0][1])) + 33'($signed({cross_s3[0][1], 8'h00}));
      prod_ll_s4 <= diagonal_s3[0][0] + 32'({cross_s3[0][0], 8'h00});
      shift_s4   <= shift_s3;
    end
  end

  // MIDDLE TERMS
  // The two middle terms are added in 16-bit halves. The carry of the low half goes into the
  // low word with it, which keeps every add of these stages within 32 bits.
  logic signed [31:0] prod_hh_s5;
  logic        [16:0] middle_low_s5;
  logic signed [17:0] middle_high_s5;
  logic        [31:0] prod_ll_s5;
  logic        [ 5:0] shift_s5;

  always_ff @(posedge clk) begin
    if (advance) begin
      prod_hh_s5     <= prod_hh_s4;
      middle_low_s5  <= 17'(prod_hl_s4[15:0]) + 17'(prod_lh_s4[15:0]);
      middle_high_s5 <= 18'($signed(prod_hl_s4[32:16])) + 18'($signed(prod_lh_s4[32:16]));
      prod_ll_s5     <= prod_ll_s4;
      shift_s5       <= shift_s4;
    end
  end

  // LOW AND HIGH HALVES
  logic [33:0] low_s6;
  logic [31:0] high_s6;
  logic [ 5:0] shift_s6;

  always_ff @(posedge clk) begin
    if (advance) begin
      low_s6   <= {2'b00, prod_ll_s5} + {1'b0, middle_low_s5, 16'h0000};
      high_s6  <= prod_hh_s5 + 32'(middle_high_s5);
      shift_s6 <= shift_s5;
    end
  end

  // CARRY INTO HIGH HALF
  logic [63:0] product_s7;
  logic [ 5:0] shift_s7;

  always_ff @(posedge clk) begin
    if (advance) begin
      product_s7 <= {high_s6 + 32'(low_s6[33:32]), low_s6[31:0]};
      shift_s7   <= shift_s6;
    end
  end

  // ROUNDING SHIFT
  // The arithmetic shift rounds toward minus infinity. Adding the half bit back gives ties
  // away from zero, except that a negative product rounds up only past an exact tie.
  logic [63:0] shifted;
  logic [63:0] below_shift;
  logic        half_bit;
  logic        sticky;

  assign shifted     = $signed(product_s7) >>> shift_s7;
  assign below_shift = ~({64{1'b1}} << shift_s7);
  assign half_bit    = |(product_s7 & (below_shift ^ (below_shift >> 1)));
  assign sticky      = |(product_s7 & (below_shift >> 1));

  logic [31:0] quotient_s8;
  logic        round_up_s8;
  logic        negative_s8;
  logic        fits_s8;

  always_ff @(posedge clk) begin
    if (advance) begin
      quotient_s8 <= shifted[31:0];
      round_up_s8 <= half_bit && (!product_s7[63] || sticky);
      negative_s8 <= product_s7[63];
      fits_s8     <= &shifted[63:31] || ~|shifted[63:31];
    end
  end

  // SATURATE TO 32 BITS AND RELU
  logic [31:0] rounded;
  logic [31:0] clipped;

  assign rounded = quotient_s8 + 32'(round_up_s8);

  always_comb begin
    if (!fits_s8) clipped = negative_s8 ? INT32_MIN : INT32_MAX;
    else if (round_up_s8 && quotient_s8 == INT32_MAX) clipped = INT32_MAX;
    else clipped = rounded;
    if (relu_en && clipped[31]) clipped = '0;
  end

  logic [31:0] clipped_s9;

  always_ff @(posedge clk) begin
    if (advance) clipped_s9 <= clipped;
  end

  // TABLE SEGMENT COMPARES
  logic [TABLE_SEGMENTS-1:1] at_or_above_s10;
  logic [              31:0] clipped_s10;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 1; i < TABLE_SEGMENTS; i++) begin
        at_or_above_s10[i] <= $signed(clipped_s9) >= $signed(breakpoints[i]);
      end
      clipped_s10 <= clipped_s9;
    end
  end

  // SEGMENT SELECT
  // Without the table the value passes the same stages with a slope of 1.0 and no offset, which
  // gives it back exactly and saves a copy of it in every later stage.
  logic [TABLE_IDX_W-1:0] segment;
  logic [           15:0] slope_s11;
  logic [TABLE_IDX_W-1:0] segment_s11;
  logic [           31:0] clipped_s11;

  assign segment = TABLE_IDX_W'($countones(at_or_above_s10));

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_s11   <= table_en ? slopes[segment] : SLOPE_ONE;
      segment_s11 <= segment;
      clipped_s11 <= clipped_s10;
    end
  end

  // SLOPE BYTE PRODUCTS
  // The slope splits into an unsigned low byte and a signed high byte. The low half of the value
  // is multiplied a stage before the high half, from a second copy of the slope, so each slope
  // register drives the products of two value bytes and not four.
  logic [1:0][1:0][15:0] slope_product_low_s12;
  logic [15:0] slope_s12;
  logic [15:0] clipped_high_s12;
  logic [TABLE_IDX_W-1:0] segment_s12;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          slope_product_low_s12[i][j] <=
              16'(byte_times(slope_s11[8*j+:8], j == 1, clipped_s11[8*i+:8], 1'b0));
        end
      end
      slope_s12        <= slope_s11;
      clipped_high_s12 <= clipped_s11[31:16];
      segment_s12      <= segment_s11;
    end
  end

  logic [1:0][1:0][15:0] slope_product_high_s13;
  logic [31:0] slope_diagonal_low_s13;
  logic signed [17:0] slope_cross_low_s13;
  logic [TABLE_IDX_W-1:0] segment_s13;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          slope_product_high_s13[i][j] <=
              16'(byte_times(slope_s12[8*j+:8], j == 1, clipped_high_s12[8*i+:8], i == 1));
        end
      end
      slope_diagonal_low_s13 <= {slope_product_low_s12[1][1], slope_product_low_s12[0][0]};
      slope_cross_low_s13 <= extend(
          slope_product_low_s12[1][0], 1'b0
      ) + extend(
          slope_product_low_s12[0][1], 1'b1
      );
      segment_s13 <= segment_s12;
    end
  end

  // SLOPE HALF PRODUCTS
  // A half of the value times the slope is the diagonal of its byte products plus their cross
  // terms shifted by a byte.
  logic signed [32:0] slope_low_s14;
  logic [31:0] slope_diagonal_high_s14;
  logic signed [17:0] slope_cross_high_s14;
  logic [TABLE_IDX_W-1:0] segment_s14;

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_low_s14 <= 33'($signed(
          slope_diagonal_low_s13
      )) + 33'($signed(
          {slope_cross_low_s13, 8'h00}
      ));
      slope_diagonal_high_s14 <= {slope_product_high_s13[1][1], slope_product_high_s13[0][0]};
      slope_cross_high_s14 <= extend(
          slope_product_high_s13[1][0], 1'b1
      ) + extend(
          slope_product_high_s13[0][1], 1'b1
      );
      segment_s14 <= segment_s13;
    end
  end

  logic signed [31:0] slope_high_s15;
  logic signed [32:0] slope_low_s15;
  logic [TABLE_IDX_W-1:0] segment_s15;

  always_ff @(posedge clk) begin
    if (advance) begin
      slope_high_s15 <= $signed(
          slope_diagonal_high_s14
      ) + 32'($signed(
          {slope_cross_high_s14, 8'h00}
      ));
      slope_low_s15 <= slope_low_s14;
      segment_s15 <= segment_s14;
    end
  end

  // SCALED VALUE
  logic [47:0] scaled_s16;
  logic [31:0] offset_s16;

  always_ff @(posedge clk) begin
    if (advance) begin
      scaled_s16[47:16] <= slope_high_s15 + 32'(slope_low_s15 >>> 16);
      scaled_s16[15:0]  <= slope_low_s15[15:0];
      offset_s16        <= table_en ? offsets[segment_s15] : '0;
    end
  end

  // ROUND AND ADD OFFSET, LOW WORD
  logic        table_round;
  logic [32:0] table_low_s17;
  logic [ 7:0] scaled_top_s17;
  logic        offset_negative_s17;

  assign table_round = scaled_s16[7] && (!scaled_s16[47] || |scaled_s16[6:0]);

  always_ff @(posedge clk) begin
    if (advance) begin
      table_low_s17       <= {1'b0, scaled_s16[39:8]} + {1'b0, offset_s16} + 33'(table_round);
      scaled_top_s17      <= scaled_s16[47:40];
      offset_negative_s17 <= offset_s16[31];
    end
  end

  // HIGH BYTE
  logic [TABLE_VALUE_W-1:0] table_value_s18;

  always_ff @(posedge clk) begin
    if (advance) begin
      table_value_s18[TABLE_VALUE_W-1:32] <=
          scaled_top_s17 + {8{offset_negative_s17}} + 8'(table_low_s17[32]);
      table_value_s18[31:0] <= table_low_s17[31:0];
    end
  end

  // SATURATE TO OUTPUT PRECISION
  logic [OUT_VALUE_W-1:0] saturated;

  always_comb begin
    logic fits;
    logic negative;
    negative = table_value_s18[TABLE_VALUE_W-1];
    case (out_prec)
      PREC_INT4: begin
        fits = &table_value_s18[TABLE_VALUE_W-1:3] || ~|table_value_s18[TABLE_VALUE_W-1:3];
        saturated = negative ? 16'hfff8 : 16'h0007;
      end
      PREC_INT8: begin
        fits = &table_value_s18[TABLE_VALUE_W-1:7] || ~|table_value_s18[TABLE_VALUE_W-1:7];
        saturated = negative ? 16'hff80 : 16'h007f;
      end
      default: begin
        fits = &table_value_s18[TABLE_VALUE_W-1:15] || ~|table_value_s18[TABLE_VALUE_W-1:15];
        saturated = negative ? 16'h8000 : 16'h7fff;
      end
    endcase
    if (fits) saturated = table_value_s18[OUT_VALUE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (advance) result <= saturated;
  end

endmodule
