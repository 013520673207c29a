// Unit testbench of the command processor.
module tb_jnp_cmd;
  import jnp_pkg::*;

  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int MAX_LAYERS = 32;
  localparam int SPAD_END = 524_288;
  localparam longint POOL_BUFFER_ENTRIES = 640;

  typedef logic [DESC_WORDS-1:0][31:0] desc_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "cycle limit reached");
  end

  // DUT
  jnp_job_if job ();
  jnp_csr_if csr ();
  jnp_dma_if dma ();
  jnp_ctl_if ctl ();
  jnp_err_if err_dma ();
  jnp_err_if err_spad ();
  jnp_err_if err_acc ();

  jnp_cmd u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job.cmd),
      .csr     (csr.cmd),
      .dma     (dma.cmd),
      .ctl     (ctl.cmd),
      .err_dma (err_dma.dst),
      .err_spad(err_spad.dst),
      .err_acc (err_acc.dst)
  );

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // DESCRIPTOR FIELDS
  function automatic logic [31:0] field_mask(input int lsb, input int width);
    return 32'(((64'd1 << width) - 1) << lsb);
  endfunction

  function automatic longint field(input desc_t d, input int word, input int lsb, input int width);
    return longint'((d[word] & field_mask(lsb, width)) >> lsb);
  endfunction

  function automatic void put(inout desc_t d, input int word, input int lsb, input int width,
                              input longint value);
    d[word] = (d[word] & ~field_mask(lsb, width)) | (32'(value << lsb) & field_mask(lsb, width));
  endfunction

  // fields of words 0 to 15 and of the twelve words of a transfer
  function automatic logic [31:0] layer_fields(input int word);
    case (word)
      0: begin
        return field_mask(0, 4) | field_mask(4, 1) | field_mask(8, 2) | field_mask(10, 2) |
            field_mask(12, 2) | field_mask(16, 1) | field_mask(17, 1) | field_mask(18, 1);
      end
      1: begin
        return field_mask(0, 2) | field_mask(2, 2) | field_mask(4, 1) | field_mask(5, 1) |
            field_mask(6, 1) | field_mask(7, 1) | field_mask(8, 2) | field_mask(10, 2) |
            field_mask(12, 2);
      end
      2, 3, 5: return field_mask(0, 16) | field_mask(16, 16);
      4: begin
        return field_mask(0, 4) | field_mask(4, 4) | field_mask(8, 2) | field_mask(12, 4) |
            field_mask(16, 4) | field_mask(20, 4) | field_mask(24, 4);
      end
      6, 7, 8, 9, 10: return field_mask(0, 19);
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] xfer_fields(input int word);
    case (word)
      0: return field_mask(0, 1) | field_mask(1, 1);
      1, 6, 7, 8: return field_mask(0, 32);
      2: return field_mask(0, 8);
      3, 9, 10, 11: return field_mask(0, 19);
      default: return field_mask(0, 16) | field_mask(16, 16);
    endcase
  endfunction

  // REFERENCE VALIDATION
  function automatic longint words_per_group(input longint channels, input longint prec);
    longint elems;
    elems = 128 / (4 << prec);
    return (channels + elems - 1) / elems;
  endfunction

  // partial-window entries of a pooled layer, from the pooled width
  function automatic longint pool_entries(input longint pooled_w, input longint out_c,
                                          input longint size, input longint stride);
    longint slots;
    slots = stride == 2 ? (size == 3 ? 5 : 4) : (size == 3 ? 10 : 9);
    return slots * pooled_w * ((out_c + 15) / 16);
  endfunction

  // words of the region whose base is in the given word of the descriptor
  function automatic longint region_words(input desc_t d, input int base_word);
    longint typ, in_h, in_w, in_c, out_c, kh, kw, out_h, out_w, pool_size, pool_stride;
    typ = field(d, 0, 0, 4);
    in_h = field(d, 2, 0, 16);
    in_w = field(d, 2, 16, 16);
    in_c = field(d, 3, 0, 16);
    out_c = field(d, 3, 16, 16);
    kh = field(d, 4, 0, 4);
    kw = field(d, 4, 4, 4);
    out_h = field(d, 5, 0, 16);
    out_w = field(d, 5, 16, 16);
    pool_size = field(d, 1, 10, 2);
    pool_stride = field(d, 1, 12, 2);
    if (field(d, 1, 8, 2) != 0) begin
      out_h = (out_h - pool_size) / pool_stride + 1;
      out_w = (out_w - pool_size) / pool_stride + 1;
    end
    case (base_word)
      6: return in_h * in_w * words_per_group(in_c, field(d, 0, 8, 2));
      7: begin
        case (typ)
          1: return kh * kw * words_per_group(in_c, field(d, 0, 10, 2));
          3: return in_h * in_w * words_per_group(in_c, field(d, 0, 10, 2));
          default: return out_c * kh * kw * words_per_group(in_c, field(d, 0, 10, 2));
        endcase
      end
      8: return out_h * out_w * words_per_group(out_c, field(d, 0, 12, 2));
      9: return out_c;
      default: return 16;
    endcase
  endfunction

  function automatic int ref_sub(input desc_t d, input bit before_tail);
    longint typ, ap, wp, op, in_h, in_w, in_c, out_c, kh, kw, stride, pt, pb, pl, pr, out_h, out_w;
    longint pool_mode, pool_size, pool_stride, skip, order, table_en, pads, eh, ew;
    longint act_base, wgt_base, out_base, quant_base, table_base, act_words, wgt_words, out_words;
    bit pool_on;

    for (int w = 0; w < 16; w++) if ((d[w] & ~layer_fields(w)) != 0) return SUB_RESERVED;
    for (int t = 0; t < XFER_SLOTS; t++) begin
      bit enabled;
      enabled = d[XFER_WORD0+XFER_WORDS*t][0];
      for (int j = 0; j < XFER_WORDS; j++) begin
        if ((d[XFER_WORD0+XFER_WORDS*t+j] & ~(enabled ? xfer_fields(j) : 32'h0)) != 0) begin
          return SUB_RESERVED;
        end
      end
    end

    typ = field(d, 0, 0, 4);
    if (typ > 3) return SUB_LAYER_TYPE;

    ap = field(d, 0, 8, 2);
    wp = field(d, 0, 10, 2);
    op = field(d, 0, 12, 2);
    if (ap == 3 || wp == 3 || op == 3) return SUB_PRECISION;

    in_h  = field(d, 2, 0, 16);
    in_w  = field(d, 2, 16, 16);
    in_c  = field(d, 3, 0, 16);
    out_c = field(d, 3, 16, 16);
    out_h = field(d, 5, 0, 16);
    out_w = field(d, 5, 16, 16);
    if (in_h == 0 || in_w == 0 || in_c == 0 || out_c == 0 || out_h == 0 || out_w == 0) begin
      return SUB_SHAPE;
    end

    kh = field(d, 4, 0, 4);
    kw = field(d, 4, 4, 4);
    stride = field(d, 4, 8, 2);
    pt = field(d, 4, 12, 4);
    pb = field(d, 4, 16, 4);
    pl = field(d, 4, 20, 4);
    pr = field(d, 4, 24, 4);
    if (kh == 0 || kh > 7 || kw == 0 || kw > 7 || (stride != 1 && stride != 2) || pt >= kh ||
        pb >= kh || pl >= kw || pr >= kw) begin
      return SUB_KERNEL;
    end

    eh = in_h + pt + pb;
    ew = in_w + pl + pr;
    if (eh < kh || out_h != (eh - kh) / stride + 1) return SUB_OUT_SHAPE;
    if (ew < kw || out_w != (ew - kw) / stride + 1) return SUB_OUT_SHAPE;

    pool_mode = field(d, 1, 8, 2);
    pool_size = field(d, 1, 10, 2);
    pool_stride = field(d, 1, 12, 2);
    pool_on = pool_mode != 0;
    pads = pt + pb + pl + pr;
    if (typ == 1 && in_c != out_c) return SUB_TYPE_RULE;
    if (typ == 2 && (kh != 1 || kw != 1 || stride == 2 || pads != 0)) return SUB_TYPE_RULE;
    if (typ == 3 && (kh != 1 || kw != 1 || stride == 2 || pads != 0 || out_c != in_c ||
                     pool_on)) begin
      return SUB_TYPE_RULE;
    end

    if (pool_mode == 3) return SUB_POOL;
    if (pool_on && ((pool_size != 2 && pool_size != 3) || (pool_stride != 1 && pool_stride != 2) ||
                    out_h < pool_size || out_w < pool_size)) begin
      return SUB_POOL;
    end
    if (pool_on && pool_entries(
            (out_w - pool_size) / pool_stride + 1, out_c, pool_size, pool_stride
        ) > POOL_BUFFER_ENTRIES) begin
      return SUB_POOL;
    end

    skip  = field(d, 1, 0, 2);
    order = field(d, 1, 2, 2);
    if (skip == 3 || order == 3) return SUB_OPTION;

    table_en   = field(d, 1, 6, 1);
    act_base   = field(d, 6, 0, 19);
    wgt_base   = field(d, 7, 0, 19);
    out_base   = field(d, 8, 0, 19);
    quant_base = field(d, 9, 0, 19);
    table_base = field(d, 10, 0, 19);
    if (act_base % 16 != 0 || wgt_base % 16 != 0 || out_base % 16 != 0 || quant_base % 16 != 0 ||
        (table_en == 1 && table_base % 16 != 0)) begin
      return SUB_ALIGN;
    end

    act_words = region_words(d, 6);
    wgt_words = region_words(d, 7);
    out_words = region_words(d, 8);
    if (act_base + 16 * act_words > SPAD_END || wgt_base + 16 * wgt_words > SPAD_END ||
        out_base + 16 * out_words > SPAD_END || quant_base + 16 * out_c > SPAD_END ||
        (table_en == 1 && table_base + 16 * 16 > SPAD_END)) begin
      return SUB_SPAD_BOUNDS;
    end

    for (int t = 0; t < XFER_SLOTS; t++) begin
      int w;
      w = XFER_WORD0 + XFER_WORDS * t;
      if (d[w][0] && (field(
              d, w + 4, 0, 16
          ) == 0 || field(
              d, w + 4, 16, 16
          ) == 0 || field(
              d, w + 5, 0, 16
          ) == 0 || field(
              d, w + 5, 16, 16
          ) == 0)) begin
        return SUB_XFER;
      end
    end

    for (int t = 0; t < XFER_SLOTS; t++) begin
      int w;
      longint last_byte;
      w = XFER_WORD0 + XFER_WORDS * t;
      last_byte = field(d, w + 3, 0, 19) + (field(d, w + 4, 16, 16) - 1) * field(d, w + 9, 0, 19) +
          (field(d, w + 5, 0, 16) - 1) * field(d, w + 10, 0, 19) +
          (field(d, w + 5, 16, 16) - 1) * field(d, w + 11, 0, 19) + field(d, w + 4, 0, 16) - 1;
      if (d[w][0] && last_byte > SPAD_END - 1) return SUB_XFER_BOUNDS;
    end

    if (before_tail && !d[0][4]) return SUB_PAST_TAIL;
    return SUB_NONE;
  endfunction

  // expected decode
  function automatic layer_t ref_layer(input desc_t d, input logic [39:0] addr);
    layer_t l;
    l.layer_type = layer_type_e'(field(d, 0, 0, 4));
    l.last = d[0][4];
    l.act_prec = prec_e'(field(d, 0, 8, 2));
    l.wgt_prec = prec_e'(field(d, 0, 10, 2));
    l.out_prec = prec_e'(field(d, 0, 12, 2));
    l.fence_load_after_compute = d[0][16];
    l.fence_load_after_store = d[0][17];
    l.fence_compute_after_store = d[0][18];
    l.skip_mode = skip_mode_e'(field(d, 1, 0, 2));
    l.slice_order = slice_order_e'(field(d, 1, 2, 2));
    l.spec_en = d[1][4];
    l.relu_en = d[1][5];
    l.table_en = d[1][6];
    l.bias_en = d[1][7];
    l.pool_mode = pool_mode_e'(field(d, 1, 8, 2));
    l.pool_size = 2'(field(d, 1, 10, 2));
    l.pool_stride = 2'(field(d, 1, 12, 2));
    l.in_h = 16'(field(d, 2, 0, 16));
    l.in_w = 16'(field(d, 2, 16, 16));
    l.in_c = 16'(field(d, 3, 0, 16));
    l.out_c = 16'(field(d, 3, 16, 16));
    l.kernel_h = 4'(field(d, 4, 0, 4));
    l.kernel_w = 4'(field(d, 4, 4, 4));
    l.stride = 2'(field(d, 4, 8, 2));
    l.pad_top = 4'(field(d, 4, 12, 4));
    l.pad_bottom = 4'(field(d, 4, 16, 4));
    l.pad_left = 4'(field(d, 4, 20, 4));
    l.pad_right = 4'(field(d, 4, 24, 4));
    l.out_h = 16'(field(d, 5, 0, 16));
    l.out_w = 16'(field(d, 5, 16, 16));
    l.act_base = 19'(field(d, 6, 0, 19));
    l.wgt_base = 19'(field(d, 7, 0, 19));
    l.out_base = 19'(field(d, 8, 0, 19));
    l.quant_base = 19'(field(d, 9, 0, 19));
    l.table_base = 19'(field(d, 10, 0, 19));
    l.desc_addr = addr;
    return l;
  endfunction

  function automatic xfer_t ref_xfer(input desc_t d, input int t);
    xfer_t x;
    int w;
    w = XFER_WORD0 + XFER_WORDS * t;
    x.store = d[w][1];
    x.ext_addr = {8'(field(d, w + 2, 0, 8)), d[w+1]};
    x.spad_addr = 19'(field(d, w + 3, 0, 19));
    x.size0 = 16'(field(d, w + 4, 0, 16));
    x.count1 = 16'(field(d, w + 4, 16, 16));
    x.count2 = 16'(field(d, w + 5, 0, 16));
    x.count3 = 16'(field(d, w + 5, 16, 16));
    x.ext_stride1 = d[w+6];
    x.ext_stride2 = d[w+7];
    x.ext_stride3 = d[w+8];
    x.spad_stride1 = 19'(field(d, w + 9, 0, 19));
    x.spad_stride2 = 19'(field(d, w + 10, 0, 19));
    x.spad_stride3 = 19'(field(d, w + 11, 0, 19));
    return x;
  endfunction

  // DESCRIPTOR GENERATION
  int fence_percent = 25;
  int xfer_percent = 50;

  function automatic int pick(input int low, input int high);
    return $urandom_range(high, low);
  endfunction

  function automatic longint region_base(input longint words);
    return 16 * longint'(pick(0, int'((SPAD_END - 16 * words) / 16)));
  endfunction

  // A random layer that passes every rule. LAST is left clear.
  function automatic desc_t random_layer();
    desc_t d;
    longint typ, ap, wp, op, kh, kw, stride, pt, pb, pl, pr, in_h, in_w, in_c, out_c, out_h, out_w;
    longint pool_mode, pool_size, pool_stride, oh, ow, table_en;
    d   = '0;
    typ = pick(0, 3);
    ap  = pick(0, 2);
    wp  = pick(0, 2);
    op  = pick(0, 2);
    if (typ <= 1) begin
      kh = pick(1, 5);
      kw = pick(1, 5);
      stride = pick(1, 2);
      pt = pick(0, int'(kh) - 1);
      pb = pick(0, int'(kh) - 1);
      pl = pick(0, int'(kw) - 1);
      pr = pick(0, int'(kw) - 1);
    end else begin
      kh = 1;
      kw = 1;
      stride = 1;
      pt = 0;
      pb = 0;
      pl = 0;
      pr = 0;
    end
    in_h = pick(int'(kh), 14);
    in_w = pick(int'(kw), 14);
    in_c = pick(1, 70);
    out_c = (typ == 0 || typ == 2) ? pick(1, 70) : in_c;
    out_h = (in_h + pt + pb - kh) / stride + 1;
    out_w = (in_w + pl + pr - kw) / stride + 1;
    pool_mode = 0;
    pool_size = pick(0, 3);
    pool_stride = pick(0, 3);
    if (typ != 3 && pick(0, 2) == 0) begin
      pool_size   = pick(2, 3);
      pool_stride = pick(1, 2);
      if (out_h >= pool_size && out_w >= pool_size && pool_entries(
              (out_w - pool_size) / pool_stride + 1, out_c, pool_size, pool_stride
          ) <= POOL_BUFFER_ENTRIES) begin
        pool_mode = pick(1, 2);
      end
    end
    oh = pool_mode != 0 ? (out_h - pool_size) / pool_stride + 1 : out_h;
    ow = pool_mode != 0 ? (out_w - pool_size) / pool_stride + 1 : out_w;
    table_en = pick(0, 1);

    put(d, 0, 0, 4, typ);
    put(d, 0, 8, 2, ap);
    put(d, 0, 10, 2, wp);
    put(d, 0, 12, 2, op);
    put(d, 0, 16, 1, pick(0, 99) < fence_percent);
    put(d, 0, 17, 1, pick(0, 99) < fence_percent);
    put(d, 0, 18, 1, pick(0, 99) < fence_percent);
    put(d, 1, 0, 2, pick(0, 2));
    put(d, 1, 2, 2, pick(0, 2));
    put(d, 1, 4, 4, pick(0, 15));
    put(d, 1, 8, 2, pool_mode);
    put(d, 1, 10, 2, pool_size);
    put(d, 1, 12, 2, pool_stride);
    put(d, 2, 0, 16, in_h);
    put(d, 2, 16, 16, in_w);
    put(d, 3, 0, 16, in_c);
    put(d, 3, 16, 16, out_c);
    put(d, 4, 0, 4, kh);
    put(d, 4, 4, 4, kw);
    put(d, 4, 8, 2, stride);
    put(d, 4, 12, 4, pt);
    put(d, 4, 16, 4, pb);
    put(d, 4, 20, 4, pl);
    put(d, 4, 24, 4, pr);
    put(d, 5, 0, 16, out_h);
    put(d, 5, 16, 16, out_w);
    put(d, 6, 0, 19, region_base(in_h * in_w * words_per_group(in_c, ap)));
    case (typ)
      1: put(d, 7, 0, 19, region_base(kh * kw * words_per_group(in_c, wp)));
      3: put(d, 7, 0, 19, region_base(in_h * in_w * words_per_group(in_c, wp)));
      default: put(d, 7, 0, 19, region_base(out_c * kh * kw * words_per_group(in_c, wp)));
    endcase
    put(d, 8, 0, 19, region_base(oh * ow * words_per_group(out_c, op)));
    put(d, 9, 0, 19, region_base(out_c));
    put(d, 10, 0, 19, table_en ? region_base(16) : longint'(pick(0, SPAD_END - 1)));
    put(d, 1, 6, 1, table_en);

    for (int t = 0; t < XFER_SLOTS; t++) begin
      int w;
      longint size0, c1, c2, c3, s1, s2, s3, span;
      w = XFER_WORD0 + XFER_WORDS * t;
      if (pick(0, 99) >= xfer_percent) continue;
      size0 = pick(1, 300);
      c1 = pick(1, 4);
      c2 = pick(1, 3);
      c3 = pick(1, 2);
      s1 = pick(0, 5000);
      s2 = pick(0, 20000);
      s3 = pick(0, 70000);
      span = (c1 - 1) * s1 + (c2 - 1) * s2 + (c3 - 1) * s3 + size0;
      put(d, w, 0, 1, 1);
      put(d, w, 1, 1, pick(0, 1));
      put(d, w + 1, 0, 32, $urandom());
      put(d, w + 2, 0, 8, pick(0, 255));
      put(d, w + 3, 0, 19, pick(0, int'(SPAD_END - span)));
      put(d, w + 4, 0, 16, size0);
      put(d, w + 4, 16, 16, c1);
      put(d, w + 5, 0, 16, c2);
      put(d, w + 5, 16, 16, c3);
      put(d, w + 6, 0, 32, $urandom());
      put(d, w + 7, 0, 32, $urandom());
      put(d, w + 8, 0, 32, $urandom());
      put(d, w + 9, 0, 19, s1);
      put(d, w + 10, 0, 19, s2);
      put(d, w + 11, 0, 19, s3);
    end
    return d;
  endfunction

  // recompute OUT_H and OUT_W after a change of kernel, stride or padding
  function automatic void fix_out_shape(inout desc_t d);
    longint eh, ew;
    eh = field(d, 2, 0, 16) + field(d, 4, 12, 4) + field(d, 4, 16, 4);
    ew = field(d, 2, 16, 16) + field(d, 4, 20, 4) + field(d, 4, 24, 4);
    if (eh >= field(d, 4, 0, 4)) put(d, 5, 0, 16, (eh - field(d, 4, 0, 4)) / field(d, 4, 8, 2) + 1);
    if (ew >= field(d, 4, 4, 4))
      put(d, 5, 16, 16, (ew - field(d, 4, 4, 4)) / field(d, 4, 8, 2) + 1);
  endfunction

  // Breaks a valid layer so that the rule with the given sub-code fails. Earlier rules may fail
  // instead, and the reference decides what is expected.
  function automatic desc_t break_rule(input desc_t d, input int sub);
    int w;
    int t;
    case (sub)
      SUB_RESERVED: begin
        case (pick(
            0, 4
        ))
          0: begin
            w = pick(0, 15);
            while (layer_fields(w) == 32'hFFFF_FFFF) w = pick(0, 15);
            do t = pick(0, 31); while (layer_fields(w) [t]);
            d[w][t] = 1'b1;
          end
          1: d[pick(11, 15)][pick(0, 31)] = 1'b1;
          2: begin
            t = pick(0, 3);
            w = pick(0, 11);
            if (xfer_fields(w) != 32'hFFFF_FFFF) begin
              int b;
              do b = pick(0, 31); while (xfer_fields(w) [b]);
              d[XFER_WORD0+XFER_WORDS*t][0]   = 1'b1;
              d[XFER_WORD0+XFER_WORDS*t+w][b] = 1'b1;
            end else begin
              d[XFER_WORD0+XFER_WORDS*t][0] = 1'b0;
              d[XFER_WORD0+XFER_WORDS*t+w][pick(0, 31)] = 1'b1;
            end
          end
          default: begin
            t = pick(0, 3);
            for (int j = 0; j < XFER_WORDS; j++) d[XFER_WORD0+XFER_WORDS*t+j] = '0;
            d[XFER_WORD0+XFER_WORDS*t+pick(1, 11)][pick(0, 18)] = 1'b1;
          end
        endcase
      end
      SUB_LAYER_TYPE: put(d, 0, 0, 4, pick(4, 15));
      SUB_PRECISION: put(d, 0, 8 + 2 * pick(0, 2), 2, 3);
      SUB_SHAPE: begin
        case (pick(
            0, 5
        ))
          0: put(d, 2, 0, 16, 0);
          1: put(d, 2, 16, 16, 0);
          2: put(d, 3, 0, 16, 0);
          3: put(d, 3, 16, 16, 0);
          4: put(d, 5, 0, 16, 0);
          default: put(d, 5, 16, 16, 0);
        endcase
      end
      SUB_KERNEL: begin
        case (pick(
            0, 4
        ))
          0: put(d, 4, 0, 4, pick(0, 1) ? 0 : pick(8, 15));
          1: put(d, 4, 4, 4, pick(0, 1) ? 0 : pick(8, 15));
          2: put(d, 4, 8, 2, pick(0, 1) ? 0 : 3);
          3: put(d, 4, 12, 4, field(d, 4, 0, 4) + pick(0, 2));
          default: put(d, 4, 24, 4, field(d, 4, 4, 4) + pick(0, 2));
        endcase
      end
      SUB_OUT_SHAPE: begin
        case (pick(
            0, 2
        ))
          0: put(d, 5, 0, 16, field(d, 5, 0, 16) + pick(1, 3));
          1: put(d, 5, 16, 16, field(d, 5, 16, 16) - 1);
          default: begin
            put(d, 0, 0, 4, 0);
            put(d, 4, 0, 4, 5);
            put(d, 4, 12, 4, 0);
            put(d, 4, 16, 4, 0);
            put(d, 2, 0, 16, pick(1, 4));
          end
        endcase
      end
      SUB_TYPE_RULE: begin
        case (pick(
            0, 3
        ))
          0: begin
            put(d, 0, 0, 4, 1);
            put(d, 3, 16, 16, field(d, 3, 0, 16) + 1);
          end
          1: begin
            put(d, 0, 0, 4, 2);
            put(d, 4, 0, 4, pick(2, 3));
            put(d, 4, 12, 4, 0);
            put(d, 4, 16, 4, 0);
            put(d, 2, 0, 16, 5);
            fix_out_shape(d);
            put(d, 1, 8, 2, 0);
          end
          2: begin
            put(d, 0, 0, 4, 3);
            put(d, 4, 0, 8, 8'h11);
            put(d, 4, 8, 2, 1);
            put(d, 4, 12, 16, 0);
            put(d, 3, 16, 16, field(d, 3, 0, 16));
            fix_out_shape(d);
            put(d, 1, 8, 6, 6'b01_10_01);
          end
          default: begin
            put(d, 0, 0, 4, 3);
            put(d, 4, 0, 8, 8'h11);
            put(d, 4, 8, 2, 2);
            put(d, 4, 12, 16, 0);
            fix_out_shape(d);
          end
        endcase
      end
      SUB_POOL: begin
        case (pick(
            0, 4
        ))
          0: put(d, 1, 8, 2, 3);
          4: begin
            // shape allows pooling, but the partial windows overflow the buffer
            put(d, 0, 0, 4, 0);
            put(d, 4, 0, 16, 16'h0111);
            put(d, 4, 16, 12, 0);
            put(d, 2, 0, 16, 4);
            put(d, 2, 16, 16, 600);
            fix_out_shape(d);
            put(d, 1, 8, 6, {2'd1, 2'd2, 2'd1});
          end
          1: put(d, 1, 8, 6, {2'(pick(1, 2)), 2'(pick(0, 1)), 2'(pick(1, 2))});
          2: put(d, 1, 8, 6, {2'(pick(0, 1) ? 0 : 3), 2'(pick(2, 3)), 2'(pick(1, 2))});
          default: begin
            put(d, 0, 0, 4, 0);
            put(d, 4, 0, 16, 16'h0111);
            put(d, 4, 16, 12, 0);
            put(d, 2, 0, 16, 1);
            fix_out_shape(d);
            put(d, 1, 8, 6, {2'd1, 2'd2, 2'd2});
          end
        endcase
      end
      SUB_OPTION: put(d, 1, pick(0, 1) * 2, 2, 3);
      SUB_ALIGN: begin
        w = pick(6, 10);
        if (w == 10) put(d, 1, 6, 1, 1);
        put(d, w, 0, 4, pick(1, 15));
      end
      SUB_SPAD_BOUNDS: begin
        if (pick(0, 2) == 0) begin
          put(d, 0, 0, 4, 0);
          put(d, 4, 0, 28, 28'h0000111);
          if (pick(0, 1)) begin
            put(d, 2, 0, 16, 1 << pick(10, 15));
            put(d, 2, 16, 16, 1 << pick(10, 15));
          end else begin
            put(d, 2, 0, 16, pick(200, 65535));
            put(d, 2, 16, 16, pick(1, 65535));
          end
          put(d, 3, 0, 16, pick(1, 65535));
          put(d, 1, 8, 2, 0);
          fix_out_shape(d);
          for (int base = 6; base <= 9; base++) put(d, base, 0, 19, 0);
        end else begin
          w = pick(6, 10);
          if (w == 10) put(d, 1, 6, 1, 1);
          put(d, w, 0, 19, SPAD_END - 16 * pick(1, 4));
        end
      end
      SUB_XFER: begin
        t = pick(0, 3);
        w = XFER_WORD0 + XFER_WORDS * t;
        if (!d[w][0]) begin
          d[w][0] = 1'b1;
          put(d, w + 4, 0, 32, 32'h0001_0010);
          put(d, w + 5, 0, 32, 32'h0001_0001);
        end
        put(d, w + 4 + pick(0, 1), pick(0, 1) * 16, 16, 0);
      end
      SUB_XFER_BOUNDS: begin
        t = pick(0, 3);
        w = XFER_WORD0 + XFER_WORDS * t;
        d[w][0] = 1'b1;
        put(d, w + 3, 0, 19, SPAD_END - pick(1, 64));
        put(d, w + 4, 0, 32, {16'(pick(1, 3)), 16'(pick(64, 200))});
        put(d, w + 5, 0, 32, 32'h0001_0001);
        put(d, w + 9, 0, 19, pick(0, 8));
      end
      default: ;
    endcase
    return d;
  endfunction

  // STIMULUS KNOBS
  int desc_ready_percent = 70;
  int xfer_ready_percent = 70;
  int desc_latency_min = 1;
  int desc_latency_max = 20;
  int xfer_latency_max = 30;
  int compute_latency_max = 40;
  int flush_drop_max = 8;
  int idle_lag_max = 3;
  bit hold_vpu_busy = 1'b0;
  int compute_override[int];  // latency by layer index of the job

  // JOB RECORD
  logic [39:0] ring_base;
  int ring_size;
  int walk_length;  // descriptors of the job
  int walk_room;  // entries from the head to the one before the tail, which may all be fetched
  int walk_head;
  logic [39:0] walk_addr[MAX_LAYERS];
  desc_t walk_desc[MAX_LAYERS];
  int load_slots[MAX_LAYERS][$];
  int store_slots[MAX_LAYERS][$];
  int fetched;
  int load_layer;
  int load_index;
  int store_layer;
  int store_index;
  int compute_layer;
  int loads_done[MAX_LAYERS];
  int stores_done[MAX_LAYERS];
  bit compute_done[MAX_LAYERS];
  longint finish_cycle[MAX_LAYERS];
  longint last_finish;
  int in_flight_max;
  int overlap_load_compute;
  int overlap_store_compute;
  logic [3:0] outstanding_tags[$];
  bit job_active = 1'b0;

  desc_t ring_mem[longint];

  function automatic bit finished(input int n);
    return compute_done[n] && stores_done[n] == store_slots[n].size();
  endfunction

  function automatic void note_finish(input int n);
    if (finished(n) && finish_cycle[n] < 0) begin
      finish_cycle[n] = cycle;
      last_finish = cycle;
    end
  endfunction

  function automatic int finished_count();
    int count;
    count = 0;
    for (int n = 0; n < walk_length; n++) if (finished(n)) count++;
    return count;
  endfunction

  // MONITORS
  // Entries are fetched in ring order and ahead of the job, up to the one before the tail. Three
  // layers in their phases, one in validation and four fetched ahead make eight.
  localparam int FETCH_AHEAD = 8;

  function automatic void on_fetch(input logic [39:0] addr);
    logic [39:0] expected;
    expected = entry_addr((walk_head + fetched) % ring_size);
    check(job_active, $sformatf("descriptor fetch at 0x%0h outside a job", addr));
    check(fetched < walk_room, $sformatf("descriptor fetch at 0x%0h at or past the tail", addr));
    check(addr == expected, $sformatf("fetch %0d at 0x%0h, expected 0x%0h", fetched, addr, expected
          ));
    fetched++;
    if (fetched - finished_count() > in_flight_max) in_flight_max = fetched - finished_count();
    check(fetched - finished_count() <= FETCH_AHEAD, "more than eight descriptors in flight");
  endfunction

  function automatic void on_xfer(input xfer_t x, input logic [3:0] tag, output int layer,
                                  output int slot);
    layer = -1;
    slot  = 0;
    foreach (outstanding_tags[i]) begin
      check(outstanding_tags[i] != tag, $sformatf("tag %0h reused while outstanding", tag));
    end
    outstanding_tags.push_back(tag);
    if (!x.store) begin
      while (load_layer < walk_length && load_index == load_slots[load_layer].size()) begin
        load_layer++;
        load_index = 0;
      end
      if (load_layer >= walk_length) begin
        check(0, "load with no layer left");
        return;
      end
      layer = load_layer;
      slot  = load_slots[layer][load_index];
      check(layer < fetched, "load before its descriptor was fetched");
      check(x == ref_xfer(walk_desc[layer], slot), $sformatf(
            "load of layer %0d slot %0d", layer, slot));
      if (load_index == 0) begin
        for (int m = 0; m < layer; m++) begin
          check(loads_done[m] == load_slots[m].size(), $sformatf(
                "load of layer %0d before the loads of layer %0d finished", layer, m));
          if (walk_desc[layer][0][16]) begin
            check(compute_done[m], $sformatf("FENCE_LOAD_AFTER_COMPUTE of layer %0d", layer));
          end
          if (walk_desc[layer][0][17]) begin
            check(finished(m), $sformatf("FENCE_LOAD_AFTER_STORE of layer %0d", layer));
          end
        end
        if (layer > 0 && compute_layer == layer && !compute_done[layer-1]) overlap_load_compute++;
      end
      load_index++;
    end else begin
      while (store_layer < walk_length && store_index == store_slots[store_layer].size()) begin
        store_layer++;
        store_index = 0;
      end
      if (store_layer >= walk_length) begin
        check(0, "store with no layer left");
        return;
      end
      layer = store_layer;
      slot  = store_slots[layer][store_index];
      check(x == ref_xfer(walk_desc[layer], slot), $sformatf(
            "store of layer %0d slot %0d", layer, slot));
      check(compute_done[layer], $sformatf("store of layer %0d before its compute", layer));
      for (int m = 0; m < layer; m++) begin
        check(stores_done[m] == store_slots[m].size(), $sformatf(
              "store of layer %0d before the stores of layer %0d", layer, m));
      end
      if (compute_layer > layer + 1 && !compute_done[compute_layer-1]) overlap_store_compute++;
      store_index++;
    end
  endfunction

  function automatic void on_xfer_done(input int layer, input bit store, input logic [3:0] tag);
    foreach (outstanding_tags[i]) begin
      if (outstanding_tags[i] == tag) begin
        outstanding_tags.delete(i);
        break;
      end
    end
    if (layer < 0) return;
    if (store) stores_done[layer]++;
    else loads_done[layer]++;
    note_finish(layer);
  endfunction

  function automatic int on_compute_start(input layer_t cfg);
    int n;
    n = compute_layer;
    check(n < walk_length, "compute with no layer left");
    if (n >= walk_length) return -1;
    check(cfg == ref_layer(walk_desc[n], walk_addr[n]), $sformatf("cfg of layer %0d", n));
    check(loads_done[n] == load_slots[n].size(), $sformatf(
          "compute of layer %0d before its loads", n));
    if (n > 0)
      check(compute_done[n-1], $sformatf("compute of layer %0d overlaps layer %0d", n, n - 1));
    if (walk_desc[n][0][18]) begin
      for (int m = 0; m < n; m++) begin
        check(finished(m), $sformatf("FENCE_COMPUTE_AFTER_STORE of layer %0d", n));
      end
    end
    compute_layer++;
    return n;
  endfunction

  function automatic void on_compute_done(input int n);
    if (n < 0) return;
    compute_done[n] = 1'b1;
    note_finish(n);
  endfunction

  // DMA STUB
  typedef struct {
    logic [39:0] addr;
    longint      due;
    int          error_beat;  // -1 for none
  } fetch_t;

  typedef struct {
    int         layer;
    bit         store;
    logic [3:0] tag;
    longint     due;
  } transfer_t;

  fetch_t fetch_queue[$];
  transfer_t load_queue[$];
  transfer_t store_queue[$];
  int beat_index = 0;
  longint flush_drop = -1;
  int past_last_latency = 0;  // fixed latency of fetches past the walk, 0 for random
  int landed;  // fetches of the job whose last beat was driven
  longint walk_landed_at;  // cycle the last beat of the walk's final entry reached the port
  int fetch_after_walk_max = -1;  // handshakes
  longint last_first_beat_at;  // cycle the first beat of a LAST entry reached the port
  int offer_after_beat_max = -1;  // new offers after it
  bit desc_valid_seen = 1'b0;
  logic [39:0] error_fetch_addr = '1;
  int error_fetch_beat = 0;

  function automatic bit chance(input int percent);
    return pick(0, 99) < percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dma.desc_ready <= 1'b0;
      dma.desc_beat_valid <= 1'b0;
      dma.desc_beat <= '0;
      dma.desc_beat_last <= 1'b0;
      dma.desc_beat_error <= 1'b0;
      dma.xfer_ready <= 1'b0;
      dma.xfer_done <= 1'b0;
      dma.xfer_done_tag <= '0;
      dma.idle <= 1'b1;
      err_dma.valid <= 1'b0;
      fetch_queue.delete();
      load_queue.delete();
      store_queue.delete();
      beat_index = 0;
      flush_drop = -1;
    end else begin

      // descriptor requests and beats
      if (dma.desc_valid && dma.desc_ready) begin
        fetch_t f;
        f.addr = dma.desc_addr;
        f.due  = cycle + pick(desc_latency_min, desc_latency_max);
        if (fetched >= walk_length && past_last_latency > 0) f.due = cycle + past_last_latency;
        if (walk_landed_at >= 0 && cycle - walk_landed_at > fetch_after_walk_max) begin
          fetch_after_walk_max = int'(cycle - walk_landed_at);
        end
        f.error_beat = dma.desc_addr == error_fetch_addr ? error_fetch_beat : -1;
        fetch_queue.push_back(f);
        on_fetch(dma.desc_addr);
      end
      if (dma.desc_valid && !desc_valid_seen && last_first_beat_at >= 0) begin
        if (cycle - last_first_beat_at > offer_after_beat_max) begin
          offer_after_beat_max = int'(cycle - last_first_beat_at);
        end
      end
      desc_valid_seen = dma.desc_valid && !dma.desc_ready;
      dma.desc_ready <= chance(desc_ready_percent);
      dma.desc_beat_valid <= 1'b0;
      dma.desc_beat_error <= 1'b0;
      dma.desc_beat_last <= 1'b0;
      if (fetch_queue.size() > 0 && fetch_queue[0].due <= cycle && chance(80)) begin
        desc_t d;
        d = ring_mem.exists(fetch_queue[0].addr) ? ring_mem[fetch_queue[0].addr] : '1;
        if (beat_index == 0 && landed == walk_length - 1 && walk_desc[walk_length-1][0][4] &&
            error_fetch_addr != walk_addr[walk_length-1]) begin
          last_first_beat_at = cycle + 1;
        end
        dma.desc_beat_valid <= 1'b1;
        dma.desc_beat <= d[beat_index*8+:8];
        dma.desc_beat_last <= beat_index == DESC_BEATS - 1;
        if (fetch_queue[0].error_beat >= 0 && beat_index >= fetch_queue[0].error_beat) begin
          dma.desc_beat_error <= 1'b1;
        end
        if (beat_index == DESC_BEATS - 1) begin
          beat_index = 0;
          void'(fetch_queue.pop_front());
          landed++;
          if (landed == walk_length && walk_desc[walk_length-1][0][4] &&
              error_fetch_addr != walk_addr[walk_length-1]) begin
            walk_landed_at = cycle + 1;
          end
        end else begin
          beat_index++;
        end
      end

      // transfers, loads in order among loads and stores among stores
      if (dma.xfer_valid && dma.xfer_ready) begin
        transfer_t x;
        int layer;
        int slot;
        x.store = dma.xfer.store;
        x.tag   = dma.xfer_tag;
        x.due   = cycle + pick(1, xfer_latency_max);
        on_xfer(dma.xfer, dma.xfer_tag, layer, slot);
        x.layer = layer;
        if (x.store) store_queue.push_back(x);
        else load_queue.push_back(x);
      end
      dma.xfer_ready <= chance(xfer_ready_percent);
      dma.xfer_done  <= 1'b0;
      if (!dma.flush) begin
        bit load_due;
        bit store_due;
        load_due  = load_queue.size() > 0 && load_queue[0].due <= cycle;
        store_due = store_queue.size() > 0 && store_queue[0].due <= cycle;
        if (load_due && (!store_due || chance(50))) begin
          dma.xfer_done <= 1'b1;
          dma.xfer_done_tag <= load_queue[0].tag;
          on_xfer_done(load_queue[0].layer, 1'b0, load_queue[0].tag);
          void'(load_queue.pop_front());
        end else if (store_due) begin
          dma.xfer_done <= 1'b1;
          dma.xfer_done_tag <= store_queue[0].tag;
          on_xfer_done(store_queue[0].layer, 1'b1, store_queue[0].tag);
          void'(store_queue.pop_front());
        end
      end

      // drain: outstanding work is dropped a few cycles into the flush
      if (dma.flush && flush_drop < 0) flush_drop = cycle + pick(0, flush_drop_max);
      if (flush_drop >= 0 && cycle >= flush_drop) begin
        if (beat_index == 0) fetch_queue.delete();
        load_queue.delete();
        store_queue.delete();
        outstanding_tags.delete();
        if (!dma.flush) flush_drop = -1;
      end
      dma.idle <= fetch_queue.size() == 0 && load_queue.size() == 0 && store_queue.size() == 0;
    end
  end

  // COMPUTE STUB
  bit computing = 1'b0;
  int compute_left = 0;
  int computing_layer = -1;
  int unit_lag[6];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.done <= 1'b0;
      computing = 1'b0;
      foreach (unit_lag[u]) unit_lag[u] = 0;
    end else begin
      ctl.done <= 1'b0;
      if (ctl.start) begin
        check(!computing, "compute start while a layer computes");
        computing_layer = on_compute_start(ctl.cfg);
        computing = 1'b1;
        compute_left = compute_override.exists(computing_layer) ?
            compute_override[computing_layer] : pick(1, compute_latency_max);
        foreach (unit_lag[u]) unit_lag[u] = pick(0, idle_lag_max);
      end else if (computing && ctl.flush) begin
        if (chance(30)) computing = 1'b0;
      end else if (computing) begin
        if (compute_left <= 1) begin
          ctl.done <= 1'b1;
          computing = 1'b0;
          on_compute_done(computing_layer);
        end else begin
          compute_left--;
        end
      end
      if (!computing) begin
        foreach (unit_lag[u]) if (unit_lag[u] > 0) unit_lag[u]--;
      end
      ctl.seq_idle <= !computing && unit_lag[0] == 0;
      ctl.monitor_idle <= !computing && unit_lag[1] == 0;
      ctl.dist_idle <= !computing && unit_lag[2] == 0;
      ctl.pe_idle <= !computing && unit_lag[3] == 0;
      ctl.acc_idle <= !computing && unit_lag[4] == 0;
      ctl.vpu_idle <= !computing && unit_lag[5] == 0 && !hold_vpu_busy;
    end
  end

  // WATCHDOG RESTART
  // cycles from the last store's done at the port to the first cycle the count reads 0
  longint store_done_at = -1;
  bit restart_due = 1'b0;
  int restart_after_max = -1;

  always @(posedge clk) begin
    if (!rst_n || job.start) begin
      store_done_at = -1;
      restart_due   = 1'b0;
    end else begin
      if (restart_due) begin
        check(u_dut.watchdog_count_q == '0, "watchdog count not restarted after a layer finished");
        restart_due = 1'b0;
      end
      if (dma.xfer_done && dma.xfer_done_tag[2]) store_done_at = cycle;
      if (u_dut.layer_finished && store_done_at >= 0) begin
        if (int'(cycle + 1 - store_done_at) > restart_after_max) begin
          restart_after_max = int'(cycle + 1 - store_done_at);
        end
        store_done_at = -1;
        restart_due   = 1'b1;
      end
    end
  end

  // ERROR INJECTION
  typedef enum {
    INJECT_DMA,
    INJECT_SPAD,
    INJECT_ACC,
    INJECT_ABORT
  } inject_e;

  typedef struct {
    int          delay;   // cycles after the start
    inject_e     source;
    err_code_e   code;
    logic [39:0] addr;
    int          extra;   // further detections counted with the report
  } inject_t;

  typedef logic [39:0] addr_queue_t[$];

  typedef struct {
    longint      at;
    inject_e     source;
    err_code_e   code;
    logic [39:0] addr;
    int          extra;
    addr_queue_t oldest;  // acceptable addresses of the oldest unfinished descriptor
  } injected_t;

  injected_t injected[$];
  longint last_set_at[4];

  // oldest unfinished descriptor, allowing for a layer that finished in the last few cycles, or
  // the entry after the walk once every layer has finished
  function automatic addr_queue_t oldest_candidates();
    addr_queue_t candidates;
    for (int n = 0; n < walk_length; n++) begin
      if (!finished(n) || cycle - finish_cycle[n] <= 3) candidates.push_back(walk_addr[n]);
      if (!finished(n)) return candidates;
    end
    candidates.push_back(entry_addr((walk_head + walk_length) % ring_size));
    return candidates;
  endfunction

  task automatic inject(input inject_t item);
    injected_t record;
    repeat (item.delay) @(posedge clk);
    if (!job_active || job.done) return;
    // a value driven now is seen in the cycle after the one just sampled
    record.at = cycle + 1;
    record.source = item.source;
    record.code = item.code;
    record.addr = item.addr;
    record.extra = item.extra;
    record.oldest = oldest_candidates();
    injected.push_back(record);
    last_set_at[item.source] = record.at;
    case (item.source)
      INJECT_DMA: begin
        err_dma.valid <= 1'b1;
        err_dma.code  <= item.code;
        err_dma.addr  <= item.addr;
        err_dma.extra <= 4'(item.extra);
      end
      INJECT_SPAD: begin
        err_spad.valid <= 1'b1;
        err_spad.code  <= item.code;
        err_spad.addr  <= item.addr;
        err_spad.extra <= 4'(item.extra);
      end
      INJECT_ACC: begin
        err_acc.valid <= 1'b1;
        err_acc.code  <= item.code;
        err_acc.addr  <= item.addr;
        err_acc.extra <= 4'(item.extra);
      end
      default: job.abort <= 1'b1;
    endcase
    // Clear on the falling edge after the report was taken. A clear on the rising edge raced the
    // next report's set on the same port, and Verilator let the clear win.
    @(posedge clk);
    @(negedge clk);

    // a report on the same port in the next cycle keeps it asserted
    if (last_set_at[item.source] != record.at) return;
    case (item.source)
      INJECT_DMA: begin
        err_dma.valid <= 1'b0;
        err_dma.extra <= '0;
      end
      INJECT_SPAD: begin
        err_spad.valid <= 1'b0;
        err_spad.extra <= '0;
      end
      INJECT_ACC: begin
        err_acc.valid <= 1'b0;
        err_acc.extra <= '0;
      end
      INJECT_ABORT: job.abort <= 1'b0;
      default: ;
    endcase
  endtask

  // JOB RUNNER
  typedef struct {
    bit          failed;
    err_code_e   code;
    int          sub;
    logic [39:0] addr;
    int          later;
    int          new_head;
    longint      started_at;
    longint      done_at;
    longint      flush_at;
  } outcome_t;

  int job_count = 0;
  int sub_seen[16];
  int code_seen[16];
  longint flush_rose;

  always @(posedge clk) if (rst_n && $rose(dma.flush)) flush_rose = cycle;

  function automatic longint entry_addr(input int entry);
    return ring_base + 40'(256 * entry);
  endfunction

  // Runs one job from head to tail and returns what the block reported.
  task automatic run_job(input int head, input int tail, input inject_t injects[$],
                         output outcome_t got);
    int entry;
    longint timeout;

    // expected walk
    walk_length = 0;
    walk_head = head;
    walk_room = (tail - head + ring_size) % ring_size;
    entry = head;
    forever begin
      int next;
      next = (entry + 1) % ring_size;
      walk_addr[walk_length] = entry_addr(entry);
      walk_desc[walk_length] = ring_mem[entry_addr(entry)];
      load_slots[walk_length].delete();
      store_slots[walk_length].delete();
      for (int t = 0; t < XFER_SLOTS; t++) begin
        if (walk_desc[walk_length][XFER_WORD0+XFER_WORDS*t][0]) begin
          if (walk_desc[walk_length][XFER_WORD0+XFER_WORDS*t][1])
            store_slots[walk_length].push_back(t);
          else load_slots[walk_length].push_back(t);
        end
      end
      walk_length++;
      if (ref_sub(walk_desc[walk_length-1], next == tail) != SUB_NONE) break;
      if (walk_desc[walk_length-1][0][4]) break;
      entry = next;
    end

    fetched = 0;
    landed = 0;
    walk_landed_at = -1;
    last_first_beat_at = -1;
    load_layer = 0;
    load_index = 0;
    store_layer = 0;
    store_index = 0;
    compute_layer = 0;
    for (int n = 0; n < MAX_LAYERS; n++) begin
      loads_done[n]   = 0;
      stores_done[n]  = 0;
      compute_done[n] = 1'b0;
      finish_cycle[n] = -1;
    end
    outstanding_tags.delete();
    injected.delete();

    // start
    @(posedge clk);
    job.start <= 1'b1;
    job.ring_base <= ring_base;
    job.ring_size <= 16'(ring_size);
    job.ring_head <= 16'(head);
    job.ring_tail <= 16'(tail);
    job_active = 1'b1;
    last_finish = cycle;
    got.started_at = cycle;
    flush_rose = -1;
    foreach (injects[i]) begin
      automatic inject_t item = injects[i];
      fork
        inject(item);
      join_none
    end
    @(posedge clk);
    job.start <= 1'b0;
    job.ring_base <= '1;
    job.ring_size <= '1;
    job.ring_head <= '1;
    job.ring_tail <= '1;

    // end
    timeout = cycle + 200_000;
    do @(posedge clk); while (!job.done && cycle < timeout);
    if (!job.done) $fatal(1, "job %0d did not end", job_count);
    got.failed = job.failed;
    got.code = job.err_code;
    got.sub = job.err_sub;
    got.addr = job.err_addr;
    got.later = job.err_later;
    got.new_head = job.new_head;
    got.done_at = cycle;
    got.flush_at = flush_rose;
    job_active = 1'b0;
    code_seen[got.code]++;
    if (got.code == ERR_DESC_INVALID) sub_seen[got.sub]++;
    disable fork;
    err_dma.valid <= 1'b0;
    err_spad.valid <= 1'b0;
    err_acc.valid <= 1'b0;
    job.abort <= 1'b0;
    job_count++;

    // every unit is idle at a failed end
    if (got.failed) begin
      check(ctl.seq_idle && ctl.vpu_idle && dma.idle, "units busy at the end of a failed job");
      check(flush_rose >= 0, "failed job without flush");
    end
    @(posedge clk);
    check(!job.busy, "busy after done");
  endtask

  // Checks the outcome of a job whose only errors are the injected ones and its descriptors.
  task automatic check_outcome(input int head, input int tail, input outcome_t got,
                               input string name);
    int first;
    int later;
    int exp_sub;
    exp_sub = ref_sub(walk_desc[walk_length-1], ((head + walk_length) % ring_size) == tail);

    // injections that happened while the job ran
    first   = -1;
    later   = 0;
    foreach (injected[i]) begin
      if (injected[i].at >= got.done_at) continue;
      if (injected[i].source != INJECT_ABORT) later += injected[i].extra;
      if (first < 0) begin
        first = i;
      end else if (injected[i].source != INJECT_ABORT) begin
        if (injected[i].at == injected[first].at && injected[first].source == INJECT_ABORT) begin
          first = i;
        end else begin
          later++;
        end
      end
    end

    // an abort in the cycle the job succeeds is dropped
    if (first >= 0 && injected[first].source == INJECT_ABORT && !got.failed &&
        got.done_at - injected[first].at <= 1) begin
      first = -1;
    end

    if (first >= 0) begin
      bit matched;
      matched = 0;
      check(got.failed, $sformatf("%s: error injected but the job succeeded", name));
      foreach (injected[i]) begin
        if (injected[i].at != injected[first].at || injected[i].source == INJECT_ABORT) continue;
        if (got.code == injected[i].code && got.addr == injected[i].addr) matched = 1;
      end
      if (injected[first].source == INJECT_ABORT) begin
        check(got.code == ERR_ABORTED, $sformatf("%s: code %0d after abort", name, got.code));
        foreach (injected[first].oldest[k]) if (got.addr == injected[first].oldest[k]) matched = 1;
        check(matched, $sformatf("%s: abort address 0x%0h", name, got.addr));
      end else begin
        check(matched, $sformatf("%s: first error %0d at 0x%0h", name, got.code, got.addr));
      end
      check(got.later == later, $sformatf("%s: LATER %0d, expected %0d", name, got.later, later));
      if (got.later != later) begin
        foreach (injected[i])
        $display(
            "injected %0d at %0d source %0d code %0d, done at %0d",
            i,
            injected[i].at,
            injected[i].source,
            injected[i].code,
            got.done_at
        );
      end
      check(got.new_head == tail, $sformatf("%s: head %0d after failure", name, got.new_head));
    end else if (exp_sub != SUB_NONE) begin
      check(
          got.failed && got.code == ERR_DESC_INVALID && got.sub == exp_sub &&
            got.addr == walk_addr[walk_length-1],
          $sformatf(
          "%s: expected DESC_INVALID %0d at 0x%0h, got failed %0d code %0d sub %0d at 0x%0h",
          name,
          exp_sub,
          walk_addr[walk_length-1],
          got.failed,
          got.code,
          got.sub,
          got.addr
          ));
      check(got.later == 0, $sformatf("%s: LATER %0d", name, got.later));
      check(got.new_head == tail, $sformatf("%s: head %0d after failure", name, got.new_head));
    end else begin
      check(!got.failed, $sformatf(
            "%s: failed with code %0d sub %0d at 0x%0h", name, got.code, got.sub, got.addr));
      check(got.new_head == (head + walk_length) % ring_size, $sformatf(
            "%s: head %0d after success", name, got.new_head));
      for (int n = 0; n < walk_length; n++) begin
        check(finished(n), $sformatf("%s: layer %0d unfinished at success", name, n));
      end
      check(got.code == ERR_NONE && got.later == 0, $sformatf("%s: syndrome on success", name));
    end
  endtask

  // RING SETUP
  // Places a job of count layers at head; LAST on the final one unless no_last.
  task automatic place_job(input int head, input int count, input bit no_last = 1'b0);
    for (int k = 0; k < count; k++) begin
      desc_t d;
      d = random_layer();
      if (k == count - 1 && !no_last) d[0][4] = 1'b1;
      ring_mem[entry_addr((head+k)%ring_size)] = d;
    end
  endtask

  task automatic new_ring(input int size);
    ring_mem.delete();
    ring_base = {8'(pick(0, 255)), 24'($urandom()), 8'h00};
    ring_size = size;
    for (int e = 0; e < size; e++) begin
      desc_t junk;
      for (int w = 0; w < DESC_WORDS; w++) junk[w] = $urandom();
      ring_mem[entry_addr(e)] = junk;
    end
  endtask

  task automatic reset_stubs();
    compute_override.delete();
    error_fetch_addr = '1;
    hold_vpu_busy = 1'b0;
  endtask

  // TESTS
  inject_t none[$];
  int failing_from[] = '{0, 3, 7};  // first failing beat of a descriptor fetch

  task automatic test_sequence(input int jobs);
    int head;
    outcome_t got;
    new_ring(pick(6, 24));
    head = pick(0, ring_size - 1);
    repeat (jobs) begin
      int count;
      int tail;
      count = pick(1, ring_size - 1 < 6 ? ring_size - 1 : 6);
      place_job(head, count);
      tail = (head + count + pick(0, ring_size - 1 - count)) % ring_size;
      run_job(head, tail, none, got);
      check_outcome(head, tail, got, $sformatf("job %0d", job_count));
      head = got.new_head;
      repeat (pick(0, 5)) @(posedge clk);
    end
  endtask

  // every sub-code, with earlier valid layers still running
  task automatic test_validation(input int rounds);
    int head;
    outcome_t got;
    new_ring(16);
    head = 0;
    repeat (rounds) begin
      for (int sub = SUB_RESERVED; sub <= SUB_PAST_TAIL; sub++) begin
        int count;
        int tail;
        int bad;
        count = pick(1, 5);
        place_job(head, count, 1'b1);
        bad = pick(0, count - 1);
        if (sub == SUB_PAST_TAIL) begin
          tail = (head + count) % ring_size;
        end else begin
          tail = (head + count + pick(0, 3)) % ring_size;
          ring_mem[entry_addr((head+count-1)%ring_size)][0][4] = 1'b1;
          ring_mem[entry_addr((head+bad)%ring_size)] =
              break_rule(ring_mem[entry_addr((head+bad)%ring_size)], sub);
        end
        run_job(head, tail, none, got);
        check_outcome(head, tail, got, $sformatf("sub-code %0d", sub));
        head = got.new_head;
      end
    end
  endtask

  // a random layer broken at random, checked against the reference alone
  task automatic test_random_rules(input int jobs);
    int head;
    outcome_t got;
    new_ring(8);
    head = 0;
    repeat (jobs) begin
      desc_t d;
      int tail;
      d = random_layer();
      d[0][4] = pick(0, 3) != 0;
      repeat (pick(1, 2)) d = break_rule(d, pick(1, 13));
      if (pick(0, 3) == 0) d[pick(0, 63)][pick(0, 31)] ^= 1'b1;
      ring_mem[entry_addr(head)] = d;
      tail = (head + 1 + pick(0, 2)) % ring_size;
      place_job((head + 1) % ring_size, 1);
      run_job(head, tail, none, got);
      check_outcome(head, tail, got, $sformatf("random rules job %0d", job_count));
      head = got.new_head;
    end
  endtask

  // pooling with any legal size and stride that the output allows
  function automatic void add_pool(inout desc_t d);
    longint size;
    longint stride;
    size   = pick(2, 3);
    stride = pick(1, 2);
    if (field(
            d, 5, 0, 16
        ) >= size && field(
            d, 5, 16, 16
        ) >= size && pool_entries(
            (field(d, 5, 16, 16) - size) / stride + 1, field(d, 3, 16, 16), size, stride
        ) <= POOL_BUFFER_ENTRIES) begin
      put(d, 1, 8, 6, {2'(pick(1, 2)), 2'(size), 2'(stride)});
    end
  endfunction

  // every bit of the layer words and of an enabled and a disabled transfer, one at a time
  task automatic test_reserved_sweep();
    int head;
    outcome_t got;
    desc_t base;
    new_ring(4);
    head = 0;
    base = random_layer();
    base[0][4] = 1'b1;
    for (int t = 0; t < XFER_SLOTS; t++) begin
      base[XFER_WORD0+XFER_WORDS*t] = '0;
      for (int j = 1; j < XFER_WORDS; j++) base[XFER_WORD0+XFER_WORDS*t+j] = '0;
    end
    base[XFER_WORD0] = 32'h1;
    put(base, XFER_WORD0 + 3, 0, 19, 100);
    put(base, XFER_WORD0 + 4, 0, 32, 32'h0002_0040);
    put(base, XFER_WORD0 + 5, 0, 32, 32'h0001_0001);
    put(base, XFER_WORD0 + 9, 0, 19, 64);
    for (int w = 0; w < XFER_WORD0 + 2 * XFER_WORDS; w++) begin
      for (int b = 0; b < 32; b++) begin
        desc_t d;
        d = base;
        d[w][b] ^= 1'b1;
        ring_mem[entry_addr(head)] = d;
        run_job(head, (head + 1) % ring_size, none, got);
        check_outcome(head, (head + 1) % ring_size, got, $sformatf("word %0d bit %0d", w, b));
        head = got.new_head;
      end
    end
  endtask

  // two rules broken in one layer, so the order of the rules decides
  task automatic test_rule_pairs(input int rounds);
    int head;
    outcome_t got;
    new_ring(4);
    head = 0;
    repeat (rounds) begin
      for (int first = SUB_LAYER_TYPE; first < SUB_XFER_BOUNDS; first++) begin
        for (int second = first + 1; second <= SUB_XFER_BOUNDS; second++) begin
          desc_t d;
          d = random_layer();
          d[0][4] = 1'b1;
          d = break_rule(break_rule(d, second), first);
          ring_mem[entry_addr(head)] = d;
          run_job(head, (head + 1) % ring_size, none, got);
          check_outcome(head, (head + 1) % ring_size, got, $sformatf(
                        "rules %0d and %0d", first, second));
          head = got.new_head;
        end
      end
    end
  endtask

  // regions and transfers that end exactly at the top of the scratchpad or one word past it
  task automatic test_bounds(input int jobs);
    int head;
    outcome_t got;
    new_ring(8);
    head = 0;
    repeat (jobs) begin
      desc_t d;
      int tail;
      longint past;
      past = pick(0, 1);
      d = random_layer();
      d[0][4] = 1'b1;
      if (pick(0, 1)) begin
        int base;
        base = pick(6, 10);
        if (base == 8 && field(d, 0, 0, 4) != 3) add_pool(d);
        if (base == 10) put(d, 1, 6, 1, 1);
        if (SPAD_END - 16 * region_words(d, base) + 16 * past >= 0) begin
          put(d, base, 0, 19, SPAD_END - 16 * region_words(d, base) + 16 * past);
        end
      end else begin
        int w;
        longint span;
        w = XFER_WORD0 + XFER_WORDS * pick(0, 3);
        d[w][0] = 1'b1;
        put(d, w + 4, 0, 16, pick(1, 100));
        put(d, w + 4, 16, 16, pick(1, 300));
        put(d, w + 5, 0, 16, pick(1, 4));
        put(d, w + 5, 16, 16, pick(1, 3));
        put(d, w + 9, 0, 19, pick(0, 700));
        put(d, w + 10, 0, 19, pick(0, 9000));
        put(d, w + 11, 0, 19, pick(0, 90000));
        span = (field(d, w + 4, 16, 16) - 1) * field(d, w + 9, 0, 19) +
            (field(d, w + 5, 0, 16) - 1) * field(d, w + 10, 0, 19) +
            (field(d, w + 5, 16, 16) - 1) * field(d, w + 11, 0, 19) + field(d, w + 4, 0, 16);
        if (SPAD_END - span + past >= 0 && SPAD_END - span + past < SPAD_END) begin
          put(d, w + 3, 0, 19, SPAD_END - span + past);
        end
      end
      ring_mem[entry_addr(head)] = d;
      tail = (head + 1 + pick(0, 2)) % ring_size;
      run_job(head, tail, none, got);
      check_outcome(head, tail, got, $sformatf("bounds job %0d", job_count));
      head = got.new_head;
    end
  endtask

  // injected errors, aborts and their later errors
  task automatic test_errors(input int jobs);
    int head;
    outcome_t got;
    new_ring(12);
    head = 0;
    repeat (jobs) begin
      inject_t items[$];
      int tail;
      int count;
      int first_delay;
      count = pick(2, 6);
      place_job(head, count);
      tail = (head + count) % ring_size;
      first_delay = pick(0, 3) == 0 ? pick(0, 2) : pick(2, 600);
      // one report a port a cycle
      repeat (pick(
          1, 4
      )) begin
        inject_t item;
        bit taken;
        item.delay = first_delay + pick(0, 1) * pick(0, 6);
        item.source = inject_e'(pick(0, 3));
        item.code = err_code_e'(pick(2, 6));
        item.addr = {8'(pick(0, 255)), 32'($urandom())};
        item.extra = item.source != INJECT_ABORT && pick(0, 3) == 0 ? pick(1, 15) : 0;
        taken = 0;
        foreach (items[i]) taken |= items[i].delay == item.delay && items[i].source == item.source;
        if (!taken) items.push_back(item);
      end
      run_job(head, tail, items, got);
      check_outcome(head, tail, got, $sformatf("error job %0d", job_count));
      head = got.new_head;
    end
  endtask

  // the watchdog fires on a stuck layer and stays quiet on a long job of short layers
  task automatic test_watchdog();
    int head;
    outcome_t got;
    int limit;
    new_ring(10);
    head  = 0;

    limit = 600;
    csr.watchdog_limit <= limit;
    compute_latency_max = 20;
    xfer_latency_max = 20;
    place_job(head, 8);
    for (int n = 0; n < 8; n++) compute_override[n] = 250;
    run_job(head, (head + 8) % ring_size, none, got);
    check_outcome(head, (head + 8) % ring_size, got, "watchdog quiet");
    check(got.done_at - got.started_at > 3 * limit, "watchdog job longer than the limit");
    head = got.new_head;

    for (int stuck = 0; stuck < 3; stuck++) begin
      logic [39:0] stuck_addr;
      compute_override.delete();
      place_job(head, 4);
      compute_override[stuck] = 5000;
      stuck_addr = entry_addr((head + stuck) % ring_size);
      run_job(head, (head + 4) % ring_size, none, got);
      check(got.failed && got.code == ERR_WATCHDOG, $sformatf("watchdog code %0d", got.code));
      check(got.addr == stuck_addr, $sformatf(
            "watchdog address 0x%0h, expected 0x%0h", got.addr, stuck_addr));
      check(got.flush_at >= last_finish + limit && got.flush_at <= last_finish + limit + 8,
            $sformatf("watchdog fired %0d cycles after the last finish", got.flush_at - last_finish
            ));
      check(got.new_head == (head + 4) % ring_size, "head after watchdog");
      head = got.new_head;
    end

    // no descriptor fetched before the watchdog
    compute_override.delete();
    csr.spad_init_done <= 1'b0;
    place_job(head, 2);
    run_job(head, (head + 2) % ring_size, none, got);
    check(got.failed && got.code == ERR_WATCHDOG && got.addr == entry_addr(head),
          "watchdog before the first fetch");
    check(fetched == 0, "fetch before INIT_DONE");
    csr.spad_init_done <= 1'b1;
    csr.watchdog_limit <= 0;
    compute_latency_max = 40;
    xfer_latency_max = 30;
  endtask

  // the first fetch waits for INIT_DONE, and an abort before it names the head entry
  task automatic test_init_and_abort();
    int head;
    outcome_t got;
    inject_t items[$];
    inject_t item;
    new_ring(5);
    head = 3;
    csr.spad_init_done <= 1'b0;
    place_job(head, 3);
    fork
      run_job(head, (head + 3) % ring_size, none, got);
      begin
        repeat (200) @(posedge clk);
        check(fetched == 0, "fetch before INIT_DONE");
        csr.spad_init_done <= 1'b1;
      end
    join
    check_outcome(head, (head + 3) % ring_size, got, "wait for INIT_DONE");
    head = got.new_head;

    csr.spad_init_done <= 1'b0;
    place_job(head, 2);
    item.delay  = 50;
    item.source = INJECT_ABORT;
    item.code   = ERR_ABORTED;
    item.addr   = '0;
    items.push_back(item);
    item.delay  = 52;
    item.source = INJECT_ABORT;
    items.push_back(item);
    item.delay  = 53;
    item.source = INJECT_SPAD;
    item.code   = ERR_SPAD_DED;
    item.addr   = 40'h123;
    items.push_back(item);
    fork
      run_job(head, (head + 2) % ring_size, items, got);
      begin
        repeat (10) @(posedge clk);
        hold_vpu_busy = 1'b1;
        repeat (100) @(posedge clk);
        hold_vpu_busy = 1'b0;
      end
    join
    check(got.failed && got.code == ERR_ABORTED && got.addr == entry_addr(head), $sformatf(
          "abort before a fetch: code %0d at 0x%0h", got.code, got.addr));
    check(got.later == 1, $sformatf("abort then SPAD_DED: LATER %0d", got.later));
    check(got.new_head == (head + 2) % ring_size, "head after abort");
    csr.spad_init_done <= 1'b1;
    head = got.new_head;

    // abort and errors while idle are ignored
    repeat (5) @(posedge clk);
    job.abort <= 1'b1;
    err_spad.valid <= 1'b1;
    err_spad.code <= ERR_SPAD_DED;
    @(posedge clk);
    job.abort <= 1'b0;
    err_spad.valid <= 1'b0;
    repeat (5) @(posedge clk);
    check(!job.busy && !dma.flush, "abort or error while idle");
    place_job(head, 2);
    run_job(head, (head + 2) % ring_size, none, got);
    check_outcome(head, (head + 2) % ring_size, got, "job after idle errors");
  endtask

  // WATCHDOG is written below the cycles the stuck layer has already run, and an expiry is due at once
  task automatic test_watchdog_late();
    int head;
    outcome_t got;
    longint written_at;
    logic [39:0] stuck_addr;
    new_ring(6);
    head = 0;
    csr.watchdog_limit <= 0;
    compute_latency_max = 20;
    xfer_latency_max = 20;
    place_job(head, 2);
    compute_override[0] = 4000;
    stuck_addr = entry_addr(head);
    fork
      run_job(head, (head + 2) % ring_size, none, got);
      begin
        repeat (1500) @(posedge clk);
        csr.watchdog_limit <= 500;
        written_at = cycle + 1;
      end
    join
    check(got.failed && got.code == ERR_WATCHDOG, $sformatf(
          "late watchdog: failed %0d code %0d", got.failed, got.code));
    check(got.addr == stuck_addr, $sformatf(
          "late watchdog address 0x%0h, expected 0x%0h", got.addr, stuck_addr));
    check(got.flush_at >= written_at && got.flush_at <= written_at + 8, $sformatf(
          "late watchdog fired %0d cycles after the write", got.flush_at - written_at));
    compute_override.delete();
    csr.watchdog_limit <= 0;
    compute_latency_max = 40;
    xfer_latency_max = 30;
  endtask

  // descriptor read error
  task automatic test_fetch_error();
    int head;
    outcome_t got;
    new_ring(8);
    head = 1;
    for (int k = 0; k < 4; k++) begin
      place_job(head, 4);
      error_fetch_addr = entry_addr((head + k) % ring_size);
      error_fetch_beat = pick(0, 7);
      run_job(head, (head + 4) % ring_size, none, got);
      check(got.failed && got.code == ERR_AXI_READ && got.addr == error_fetch_addr, $sformatf(
            "descriptor read error: code %0d at 0x%0h", got.code, got.addr));
      check(fetched >= k + 1, $sformatf("%0d fetches for a read error on fetch %0d", fetched, k + 1
            ));
      check(got.new_head == (head + 4) % ring_size, "head after a read error");
      head = got.new_head;
    end

    // An error on an entry past the LAST one is never reported.
    for (int k = 0; k < 3; k++) begin
      place_job(head, 2);
      error_fetch_addr = entry_addr((head + 2 + k) % ring_size);
      error_fetch_beat = pick(0, 7);
      run_job(head, (head + 5) % ring_size, none, got);
      check_outcome(head, (head + 5) % ring_size, got, "read error past the LAST entry");
      check(fetched >= 2, "fewer fetches than layers");
      head = got.new_head;
    end
    error_fetch_addr = '1;
  endtask

  // every failing beat of the entry that fails counts, the first as AXI_READ and the others in LATER
  task automatic test_fetch_error_later();
    int head;
    outcome_t got;
    new_ring(8);
    head = 2;
    foreach (failing_from[k]) begin
      place_job(head, 3);
      error_fetch_addr = entry_addr((head + 1) % ring_size);
      error_fetch_beat = failing_from[k];
      run_job(head, (head + 3) % ring_size, none, got);
      check(got.failed && got.code == ERR_AXI_READ && got.addr == error_fetch_addr, $sformatf(
            "descriptor read error from beat %0d: code %0d at 0x%0h",
            error_fetch_beat,
            got.code,
            got.addr
            ));
      check(got.later == DESC_BEATS - 1 - error_fetch_beat, $sformatf(
            "descriptor read error from beat %0d: LATER %0d, expected %0d",
            error_fetch_beat,
            got.later,
            DESC_BEATS - 1 - error_fetch_beat
            ));
      head = got.new_head;
    end
    error_fetch_addr = '1;
  endtask

  // LATER saturates while a unit holds the drain
  task automatic test_later_saturation();
    int head;
    outcome_t got;
    new_ring(4);
    head = 0;
    place_job(head, 2);
    fork
      run_job(head, 2, none, got);
      begin
        repeat (20) @(posedge clk);
        hold_vpu_busy = 1'b1;
        err_acc.valid <= 1'b1;
        err_acc.code  <= ERR_ACC_DED;
        err_acc.addr  <= 40'h77;
        repeat (70_000) @(posedge clk);
        err_acc.valid <= 1'b0;
        hold_vpu_busy = 1'b0;
      end
    join
    check(got.failed && got.code == ERR_ACC_DED && got.addr == 40'h77, "first of many errors");
    check(got.later == 16'hFFFF, $sformatf("LATER saturates: %0d", got.later));
  endtask

  // slow loads and computes fill the pipeline
  task automatic test_prefetch_limit();
    int head;
    outcome_t got;
    new_ring(16);
    head = 5;
    fence_percent = 0;
    xfer_percent = 70;
    compute_latency_max = 200;
    xfer_latency_max = 100;
    place_job(head, 12);
    in_flight_max = 0;
    run_job(head, (head + 14) % ring_size, none, got);
    check_outcome(head, (head + 14) % ring_size, got, "prefetch limit");
    check(in_flight_max == FETCH_AHEAD, $sformatf("at most %0d descriptors in flight", in_flight_max
          ));
    fence_percent = 25;
    xfer_percent = 50;
    compute_latency_max = 40;
    xfer_latency_max = 30;
  endtask

  // ABORT OR WATCHDOG AFTER THE LAST LAYER
  // The fetches past the LAST entry are answered late, so the job still runs after its layers
  // have finished. ERR_ADDR names the entry after LAST, at the end of the ring as well.
  task automatic test_after_last();
    int heads[] = '{5, 15, 14};
    outcome_t got;
    logic [39:0] next_addr;
    new_ring(16);
    compute_latency_max = 20;
    xfer_latency_max = 20;
    desc_ready_percent = 100;
    desc_latency_min = 15;
    past_last_latency = 1500;
    foreach (heads[i]) begin
      for (int watchdog = 0; watchdog < 2; watchdog++) begin
        int head;
        int count;
        int tail;
        head = heads[i];
        count = i == 2 ? 2 : 1;
        tail = (head + count + 2) % ring_size;
        next_addr = entry_addr((head + count) % ring_size);
        place_job(head, count);
        for (int k = 0; k < count; k++) begin
          ring_mem[entry_addr((head+k)%ring_size)][XFER_WORD0+XFER_WORDS][1:0] = 2'b11;
          put(ring_mem[entry_addr((head+k)%ring_size)], XFER_WORD0 + XFER_WORDS + 3, 0, 19, 0);
          put(ring_mem[entry_addr((head+k)%ring_size)], XFER_WORD0 + XFER_WORDS + 4, 0, 32,
              32'h0001_0010);
          put(ring_mem[entry_addr((head+k)%ring_size)], XFER_WORD0 + XFER_WORDS + 5, 0, 32,
              32'h0001_0001);
        end
        csr.watchdog_limit <= watchdog ? 700 : 0;
        fork
          run_job(head, tail, none, got);
          if (!watchdog) begin
            @(posedge clk);
            wait (walk_length == count && finish_cycle[count-1] >= 0);
            repeat (50) @(posedge clk);
            check(job.busy && fetched == count + 2, "after LAST: job not waiting for its fetches");
            job.abort <= 1'b1;
            @(posedge clk);
            job.abort <= 1'b0;
          end
        join
        check(got.failed && got.code == (watchdog ? ERR_WATCHDOG : ERR_ABORTED), $sformatf(
              "after LAST at %0d, watchdog %0d: failed %0d code %0d",
              head,
              watchdog,
              got.failed,
              got.code
              ));
        check(got.addr == next_addr, $sformatf(
              "after LAST at %0d, watchdog %0d: ERR_ADDR 0x%0h, expected 0x%0h",
              head,
              watchdog,
              got.addr,
              next_addr
              ));
        check(got.new_head == tail, "after LAST: head after failure");
      end
    end
    csr.watchdog_limit <= 0;
    desc_ready_percent = 70;
    desc_latency_min = 1;
    past_last_latency = 0;
    compute_latency_max = 40;
    xfer_latency_max = 30;
  endtask

  // POOL BUFFER PRODUCT
  // 3x3 windows at stride 1 take 10 slots, and 245 pooled columns of 107 channel groups need
  // 10 * 26,215 = 262,150 entries, which lies 6 past 2^18. Every other rule holds.
  task automatic test_pool_area();
    outcome_t got;
    desc_t d;
    new_ring(4);
    d = '0;
    put(d, 0, 4, 1, 1);
    put(d, 2, 0, 16, 3);
    put(d, 2, 16, 16, 247);
    put(d, 3, 0, 16, 16);
    put(d, 3, 16, 16, 1700);
    put(d, 4, 0, 8, 8'h11);
    put(d, 4, 8, 2, 1);
    fix_out_shape(d);
    put(d, 1, 8, 6, {2'd1, 2'd3, 2'd1});
    ring_mem[entry_addr(0)] = d;
    run_job(0, 1, none, got);
    check_outcome(0, 1, got, "pool buffer of 262,150 entries");
    check(got.failed, "pool buffer of 262,150 entries: the layer was accepted");
  endtask

  // RESET AND MAIN
  initial begin
    string case_name;
    string pass_name;
    job.start = 1'b0;
    job.abort = 1'b0;
    job.ring_base = '0;
    job.ring_size = '0;
    job.ring_head = '0;
    job.ring_tail = '0;
    csr.watchdog_limit = '0;
    csr.spad_init_done = 1'b1;
    err_spad.valid = 1'b0;
    err_spad.code = ERR_NONE;
    err_spad.addr = '0;
    err_acc.valid = 1'b0;
    err_acc.code = ERR_NONE;
    err_acc.addr = '0;
    err_dma.code = ERR_NONE;
    err_dma.addr = '0;
    err_dma.extra = '0;
    err_spad.extra = '0;
    err_acc.extra = '0;
    ctl.seq_idle = 1'b1;
    ctl.monitor_idle = 1'b1;
    ctl.dist_idle = 1'b1;
    ctl.pe_idle = 1'b1;
    ctl.acc_idle = 1'b1;
    ctl.vpu_idle = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A test line may run one case alone.
    if ($value$plusargs("case=%s", case_name)) begin
      if (!$value$plusargs("name=%s", pass_name)) pass_name = {"cmd_", case_name};
      case (case_name)
        "watchdog_late": test_watchdog_late();
        "fetch_error_later": test_fetch_error_later();
        "pool_area": test_pool_area();
        "after_last": test_after_last();
        default: check(1'b0, $sformatf("unknown case %s", case_name));
      endcase
      $display("fetch %0d cycles after LAST landed, offer %0d after its first beat, restart %0d",
               fetch_after_walk_max, offer_after_beat_max, restart_after_max);
      if (errors == 0 && jnp_sva_pkg::failures == 0) begin
        $display("TEST PASSED %s", pass_name);
      end else begin
        $error("%0d of %0d checks and %0d assertions failed", errors, checks,
               jnp_sva_pkg::failures);
      end
      $finish;
    end

    test_sequence(60);
    test_validation(3);
    test_random_rules(150);
    test_bounds(400);
    desc_latency_max = 2;
    xfer_latency_max = 3;
    compute_latency_max = 3;
    test_reserved_sweep();
    test_rule_pairs(2);
    desc_latency_max = 20;
    xfer_latency_max = 30;
    compute_latency_max = 40;
    test_errors(80);
    test_watchdog();
    test_init_and_abort();
    test_fetch_error();
    test_prefetch_limit();
    fence_percent = 70;
    test_sequence(30);
    test_later_saturation();

    for (int sub = SUB_RESERVED; sub <= SUB_PAST_TAIL; sub++) begin
      check(sub_seen[sub] > 0, $sformatf("sub-code %0d never reported", sub));
    end
    check(overlap_load_compute > 0, "no load overlapped an earlier compute");
    check(overlap_store_compute > 0, "no store overlapped a later compute");
    $display("%0d jobs, %0d checks, overlaps %0d and %0d", job_count, checks, overlap_load_compute,
             overlap_store_compute);
    $display("fetch %0d cycles after LAST landed, offer %0d after its first beat, restart %0d",
             fetch_after_walk_max, offer_after_beat_max, restart_after_max);
    if (errors == 0 && jnp_sva_pkg::failures == 0) begin
      $display("TEST PASSED cmd");
    end else begin
      $error("%0d of %0d checks and %0d assertions failed", errors, checks, jnp_sva_pkg::failures);
    end
    $finish;
  end

endmodule
