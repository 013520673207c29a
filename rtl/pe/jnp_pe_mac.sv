// Multiplier lanes, combine tree, accumulator banks and residue lane of one processing element.
module jnp_pe_mac
  import jnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // POPPED SLICE, one cycle ahead of the ring data
    input logic                       in_valid,
    input logic                       in_bank,
    input logic                       in_ring_bank,
    input logic      [      1:0]      in_shift,
    input slice_t    [LANES-1:0]      in_operand,
    input logic      [LANES-1:0][1:0] in_res,
    input logic      [      1:0]      in_row_lg,
    input logic                       in_close,
    input logic                       in_top,        // the close ends a top pass
    input logic                       in_fault,
    // verilator lint_off UNUSEDSIGNAL
    // The row flags are not read here. Groups end by the queue words, and the scheduler keeps its
    // own copy of the pass ends.
    input ring_row_t                  even_rdata,
    input ring_row_t                  odd_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // BANKS AND DRAIN
    output logic [            1:0]            bank_release,
    output logic                              drain_req,
    output logic                              drain_upper,
    output logic                              drain_last,
    output logic                              drain_top,
    output logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_values,
    output logic [            1:0]            drain_lane_res,
    output logic [            1:0]            drain_wrap_res,
    output logic                              drain_res_fault,
    input  logic                              drain_take,
    output logic                              busy
);

  localparam int PRODUCT_W = 8;  // digit products lie in [-64, 64]
  localparam int PAIR_W = 12;
  localparam int TERM_W = 20;
  localparam int PAIRS = LANES / 2;
  localparam int QUADS = LANES / 4;
  localparam int RES_PARTS = 8;
  localparam int BYTES = ACC_W / 8;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // ROW CAPTURE
  slice_t [LANES-1:0] even_slices;
  slice_t [LANES-1:0] odd_slices;
  logic [LANES-1:0][1:0] even_res;
  logic [LANES-1:0][1:0] odd_res;

  // STAGE 2
  logic s2_valid;
  logic s2_close;
  logic s2_top;
  logic s2_bank;
  logic s2_ring_bank;
  logic [1:0] s2_shift;
  slice_t [LANES-1:0] s2_operand;
  logic [LANES-1:0][1:0] s2_res;
  logic [1:0] s2_row_lg;

  // STAGE 3
  logic s3_valid;
  logic s3_close;
  logic s3_top;
  logic s3_bank;
  logic [1:0] s3_shift;
  logic [1:0] s3_row_lg;
  product_t [LANES-1:0] s3_product;
  logic [RES_PARTS-1:0][1:0] s3_res;

  // STAGE 4
  logic s4_valid;
  logic s4_close;
  logic s4_top;
  logic s4_bank;
  logic [1:0] s4_shift;
  logic [1:0] s4_row_lg;
  pair_t [LANES-1:0] s4_lane;
  logic [1:0] s4_res;

  // STAGE 5
  logic s5_valid;
  logic s5_close;
  logic s5_top;
  logic s5_bank;
  logic [LANES-1:0][BYTES-1:0] s5_lane_bank;  // copies of s5_bank, one per byte
  logic s5_wide;
  logic [LANES-1:0][ACC_W-1:0] s5_addend;
  logic [1:0] s5_res;

  // STAGE 6
  logic s6_valid;
  logic s6_close;
  logic s6_top;
  logic s6_bank;
  logic s6_wide;
  logic [LANES-1:0][1:0] s6_wrap;

  // ACCUMULATOR BANKS
  logic [ACC_W-1:0] acc[2][LANES];
  logic [1:0][1:0] lane_res;
  logic [1:0][1:0] wrap_res;
  logic [1:0] res_fault;
  logic [1:0] bank_final;
  logic [1:0] bank_wide;
  logic [1:0] bank_top;
  logic drain_bank;
  logic drain_beat;

  // COMBINATIONAL STAGE RESULTS
  product_t [LANES-1:0] product;
  logic [RES_PARTS-1:0][1:0] res_part;
  pair_t [LANES-1:0] lane;
  term_t [LANES-1:0] term;
  logic [LANES-1:0][ACC_W-1:0] addend;
  logic [ACC_W-1:0] sum[LANES];
  logic [LANES-1:0][1:0] wrap_step;

  // ROW CAPTURE
  // The RAM output goes straight into flops, and the bank is chosen in the next stage.
  always_ff @(posedge clk) begin
    if (in_valid && !in_ring_bank) begin
      even_slices <= even_rdata.slices;
      even_res    <= even_rdata.elem_res;
    end
    if (in_valid && in_ring_bank) begin
      odd_slices <= odd_rdata.slices;
      odd_res    <= odd_rdata.elem_res;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
      s2_close <= 1'b0;
      s3_valid <= 1'b0;
      s3_close <= 1'b0;
      s4_valid <= 1'b0;
      s4_close <= 1'b0;
      s5_valid <= 1'b0;
      s5_close <= 1'b0;
      s6_valid <= 1'b0;
      s6_close <= 1'b0;
    end else begin
      s2_valid <= in_valid;
      s2_close <= in_close;
      s3_valid <= s2_valid;
      s3_close <= s2_close;
      s4_valid <= s3_valid;
      s4_close <= s3_close;
      s5_valid <= s4_valid;
      s5_close <= s4_close;
      s6_valid <= s5_valid;
      s6_close <= s5_close;
    end
  end

  always_ff @(posedge clk) begin
    s2_top <= in_top;
    s3_top <= s2_top;
    s4_top <= s3_top;
    s5_top <= s4_top;
    s6_top <= s5_top;
  end

  always_ff @(posedge clk) begin
    if (in_valid || in_close) begin
      s2_bank      <= in_bank;
      s2_ring_bank <= in_ring_bank;
      s2_shift     <= in_shift;
      s2_operand   <= in_operand;
      s2_res       <= in_res;
      s2_row_lg    <= in_row_lg;
    end
  end

  // MULTIPLY
  always_comb begin
    slice_t [LANES-1:0]      row_slices;
    logic   [LANES-1:0][1:0] row_res;
    logic   [LANES-1:0][1:0] res_term;
    row_slices = s2_ring_bank ? odd_slices : even_slices;
    row_res    = s2_ring_bank ? odd_res : even_res;
    for (int l = 0; l < LANES; l++) begin
      product[l]  = PRODUCT_W'(s2_operand[l] * row_slices[l]);
      res_term[l] = (l < (LANES >> s2_row_lg)) ? mod3_mul(s2_res[l], row_res[l]) : 2'd0;
    end
    for (int k = 0; k < RES_PARTS; k++) begin
      res_part[k] = mod3_add(mod3_add(res_term[4*k], res_term[4*k+1]),
                             mod3_add(res_term[4*k+2], res_term[4*k+3]));
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid || s2_close) begin
      s3_bank    <= s2_bank;
      s3_shift   <= s2_shift;
      s3_row_lg  <= s2_row_lg;
      s3_product <= product;
      s3_res     <= res_part;
    end
  end

  // COMBINE PAIRS
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (s3_row_lg == 2'd0) lane[l] = PAIR_W'(s3_product[l]);
      else if (l < PAIRS) lane[l] = PAIR_W'(s3_product[2*l]) + (PAIR_W'(s3_product[2*l+1]) <<< 4);
      else lane[l] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid || s3_close) begin
      s4_bank <= s3_bank;
      s4_shift <= s3_shift;
      s4_row_lg <= s3_row_lg;
      s4_lane <= lane;
      s4_res <= mod3_sum((2 * LANES)'(s3_res));
    end
  end

  // COMBINE QUADS AND SHIFT
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (s4_row_lg != 2'd2) term[l] = TERM_W'(s4_lane[l]);
      else if (l < QUADS) term[l] = TERM_W'(s4_lane[2*l]) + (TERM_W'(s4_lane[2*l+1]) <<< 8);
      else term[l] = '0;
      addend[l] = ACC_W'(term[l]) << (4 * s4_shift);
    end
  end

  // The bank select is copied per accumulator byte, because one flop would drive the read mux of
  // every accumulator bit in front of the adders.
  always_ff @(posedge clk) begin
    if (s4_valid || s4_close) begin
      s5_bank      <= s4_bank;
      s5_lane_bank <= {(LANES * BYTES) {s4_bank}};
      s5_wide      <= s4_row_lg == 2'd0;
      s5_addend    <= addend;
      s5_res       <= s4_res;
    end
  end

  // ACCUMULATE
  // Every signed overflow is counted mod 3, because 2^32 = 1 (mod 3) keeps the residue check exact.
  always_comb begin
    for (int g = 0; g < LANES; g++) begin
      logic [ACC_W-1:0] current;
      for (int k = 0; k < BYTES; k++) current[8*k+:8] = acc[s5_lane_bank[g][k]][g][8*k+:8];
      sum[g] = current + s5_addend[g];
      if (!current[ACC_W-1] && !s5_addend[g][ACC_W-1] && sum[g][ACC_W-1]) wrap_step[g] = 2'd1;
      else if (current[ACC_W-1] && s5_addend[g][ACC_W-1] && !sum[g][ACC_W-1]) wrap_step[g] = 2'd2;
      else wrap_step[g] = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < LANES; g++) begin
        if (!rst_n || flush || bank_release[b]) acc[b][g] <= '0;
        else begin
          for (int k = 0; k < BYTES; k++) begin
            if (s5_valid && s5_lane_bank[g][k] == 1'(b)) acc[b][g][8*k+:8] <= sum[g][8*k+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid || s5_close) begin
      s6_bank <= s5_bank;
      s6_wide <= s5_wide;
      s6_wrap <= s5_valid ? wrap_step : '0;
    end
  end

  // BANK STATE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_res   <= '0;
      wrap_res   <= '0;
      res_fault  <= '0;
      bank_final <= '0;
      bank_wide  <= '0;
      bank_top   <= '0;
      drain_bank <= 1'b0;
      drain_beat <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) begin
          lane_res[b]   <= '0;
          wrap_res[b]   <= '0;
          res_fault[b]  <= 1'b0;
          bank_final[b] <= 1'b0;
        end else begin
          if (s5_valid && s5_bank == 1'(b)) lane_res[b] <= mod3_add(lane_res[b], s5_res);
          if (s6_valid && s6_bank == 1'(b)) wrap_res[b] <= mod3_add(wrap_res[b], mod3_sum(s6_wrap));
          if (in_fault && in_bank == 1'(b)) res_fault[b] <= 1'b1;
          if (s6_close && s6_bank == 1'(b)) begin
            bank_final[b] <= 1'b1;
            bank_wide[b]  <= s6_wide;
            bank_top[b]   <= s6_top;
          end
        end
      end
      if (drain_take) begin
        drain_beat <= !drain_last;
        if (drain_last) drain_bank <= ~drain_bank;
      end
    end
  end

  // DRAIN
  assign drain_req       = bank_final[drain_bank];
  assign drain_upper     = drain_beat;
  assign drain_last      = drain_beat || !bank_wide[drain_bank];
  assign drain_top       = bank_top[drain_bank];
  assign drain_lane_res  = lane_res[drain_bank];
  assign drain_wrap_res  = wrap_res[drain_bank];
  assign drain_res_fault = res_fault[drain_bank];

  always_comb begin
    for (int j = 0; j < DRAIN_LANES; j++) begin
      drain_values[j] = acc[drain_bank][{drain_beat, 4'(j)}];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_release
    assign bank_release[b] = drain_take && drain_last && drain_bank == 1'(b);
  end

  assign busy = s2_valid || s2_close || s3_valid || s3_close || s4_valid || s4_close || s5_valid ||
      s5_close || s6_valid || s6_close || bank_final != '0;

  // MOD 3 HELPERS
  // A residue code of 3 counts as 0.
  function automatic logic [1:0] mod3_add(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] total;
    total = 3'(a) + 3'(b);
    case (total)
      3'd3, 3'd6: return 2'd0;
      3'd4:       return 2'd1;
      3'd5:       return 2'd2;
      default:    return total[1:0];
    endcase
  endfunction

  function automatic logic [1:0] mod3_mul(input logic [1:0] a, input logic [1:0] b);
    if (a == 2'd0 || a == 2'd3 || b == 2'd0 || b == 2'd3) return 2'd0;
    return a == b ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [1:0] mod3_sum(input logic [LANES-1:0][1:0] terms);
    logic [LANES-1:0][1:0] level;
    level = terms;
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = mod3_add(level[2*i], level[2*i+1]);
    end
    return level[0];
  endfunction

endmodule
