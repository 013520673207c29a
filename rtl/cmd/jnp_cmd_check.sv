// Descriptor decode and validation.
module jnp_cmd_check
  import jnp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,        // every beat of the descriptor landed
    input  logic                         cancel,
    input  logic      [DESC_BYTES*8-1:0] desc,
    input  logic      [  AXI_ADDR_W-1:0] desc_addr,
    input  logic                         before_tail,  // entry just before RING_TAIL
    output logic                         done,
    output logic                         fail,
    output sub_code_e                    sub,
    output layer_t                       layer,
    output xfer_t     [  XFER_SLOTS-1:0] xfer,
    output logic      [  XFER_SLOTS-1:0] xfer_en
);

  localparam int DIMS = 3;  // strided dimensions of a transfer
  localparam int PRODUCT_W = 20;  // saturated product, past every scratchpad bound
  localparam int SUM_W = PRODUCT_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = SUM_W'(1) << PRODUCT_W;
  localparam logic [SUM_W-1:0] SPAD_END = SUM_W'(SPAD_BYTES);
  localparam logic [15:0] SPAD_WORDS = 16'(SPAD_BYTES / SPAD_WORD_BYTES);
  localparam logic [15:0] TABLE_WORDS = 16'd16;

  // defined bits of words 0 to 15 and of the words of an enabled transfer
  localparam logic [31:0] LAYER_FIELDS[16] = '{
      32'h0007_3F1F,
      32'h0000_3FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0FFF_F3FF,
      32'hFFFF_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };
  localparam logic [31:0] XFER_FIELDS[XFER_WORDS] = '{
      32'h0000_0003,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'h0007_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF,
      32'h0007_FFFF
  };

  // DECODE
  logic [DESC_WORDS-1:0][31:0] words;
  assign words = desc;

  always_comb begin
    layer.layer_type = layer_type_e'(words[0][3:0]);
    layer.last = words[0][4];
    layer.act_prec = prec_e'(words[0][9:8]);
    layer.wgt_prec = prec_e'(words[0][11:10]);
    layer.out_prec = prec_e'(words[0][13:12]);
    layer.fence_load_after_compute = words[0][16];
    layer.fence_load_after_store = words[0][17];
    layer.fence_compute_after_store = words[0][18];
    layer.skip_mode = skip_mode_e'(words[1][1:0]);
    layer.slice_order = slice_order_e'(words[1][3:2]);
    layer.spec_en = words[1][4];
    layer.relu_en = words[1][5];
    layer.table_en = words[1][6];
    layer.bias_en = words[1][7];
    layer.pool_mode = pool_mode_e'(words[1][9:8]);
    layer.pool_size = words[1][11:10];
    layer.pool_stride = words[1][13:12];
    layer.in_h = words[2][15:0];
    layer.in_w = words[2][31:16];
    layer.in_c = words[3][15:0];
    layer.out_c = words[3][31:16];
    layer.kernel_h = words[4][3:0];
    layer.kernel_w = words[4][7:4];
    layer.stride = words[4][9:8];
    layer.pad_top = words[4][15:12];
    layer.pad_bottom = words[4][19:16];
    layer.pad_left = words[4][23:20];
    layer.pad_right = words[4][27:24];
    layer.out_h = words[5][15:0];
    layer.out_w = words[5][31:16];
    layer.act_base = words[6][SPAD_ADDR_W-1:0];
    layer.wgt_base = words[7][SPAD_ADDR_W-1:0];
    layer.out_base = words[8][SPAD_ADDR_W-1:0];
    layer.quant_base = words[9][SPAD_ADDR_W-1:0];
    layer.table_base = words[10][SPAD_ADDR_W-1:0];
    layer.desc_addr = desc_addr;
  end

  for (genvar t = 0; t < XFER_SLOTS; t++) begin : g_xfer
    localparam int W = XFER_WORD0 + XFER_WORDS * t;
    assign xfer_en[t] = words[W][0];
    assign xfer[t].store = words[W][1];
    assign xfer[t].ext_addr = {words[W+2][7:0], words[W+1]};
    assign xfer[t].spad_addr = words[W+3][SPAD_ADDR_W-1:0];
    assign xfer[t].size0 = words[W+4][15:0];
    assign xfer[t].count1 = words[W+4][31:16];
    assign xfer[t].count2 = words[W+5][15:0];
    assign xfer[t].count3 = words[W+5][31:16];
    assign xfer[t].ext_stride1 = words[W+6];
    assign xfer[t].ext_stride2 = words[W+7];
    assign xfer[t].ext_stride3 = words[W+8];
    assign xfer[t].spad_stride1 = words[W+9][SPAD_ADDR_W-1:0];
    assign xfer[t].spad_stride2 = words[W+10][SPAD_ADDR_W-1:0];
    assign xfer[t].spad_stride3 = words[W+11][SPAD_ADDR_W-1:0];
  end

  // STEP COUNTER
  // Step 0 registers the simple rules and the operands. Steps 0 to 17 each issue one product
  // into a four-stage multiply, step 21 compares and step 22 picks the first failing rule.
  // The region products that later ones depend on go first, and the transfers fill the wait.
  localparam int STEP_XFER = 3;
  localparam int STEP_ACT = STEP_XFER + XFER_SLOTS * DIMS;
  localparam int STEP_WGT = STEP_ACT + 1;
  localparam int STEP_OUT = STEP_ACT + 2;
  localparam int PRODUCTS = STEP_OUT + 1;
  localparam int STEP_COMPARE = PRODUCTS + 3;
  localparam int STEP_PICK = STEP_COMPARE + 1;

  logic active_q;
  logic [4:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      step_q   <= '0;
    end else if (cancel) begin
      active_q <= 1'b0;
    end else if (active_q) begin
      step_q <= step_q + 5'd1;
      if (step_q == 5'(STEP_PICK)) active_q <= 1'b0;
    end
  end

  // SIMPLE RULES
  function automatic logic [13:0] words_per_group(input logic [15:0] channels, input prec_e prec);
    case (prec)
      PREC_INT4: return 14'(channels[15:5]) + 14'(|channels[4:0]);
      PREC_INT8: return 14'(channels[15:4]) + 14'(|channels[3:0]);
      default:   return 14'(channels[15:3]) + 14'(|channels[2:0]);
    endcase
  endfunction

  // pooled size floor((n - size) / stride) + 1 for the legal sizes and strides
  function automatic logic [15:0] pooled(input logic [15:0] n, input logic [1:0] size,
                                         input logic [1:0] stride);
    logic [15:0] less;
    less = (size == 2'd3) ? n - 16'd2 : n - 16'd1;
    return (stride == 2'd2) ? (less + 16'd1) >> 1 : less;
  endfunction

  function automatic logic [15:0] words_left(input logic [SPAD_WADDR_W-1:0] base_word);
    return SPAD_WORDS - {1'b0, base_word};
  endfunction

  logic reserved;
  logic any_pool;
  logic pad_any;
  logic one_by_one;

  always_comb begin
    reserved = 1'b0;
    for (int i = 0; i < 16; i++) begin
      reserved = reserved | (|(words[i] & ~LAYER_FIELDS[i]));
    end
    for (int t = 0; t < XFER_SLOTS; t++) begin
      for (int j = 0; j < XFER_WORDS; j++) begin
        reserved = reserved |
            (|(words[XFER_WORD0+XFER_WORDS*t+j] & ~(xfer_en[t] ? XFER_FIELDS[j] : 32'h0)));
      end
    end
  end

  logic [15:0] pooled_h;
  logic [15:0] pooled_w;

  assign pooled_h = pooled(layer.out_h, layer.pool_size, layer.pool_stride);
  assign pooled_w = pooled(layer.out_w, layer.pool_size, layer.pool_stride);
  assign any_pool = layer.pool_mode != POOL_NONE;
  assign pad_any = |{layer.pad_top, layer.pad_bottom, layer.pad_left, layer.pad_right};
  assign one_by_one = layer.kernel_h == 4'd1 && layer.kernel_w == 4'd1;

  logic bad_reserved_q;
  logic bad_type_q;
  logic bad_precision_q;
  logic bad_shape_q;
  logic bad_kernel_q;
  logic bad_type_rule_q;
  logic bad_pool_q;
  logic bad_option_q;
  logic bad_align_q;
  logic bad_xfer_q;
  logic bad_past_tail_q;

  // operands registered at step 0
  logic [7:0] kernel_area_q;
  logic [13:0] act_groups_q;
  logic [13:0] wgt_groups_q;
  logic [13:0] out_groups_q;
  logic [15:0] pooled_h_q;
  logic [15:0] pooled_w_q;
  logic [15:0] act_left_q;
  logic [15:0] wgt_left_q;
  logic [15:0] out_left_q;
  logic [15:0] quant_left_q;
  logic [15:0] table_left_q;
  logic [16:0] padded_h_q;
  logic [16:0] padded_w_q;
  logic [XFER_SLOTS-1:0][DIMS-1:0][15:0] count_less_q;
  logic [XFER_SLOTS-1:0][DIMS-1:0][SPAD_ADDR_W-1:0] spad_stride_q;

  always_ff @(posedge clk) begin
    if (active_q && step_q == 5'd0) begin
      bad_reserved_q <= reserved;
      bad_type_q <= words[0][3:0] > 4'd3;
      bad_precision_q <= words[0][9:8] == 2'd3 || words[0][11:10] == 2'd3 ||
          words[0][13:12] == 2'd3;
      bad_shape_q <= layer.in_h == '0 || layer.in_w == '0 || layer.in_c == '0 ||
          layer.out_c == '0 || layer.out_h == '0 || layer.out_w == '0;
      bad_kernel_q <= layer.kernel_h == 4'd0 || layer.kernel_h > 4'(MAX_KERNEL) ||
          layer.kernel_w == 4'd0 || layer.kernel_w > 4'(MAX_KERNEL) ||
          !(layer.stride == 2'd1 || layer.stride == 2'd2) ||
          layer.pad_top >= layer.kernel_h || layer.pad_bottom >= layer.kernel_h ||
          layer.pad_left >= layer.kernel_w || layer.pad_right >= layer.kernel_w;
      case (layer.layer_type)
        LAYER_DWCONV: bad_type_rule_q <= layer.in_c != layer.out_c;
        LAYER_MATMUL: bad_type_rule_q <= !one_by_one || layer.stride == 2'd2 || pad_any;
        LAYER_ELTWISE: begin
          bad_type_rule_q <= !one_by_one || layer.stride == 2'd2 || pad_any ||
              layer.out_c != layer.in_c || any_pool;
        end
        default: bad_type_rule_q <= 1'b0;
      endcase
      bad_pool_q <= words[1][9:8] == 2'd3 || (any_pool && (
          !(layer.pool_size == 2'd2 || layer.pool_size == 2'd3) ||
          !(layer.pool_stride == 2'd1 || layer.pool_stride == 2'd2) ||
          layer.out_h < 16'(layer.pool_size) || layer.out_w < 16'(layer.pool_size)));
      bad_option_q <= words[1][1:0] == 2'd3 || words[1][3:2] == 2'd3;
      bad_align_q <= |{layer.act_base[3:0], layer.wgt_base[3:0], layer.out_base[3:0],
                       layer.quant_base[3:0], layer.table_en && |layer.table_base[3:0]};
      bad_xfer_q <= 1'b0;
      for (int t = 0; t < XFER_SLOTS; t++) begin
        if (xfer_en[t] && (xfer[t].size0 == '0 || xfer[t].count1 == '0 ||
                           xfer[t].count2 == '0 || xfer[t].count3 == '0)) begin
          bad_xfer_q <= 1'b1;
        end
      end
      bad_past_tail_q <= before_tail && !layer.last;

      kernel_area_q <= layer.kernel_h * layer.kernel_w;
      act_groups_q <= words_per_group(layer.in_c, layer.act_prec);
      wgt_groups_q <= words_per_group(layer.in_c, layer.wgt_prec);
      out_groups_q <= words_per_group(layer.out_c, layer.out_prec);
      pooled_h_q <= any_pool ? pooled_h : layer.out_h;
      pooled_w_q <= any_pool ? pooled_w : layer.out_w;
      act_left_q <= words_left(layer.act_base[SPAD_ADDR_W-1:4]);
      wgt_left_q <= words_left(layer.wgt_base[SPAD_ADDR_W-1:4]);
      out_left_q <= words_left(layer.out_base[SPAD_ADDR_W-1:4]);
      quant_left_q <= words_left(layer.quant_base[SPAD_ADDR_W-1:4]);
      table_left_q <= words_left(layer.table_base[SPAD_ADDR_W-1:4]);
      padded_h_q <= {1'b0, layer.in_h} + 17'(layer.pad_top) + 17'(layer.pad_bottom);
      padded_w_q <= {1'b0, layer.in_w} + 17'(layer.pad_left) + 17'(layer.pad_right);
      for (int t = 0; t < XFER_SLOTS; t++) begin
        count_less_q[t][0]  <= xfer[t].count1 - 16'd1;
        count_less_q[t][1]  <= xfer[t].count2 - 16'd1;
        count_less_q[t][2]  <= xfer[t].count3 - 16'd1;
        spad_stride_q[t][0] <= xfer[t].spad_stride1;
        spad_stride_q[t][1] <= xfer[t].spad_stride2;
        spad_stride_q[t][2] <= xfer[t].spad_stride3;
      end
    end
  end

  // OUTPUT SHAPE
  logic signed [17:0] span_h_q;
  logic signed [17:0] span_w_q;
  logic [15:0] out_h_less_q;
  logic [15:0] out_w_less_q;
  logic bad_out_shape_q;
  logic [16:0] steps_h;
  logic [16:0] steps_w;

  assign steps_h = layer.stride == 2'd2 ? 17'(span_h_q[16:1]) : span_h_q[16:0];
  assign steps_w = layer.stride == 2'd2 ? 17'(span_w_q[16:1]) : span_w_q[16:0];

  always_ff @(posedge clk) begin
    if (active_q && step_q == 5'd1) begin
      span_h_q <= $signed({1'b0, padded_h_q}) - $signed(18'(layer.kernel_h));
      span_w_q <= $signed({1'b0, padded_w_q}) - $signed(18'(layer.kernel_w));
      out_h_less_q <= layer.out_h - 16'd1;
      out_w_less_q <= layer.out_w - 16'd1;
    end
    if (active_q && step_q == 5'd2) begin
      bad_out_shape_q <= span_h_q < 0 || span_w_q < 0 || steps_h != {1'b0, out_h_less_q} ||
          steps_w != {1'b0, out_w_less_q};
    end
  end

  // POOLING BUFFER
  // The partial windows of a pooled layer, slots(size, stride) * pooled OUT_W * ceil(OUT_C/16),
  // must fit the post-processor buffer of 640 entries.
  localparam logic [17:0] POOL_BUFFER_ENTRIES = 18'd640;

  logic [17:0] pool_area_q;
  logic        pool_area_big_q;
  logic        bad_pool_buffer_q;

  // The slot products are formed four bits wider than the area, because ten times an area of
  // 18 bits would wrap past the limit.
  localparam int POOL_NEED_W = 22;
  localparam logic [POOL_NEED_W-1:0] POOL_NEED_MAX = POOL_NEED_W'(POOL_BUFFER_ENTRIES);

  logic [POOL_NEED_W-1:0] pool_need;

  assign pool_need = POOL_NEED_W'(pool_area_q);

  always_ff @(posedge clk) begin
    if (active_q && step_q == 5'd1) begin
      pool_area_q <= 18'(pooled_w_q[8:0]) * 18'(9'((layer.out_c + 16'd15) >> 4));
      pool_area_big_q <= |pooled_w_q[15:9] || |layer.out_c[15:12];
    end
    if (active_q && step_q == 5'd2) begin
      case ({
        layer.pool_stride == 2'd2, layer.pool_size == 2'd3
      })
        2'b00:   bad_pool_buffer_q <= (pool_need << 3) + pool_need > POOL_NEED_MAX;
        2'b01:   bad_pool_buffer_q <= (pool_need << 3) + (pool_need << 1) > POOL_NEED_MAX;
        2'b10:   bad_pool_buffer_q <= pool_need << 2 > POOL_NEED_MAX;
        default: bad_pool_buffer_q <= (pool_need << 2) + pool_need > POOL_NEED_MAX;
      endcase
      if (pool_area_big_q) bad_pool_buffer_q <= 1'b1;
      if (layer.pool_mode == POOL_NONE) bad_pool_buffer_q <= 1'b0;
    end
  end

  // REGION AND TRANSFER PRODUCTS
  function automatic logic [15:0] clip16(input logic [PRODUCT_W-1:0] value);
    return |value[PRODUCT_W-1:16] ? 16'hFFFF : value[15:0];
  endfunction

  localparam logic [3:0] TAG_PIXELS = 4'd0;
  localparam logic [3:0] TAG_FILTER = 4'd1;
  localparam logic [3:0] TAG_OUT_PIXELS = 4'd2;
  localparam logic [3:0] TAG_ACT = 4'd3;
  localparam logic [3:0] TAG_WGT = 4'd4;
  localparam logic [3:0] TAG_OUT = 4'd5;
  localparam logic [3:0] TAG_XFER = 4'd8;  // plus the slot

  localparam int HALF_W = 8;  // bits of mul_a in each partial product
  localparam int PART_W = HALF_W + SPAD_ADDR_W;

  logic [15:0] mul_a_q;
  logic [SPAD_ADDR_W-1:0] mul_b_q;
  logic mul_valid_q;
  logic [3:0] mul_tag_q;
  logic [PART_W-1:0] part_low_q;
  logic [PART_W-1:0] part_high_q;
  logic part_valid_q;
  logic [3:0] part_tag_q;
  logic [15+SPAD_ADDR_W:0] product_q;
  logic product_valid_q;
  logic [3:0] product_tag_q;
  logic [PRODUCT_W-1:0] product_clip;
  logic [1:0] issue_slot_q;
  logic [1:0] issue_dim_q;
  logic [15:0] issue_count_less;
  logic [SPAD_ADDR_W-1:0] issue_spad_stride;

  logic [PRODUCT_W-1:0] pixels_q;
  logic [PRODUCT_W-1:0] filter_q;
  logic [PRODUCT_W-1:0] out_pixels_q;
  logic [PRODUCT_W-1:0] act_words_q;
  logic [PRODUCT_W-1:0] wgt_words_q;
  logic [PRODUCT_W-1:0] out_words_q;
  logic [XFER_SLOTS-1:0][SUM_W-1:0] xfer_end_q;
  logic [15:0] wgt_factor;
  logic [SUM_W:0] xfer_sum;

  assign product_clip = |product_q[15+SPAD_ADDR_W:PRODUCT_W] ? '1 : product_q[PRODUCT_W-1:0];

  always_comb begin
    case (issue_dim_q)
      2'd0: begin
        issue_count_less  = count_less_q[issue_slot_q][0];
        issue_spad_stride = spad_stride_q[issue_slot_q][0];
      end
      2'd1: begin
        issue_count_less  = count_less_q[issue_slot_q][1];
        issue_spad_stride = spad_stride_q[issue_slot_q][1];
      end
      default: begin
        issue_count_less  = count_less_q[issue_slot_q][2];
        issue_spad_stride = spad_stride_q[issue_slot_q][2];
      end
    endcase
  end

  always_comb begin
    case (layer.layer_type)
      LAYER_DWCONV: wgt_factor = 16'(kernel_area_q);
      LAYER_ELTWISE: wgt_factor = clip16(pixels_q);
      default: wgt_factor = clip16(filter_q);
    endcase
  end

  // issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      issue_slot_q <= '0;
      issue_dim_q <= '0;
    end else begin
      mul_valid_q <= active_q && step_q < 5'(PRODUCTS);
      part_valid_q <= mul_valid_q;
      product_valid_q <= part_valid_q;
      if (!active_q || step_q < 5'(STEP_XFER)) begin
        issue_slot_q <= '0;
        issue_dim_q  <= '0;
      end else if (issue_dim_q == 2'(DIMS - 1)) begin
        issue_slot_q <= issue_slot_q + 2'd1;
        issue_dim_q  <= '0;
      end else begin
        issue_dim_q <= issue_dim_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    case (step_q)
      5'd0: begin
        mul_a_q   <= layer.in_h;
        mul_b_q   <= SPAD_ADDR_W'(layer.in_w);
        mul_tag_q <= TAG_PIXELS;
      end
      5'd1: begin
        mul_a_q   <= layer.out_c;
        mul_b_q   <= SPAD_ADDR_W'(kernel_area_q);
        mul_tag_q <= TAG_FILTER;
      end
      5'd2: begin
        mul_a_q   <= pooled_h_q;
        mul_b_q   <= SPAD_ADDR_W'(pooled_w_q);
        mul_tag_q <= TAG_OUT_PIXELS;
      end
      5'(STEP_ACT): begin
        mul_a_q   <= clip16(pixels_q);
        mul_b_q   <= SPAD_ADDR_W'(act_groups_q);
        mul_tag_q <= TAG_ACT;
      end
      5'(STEP_WGT): begin
        mul_a_q   <= wgt_factor;
        mul_b_q   <= SPAD_ADDR_W'(wgt_groups_q);
        mul_tag_q <= TAG_WGT;
      end
      5'(STEP_OUT): begin
        mul_a_q   <= clip16(out_pixels_q);
        mul_b_q   <= SPAD_ADDR_W'(out_groups_q);
        mul_tag_q <= TAG_OUT;
      end
      default: begin
        mul_a_q   <= issue_count_less;
        mul_b_q   <= issue_spad_stride;
        mul_tag_q <= TAG_XFER | 4'(issue_slot_q);
      end
    endcase

    part_low_q <= mul_a_q[HALF_W-1:0] * mul_b_q;
    part_high_q <= mul_a_q[15:HALF_W] * mul_b_q;
    part_tag_q <= mul_tag_q;

    product_q <= {part_high_q, HALF_W'(0)} + (16 + SPAD_ADDR_W)'(part_low_q);
    product_tag_q <= part_tag_q;
  end

  // writeback
  assign xfer_sum = {1'b0, xfer_end_q[product_tag_q[1:0]]} + (SUM_W + 1)'(product_clip);

  always_ff @(posedge clk) begin
    if (active_q && step_q == 5'd0) begin
      for (int t = 0; t < XFER_SLOTS; t++) begin
        xfer_end_q[t] <= SUM_W'(xfer[t].spad_addr) + SUM_W'(xfer[t].size0);
      end
    end else if (product_valid_q) begin
      case (product_tag_q)
        TAG_PIXELS: pixels_q <= product_clip;
        TAG_FILTER: filter_q <= product_clip;
        TAG_OUT_PIXELS: out_pixels_q <= product_clip;
        TAG_ACT: act_words_q <= product_clip;
        TAG_WGT: wgt_words_q <= product_clip;
        TAG_OUT: out_words_q <= product_clip;
        default: begin
          xfer_end_q[product_tag_q[1:0]] <= xfer_sum > (SUM_W + 1)'(SUM_MAX) ? SUM_MAX :
              xfer_sum[SUM_W-1:0];
        end
      endcase
    end
  end

  // BOUNDS
  logic bad_spad_bounds_q;
  logic bad_xfer_bounds_q;

  always_ff @(posedge clk) begin
    if (active_q && step_q == 5'(STEP_COMPARE)) begin
      bad_spad_bounds_q <= act_words_q > PRODUCT_W'(act_left_q) ||
          wgt_words_q > PRODUCT_W'(wgt_left_q) || out_words_q > PRODUCT_W'(out_left_q) ||
          layer.out_c > quant_left_q || (layer.table_en && TABLE_WORDS > table_left_q);
      bad_xfer_bounds_q <= 1'b0;
      for (int t = 0; t < XFER_SLOTS; t++) begin
        // xfer_end holds the last byte plus one
        if (xfer_en[t] && xfer_end_q[t] > SPAD_END) bad_xfer_bounds_q <= 1'b1;
      end
    end
  end

  // FIRST FAILING RULE
  logic done_q;
  logic fail_q;
  sub_code_e sub_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
      sub_q  <= SUB_NONE;
    end else begin
      done_q <= active_q && step_q == 5'(STEP_PICK);
      if (active_q && step_q == 5'(STEP_PICK)) begin
        fail_q <= 1'b1;
        if (bad_reserved_q) sub_q <= SUB_RESERVED;
        else if (bad_type_q) sub_q <= SUB_LAYER_TYPE;
        else if (bad_precision_q) sub_q <= SUB_PRECISION;
        else if (bad_shape_q) sub_q <= SUB_SHAPE;
        else if (bad_kernel_q) sub_q <= SUB_KERNEL;
        else if (bad_out_shape_q) sub_q <= SUB_OUT_SHAPE;
        else if (bad_type_rule_q) sub_q <= SUB_TYPE_RULE;
        else if (bad_pool_q || bad_pool_buffer_q) sub_q <= SUB_POOL;
        else if (bad_option_q) sub_q <= SUB_OPTION;
        else if (bad_align_q) sub_q <= SUB_ALIGN;
        else if (bad_spad_bounds_q) sub_q <= SUB_SPAD_BOUNDS;
        else if (bad_xfer_q) sub_q <= SUB_XFER;
        else if (bad_xfer_bounds_q) sub_q <= SUB_XFER_BOUNDS;
        else if (bad_past_tail_q) sub_q <= SUB_PAST_TAIL;
        else begin
          fail_q <= 1'b0;
          sub_q  <= SUB_NONE;
        end
      end
    end
  end

  assign done = done_q;
  assign fail = fail_q;
  assign sub  = sub_q;

endmodule
