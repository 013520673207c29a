// Multiplier lanes, combine tree, accumulator banks and residue lane of one processing element.
module jnp_pe_mac
  import jnp_pkg::*;
(
    input logic clk,
    input logic clear, // registered reset or flush of the PE

    // POPPED SLICE, in the cycle after the ring read
    input logic in_valid,
    input logic in_bank,
    input logic in_ring_bank,
    input logic [1:0] in_shift,
    input slice_t [LANES-1:0] in_operand,
    input logic [LANES-1:0][1:0] in_res,
    input logic [1:0] in_row_lg,
    input logic in_close,
    input logic in_top,  // the close ends a top pass and copies the bank
    input logic in_fault,
    // verilator lint_off UNUSEDSIGNAL
    // The row flags are not read here. Groups end by the queue words, and the scheduler keeps its
    // own copy of the pass ends.
    input ring_row_t even_rdata,  // valid only in the cycle after the read
    input ring_row_t odd_rdata,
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
  localparam int HALF_W = ACC_W / 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // STAGE 2
  logic s2_valid;
  logic s2_close;
  logic s2_top;
  logic s2_bank;
  logic [1:0] s2_shift;
  logic [1:0] s2_row_lg;
  pair_t [LANES-1:0] s2_lane;
  logic [RES_PARTS-1:0][1:0] s2_res;

  // STAGE 3
  logic s3_valid;
  logic s3_close;
  logic s3_top;
  logic s3_bank;
  (* dont_touch *) logic [LANES-1:0] s3_lane_bank;  // copies of s3_bank, one per lane
  (* dont_touch *) logic [LANES-1:0] s3_lane_copy;
  logic s3_wide;
  logic [1:0] s3_shift;
  term_t [LANES-1:0] s3_term;
  logic [1:0] s3_res;

  // STAGE 4
  logic s4_valid;
  logic s4_close;
  logic s4_top;
  logic s4_bank;
  (* dont_touch *) logic [LANES-1:0] s4_lane_bank;
  (* dont_touch *) logic [LANES-1:0] s4_lane_copy;
  logic s4_wide;
  logic [LANES-1:0][HALF_W-1:0] s4_addend_high;
  logic [LANES-1:0] s4_carry;  // carry out of the low half

  // STAGE 5
  logic s5_valid;
  logic s5_close;
  logic s5_top;
  logic s5_bank;
  logic s5_wide;
  logic [LANES-1:0][1:0] s5_wrap;

  // CLOSE DELAY
  logic s6_close;
  logic s6_top;
  logic s6_bank;
  logic s6_wide;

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
  logic [1:0] lane_next;
  logic [1:0] wrap_next;
  logic fault_next;
  logic final_bank;
  logic [1:0] final_left;  // closed banks not released in this cycle

  // COMBINATIONAL STAGE RESULTS
  logic [RES_PARTS-1:0][1:0] res_part;
  pair_t [LANES-1:0] lane;
  term_t [LANES-1:0] term;
  logic [LANES-1:0][ACC_W-1:0] addend;
  logic [LANES-1:0][HALF_W:0] low_sum;
  logic [LANES-1:0][HALF_W-1:0] high_sum;
  logic [LANES-1:0][1:0] wrap_step;

  // STAGE FLAGS
  always_ff @(posedge clk) begin
    if (clear) begin
      s2_valid <= 1'b0;
      s2_close <= 1'b0;
      s3_valid <= 1'b0;
      s3_close <= 1'b0;
      s4_valid <= 1'b0;
      s4_close <= 1'b0;
      s5_valid <= 1'b0;
      s5_close <= 1'b0;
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
      s6_close <= s5_close;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      s3_lane_copy <= '0;
      s4_lane_copy <= '0;
    end else begin
      s3_lane_copy <= {LANES{s2_close && s2_top}};
      s4_lane_copy <= {LANES{s3_close && s3_top}};
    end
  end

  always_ff @(posedge clk) begin
    s2_top <= in_top;
    s3_top <= s2_top;
    s4_top <= s3_top;
    s5_top <= s4_top;
    s6_top <= s5_top;
  end

  // MULTIPLY AND COMBINE PAIRS
  // The ring row comes straight from the RAM macros. A 5x5 product and the pair add make a short
  // tree, so they share the stage.
  always_comb begin
    slice_t   [LANES-1:0]      row_slices;
    logic     [LANES-1:0][1:0] row_res;
    logic     [LANES-1:0][1:0] res_term;
    product_t [LANES-1:0]      product;
    row_slices = in_ring_bank ? odd_rdata.slices : even_rdata.slices;
    row_res    = in_ring_bank ? odd_rdata.elem_res : even_rdata.elem_res;
    for (int l = 0; l < LANES; l++) begin
      product[l]  = PRODUCT_W'(in_operand[l] * row_slices[l]);
      res_term[l] = (l < (LANES >> in_row_lg)) ? mod3_mul(in_res[l], row_res[l]) : 2'd0;
    end
    for (int l = 0; l < LANES; l++) begin
      if (in_row_lg == 2'd0) lane[l] = PAIR_W'(product[l]);
      else if (l < PAIRS) lane[l] = PAIR_W'(product[2*l]) + (PAIR_W'(product[2*l+1]) <<< 4);
      else lane[l] = '0;
    end
    for (int k = 0; k < RES_PARTS; k++) begin
      res_part[k] = mod3_add(mod3_add(res_term[4*k], res_term[4*k+1]),
                             mod3_add(res_term[4*k+2], res_term[4*k+3]));
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid || in_close) begin
      s2_bank   <= in_bank;
      s2_shift  <= in_shift;
      s2_row_lg <= in_row_lg;
      s2_lane   <= lane;
      s2_res    <= res_part;
    end
  end

  // COMBINE QUADS
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (s2_row_lg != 2'd2) term[l] = TERM_W'(s2_lane[l]);
      else if (l < QUADS) term[l] = TERM_W'(s2_lane[2*l]) + (TERM_W'(s2_lane[2*l+1]) <<< 8);
      else term[l] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid || s2_close) begin
      s3_bank      <= s2_bank;
      s3_lane_bank <= {LANES{s2_bank}};
      s3_wide      <= s2_row_lg == 2'd0;
      s3_shift     <= s2_shift;
      s3_term      <= s2_valid ? term : '0;
      s3_res       <= mod3_sum((2 * LANES)'(s2_res));
    end
  end

  // ACCUMULATE
  // The close of a top pass writes the bank's sums into the other bank as well, so the lower passes
  // go on adding to the top-pass sums while the copy drains. A close without a pop adds a zero
  // term, which the stage 3 register forms.
  // The accumulate takes two stages, the low half of every accumulator in the first and the high
  // half with the low carry in the second. Each half is written only in its own stage, so
  // back-to-back adds into one accumulator need no forwarding. A 32-bit add in one stage behind
  // the bank mux was built as a ripple chain that missed the clock in the timing of the whole block.
  // The bank select is copied per lane and the copies are kept apart, because synthesis joins
  // equal registers, and one flop would drive the bank mux of every accumulator bit.
  always_comb begin
    for (int g = 0; g < LANES; g++) begin
      logic [HALF_W-1:0] current;
      addend[g]  = ACC_W'(s3_term[g]) << (4 * s3_shift);
      current    = acc[s3_lane_bank[g]][g][HALF_W-1:0];
      low_sum[g] = (HALF_W + 1)'(current) + (HALF_W + 1)'(addend[g][HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid || s3_close) begin
      s4_bank      <= s3_bank;
      s4_lane_bank <= {LANES{s3_bank}};
      s4_wide      <= s3_wide;
      for (int g = 0; g < LANES; g++) begin
        s4_addend_high[g] <= addend[g][ACC_W-1:HALF_W];
        s4_carry[g]       <= low_sum[g][HALF_W];
      end
    end
  end

  // Every signed overflow of the high half is counted mod 3, because 2^32 = 1 (mod 3) keeps the
  // residue check exact.
  always_comb begin
    for (int g = 0; g < LANES; g++) begin
      logic [HALF_W-1:0] current;
      current = acc[s4_lane_bank[g]][g][ACC_W-1:HALF_W];
      high_sum[g] = current + s4_addend_high[g] + HALF_W'(s4_carry[g]);
      if (!current[HALF_W-1] && !s4_addend_high[g][HALF_W-1] && high_sum[g][HALF_W-1]) begin
        wrap_step[g] = 2'd1;
      end else if (current[HALF_W-1] && s4_addend_high[g][HALF_W-1] && !high_sum[g][HALF_W-1]) begin
        wrap_step[g] = 2'd2;
      end else begin
        wrap_step[g] = 2'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < LANES; g++) begin
        if (clear || bank_release[b]) acc[b][g] <= '0;
        else begin
          if (s3_valid && s3_lane_bank[g] == 1'(b) || s3_lane_copy[g]) begin
            acc[b][g][HALF_W-1:0] <= low_sum[g][HALF_W-1:0];
          end
          if (s4_valid && s4_lane_bank[g] == 1'(b) || s4_lane_copy[g]) begin
            acc[b][g][ACC_W-1:HALF_W] <= high_sum[g];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid || s4_close) begin
      s5_bank <= s4_bank;
      s5_wide <= s4_wide;
      s5_wrap <= s4_valid ? wrap_step : '0;
    end
  end

  // A closed bank turns final one cycle after its last wrap count, which keeps the drain at the
  // latency of the earlier pipeline with a one-stage accumulate. With the drain a cycle earlier, a
  // layer with short lower passes ran faster without speculation than with it.
  always_ff @(posedge clk) begin
    if (s5_close) begin
      s6_bank <= s5_bank;
      s6_wide <= s5_wide;
    end
  end

  // BANK STATE
  // The residue lane, the wrap count and the fault flag of a bank are copied with its sums at the
  // close of a top pass, each in the stage that updates it. The copy ends the top pass, so it is
  // the bank that turns final then.
  assign lane_next  = s3_valid ? mod3_add(lane_res[s3_bank], s3_res) : lane_res[s3_bank];
  assign wrap_next  = mod3_add(wrap_res[s5_bank], mod3_sum(s5_wrap));
  assign fault_next = res_fault[in_bank] || in_fault;
  assign final_bank = s6_top ? !s6_bank : s6_bank;
  assign final_left = bank_final & ~bank_release;

  always_ff @(posedge clk) begin
    if (clear) begin
      lane_res   <= '0;
      wrap_res   <= '0;
      res_fault  <= '0;
      bank_final <= '0;
      bank_wide  <= '0;
      bank_top   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) begin
          lane_res[b]   <= '0;
          wrap_res[b]   <= '0;
          res_fault[b]  <= 1'b0;
          bank_final[b] <= 1'b0;
        end else begin
          if (s3_valid && s3_bank == 1'(b) || s3_close && s3_top) lane_res[b] <= lane_next;
          if (s5_valid && s5_bank == 1'(b) || s5_close && s5_top) wrap_res[b] <= wrap_next;
          if (in_fault && in_bank == 1'(b) || in_close && in_top) res_fault[b] <= fault_next;
          if (s6_close && final_bank == 1'(b)) begin
            bank_final[b] <= 1'b1;
            bank_wide[b]  <= s6_wide;
            bank_top[b]   <= s6_top;
          end
        end
      end
    end
  end

  // DRAIN ORDER
  // Banks drain in the order they closed. A top-pass copy and the lower passes of its group close
  // in either bank, so the order is kept rather than alternated.
  always_ff @(posedge clk) begin
    if (clear) begin
      drain_bank <= 1'b0;
      drain_beat <= 1'b0;
    end else begin
      if (final_left == 2'b01) drain_bank <= 1'b0;
      else if (final_left == 2'b10) drain_bank <= 1'b1;
      else if (final_left == 2'b00 && s6_close) drain_bank <= final_bank;
      if (drain_take) drain_beat <= !drain_last;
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
      s5_close || s6_close || bank_final != '0;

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
