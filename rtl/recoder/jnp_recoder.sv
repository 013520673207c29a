// Recodes one operand word a cycle into signed slices, zero map, residues and magnitude sum.
module jnp_recoder
  import jnp_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_word_if.dst  in,
          jnp_slice_if.src out
);

  localparam int NIBBLES = SPAD_WORD_W / 4;
  localparam int LEAF_W = 16;  // |-32768| still fits unsigned
  localparam int TREE_LEVELS = 5;  // 32 leaves
  localparam int STAGES = TREE_LEVELS + 1;

  // MOD-3 HELPERS
  function automatic logic [1:0] mod3_small(input logic [3:0] value);
    case (value)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12, 4'd15: return 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13:       return 2'd1;
      default:                              return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] add3(input logic [1:0] a, input logic [1:0] b);
    return mod3_small({2'b00, a} + {2'b00, b});
  endfunction

  // PIPELINE CONTROL
  logic              live;
  logic              advance;
  logic [STAGES-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign advance  = !stage_valid[STAGES-1] || out.ready;
  assign in.ready = advance && live;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else if (advance) stage_valid <= {stage_valid[STAGES-2:0], in.valid && live};
  end

  // MAGNITUDE LEAVES
  function automatic logic [LEAF_W-1:0] magnitude(input logic signed [LEAF_W:0] value);
    return LEAF_W'(value < 0 ? -value : value);
  endfunction

  logic [LANES-1:0][LEAF_W-1:0] leaf;

  always_comb begin
    leaf = '0;
    for (int e = 0; e < LANES; e++) begin
      if (in.prec == PREC_INT4) leaf[e] = magnitude((LEAF_W + 1)'($signed(in.data[e*4+:4])));
    end
    for (int e = 0; e < LANES / 2; e++) begin
      if (in.prec == PREC_INT8) leaf[e] = magnitude((LEAF_W + 1)'($signed(in.data[e*8+:8])));
    end
    for (int e = 0; e < LANES / 4; e++) begin
      if (in.prec == PREC_INT16) leaf[e] = magnitude((LEAF_W + 1)'($signed(in.data[e*16+:16])));
    end
  end

  // ADDER TREE
  // One level a stage. The raw word rides along and is expanded into slices at the end.
  logic       [SPAD_WORD_W-1:0]            carried_data[   STAGES-1];
  prec_e                                   carried_prec[   STAGES-1];
  word_meta_t                              carried_meta[   STAGES-1];
  logic       [      LANES-1:0][MAG_W-1:0] level       [TREE_LEVELS];

  always_ff @(posedge clk) begin
    if (advance) begin
      carried_data[0] <= in.data;
      carried_prec[0] <= in.prec;
      carried_meta[0] <= in.meta;
      for (int i = 0; i < LANES; i++) level[0][i] <= MAG_W'(leaf[i]);
      for (int s = 1; s < STAGES - 1; s++) begin
        carried_data[s] <= carried_data[s-1];
        carried_prec[s] <= carried_prec[s-1];
        carried_meta[s] <= carried_meta[s-1];
      end
      for (int l = 1; l < TREE_LEVELS; l++) begin
        for (int i = 0; i < (LANES >> l); i++) level[l][i] <= level[l-1][2*i] + level[l-1][2*i+1];
      end
    end
  end

  // SLICES AND RESIDUES
  logic        [SPAD_WORD_W-1:0] data;
  prec_e                         prec;
  slice_word_t                   word_next;

  assign data = carried_data[STAGES-2];
  assign prec = carried_prec[STAGES-2];

  always_comb begin
    logic [NIBBLES-1:0] top;
    logic [NIBBLES-1:0] carry_in;
    logic [NIBBLES-1:0][1:0] nibble_res;

    for (int s = 0; s < NIBBLES; s++) begin
      top[s] = data[s*4+3];
      nibble_res[s] = mod3_small(data[s*4+:4]);
    end

    // the nibble below an element's first nibble belongs to the previous element
    carry_in = '0;
    for (int s = 1; s < NIBBLES; s++) begin
      if (prec == PREC_INT16 && s % 4 != 0) carry_in[s] = top[s-1];
      if (prec == PREC_INT8 && s % 2 != 0) carry_in[s] = top[s-1];
    end

    word_next = '0;
    word_next.prec = prec;
    word_next.mag_sum = level[TREE_LEVELS-1][0] + level[TREE_LEVELS-1][1];

    for (int s = 0; s < NIBBLES; s++) begin
      logic signed [4:0] digit;
      digit = 5'($signed(data[s*4+:4])) + 5'(carry_in[s]);
      word_next.slices[s] = digit;
      word_next.zero_map[s] = digit == 5'sd0;
      // 16 = 1 (mod 3), so a digit is its unsigned nibble minus the top bit plus the carry
      word_next.slice_res[s] =
          mod3_small({2'b00, nibble_res[s]} + {2'b00, top[s], 1'b0} + {3'b000, carry_in[s]});
    end

    // the sign weighs -2^B, which is -1 (mod 3)
    for (int e = 0; e < LANES; e++) begin
      if (prec == PREC_INT4) word_next.elem_res[e] = add3(nibble_res[e], {top[e], 1'b0});
    end
    for (int e = 0; e < LANES / 2; e++) begin
      if (prec == PREC_INT8) begin
        word_next.elem_res[e] = add3(add3(nibble_res[2*e], nibble_res[2*e+1]), {top[2*e+1], 1'b0});
      end
    end
    for (int e = 0; e < LANES / 4; e++) begin
      if (prec == PREC_INT16) begin
        word_next.elem_res[e] = add3(
          add3(
            add3(nibble_res[4*e], nibble_res[4*e+1]), add3(nibble_res[4*e+2], nibble_res[4*e+3])
          ),
          {
            top[4*e+3], 1'b0
          }
        );
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (advance) begin
      out.word <= word_next;
      out.meta <= carried_meta[STAGES-2];
    end
  end

  assign out.valid = stage_valid[STAGES-1];

endmodule
