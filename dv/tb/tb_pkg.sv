`timescale 1ns / 1ps

package tb_pkg;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_ABORT = 12'h008;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [11:0] REG_RING_SIZE = 12'h018;
  localparam logic [11:0] REG_RING_HEAD = 12'h01C;
  localparam logic [11:0] REG_RING_TAIL = 12'h020;
  localparam logic [11:0] REG_ERR_CODE = 12'h030;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h034;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h038;
  localparam logic [11:0] REG_FAULT_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h044;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h048;
  localparam logic [11:0] REG_SPAD_CE_COUNT = 12'h050;
  localparam logic [11:0] REG_ACC_CE_COUNT = 12'h054;
  localparam logic [11:0] REG_JOB_CYCLES_LO = 12'h060;
  localparam logic [11:0] REG_JOB_CYCLES_HI = 12'h064;
  localparam logic [11:0] REG_SKIP_ACT_LO = 12'h068;
  localparam logic [11:0] REG_SKIP_ACT_HI = 12'h06C;
  localparam logic [11:0] REG_SKIP_WGT_LO = 12'h070;
  localparam logic [11:0] REG_SKIP_WGT_HI = 12'h074;
  localparam logic [11:0] REG_TILES_MODE_A = 12'h078;
  localparam logic [11:0] REG_TILES_MODE_W = 12'h07C;
  localparam logic [11:0] REG_TILES_MERGED = 12'h080;
  localparam logic [11:0] REG_TILES_HIGH_FIRST = 12'h084;
  localparam logic [11:0] REG_GROUPS_DROPPED = 12'h088;
  localparam logic [11:0] REG_WATCHDOG = 12'h0A0;
  localparam logic [11:0] REG_SCRUB_CONTROL = 12'h0A4;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h0A8;
  localparam logic [11:0] REG_MONITOR_MARGIN = 12'h0B0;
  localparam logic [11:0] REG_MONITOR_THRESHOLD = 12'h0B4;
  localparam logic [11:0] REG_MONITOR_ZEROS_ACT = 12'h0C0;
  localparam logic [11:0] REG_MONITOR_ZEROS_WGT = 12'h0C4;
  localparam logic [11:0] REG_MONITOR_ESTIMATE_A = 12'h0C8;
  localparam logic [11:0] REG_MONITOR_ESTIMATE_W = 12'h0CC;
  localparam logic [11:0] REG_MONITOR_SUPER_TILE = 12'h0D0;

  // STATUS AND INTERRUPT BITS
  localparam int STATE_IDLE = 0;
  localparam int STATE_BUSY = 1;
  localparam int STATE_DONE = 2;
  localparam int STATE_FAILED = 3;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h4;
  localparam logic [31:0] STATUS_ABORTING = 32'h8;
  localparam logic [31:0] IRQ_DONE = 32'h1;
  localparam logic [31:0] IRQ_FAILED = 32'h2;
  localparam logic [31:0] IRQ_FAULT = 32'h4;
  localparam logic [31:0] IRQ_DOORBELL_IGNORED = 32'h8;
  localparam logic [31:0] FAULT_SPAD_DED = 32'h1;
  localparam logic [31:0] FAULT_ACC_DED = 32'h2;
  localparam logic [31:0] FAULT_RESIDUE = 32'h4;

  // ERROR CODES
  localparam int ERR_NONE = 0;
  localparam int ERR_DESC_INVALID = 1;
  localparam int ERR_AXI_READ = 2;
  localparam int ERR_AXI_WRITE = 3;
  localparam int ERR_SPAD_DED = 4;
  localparam int ERR_ACC_DED = 5;
  localparam int ERR_RESIDUE = 6;
  localparam int ERR_WATCHDOG = 7;
  localparam int ERR_ABORTED = 8;

  // VALIDATION SUB-CODES
  localparam int SUB_RESERVED = 1;
  localparam int SUB_LAYER_TYPE = 2;
  localparam int SUB_PRECISION = 3;
  localparam int SUB_SHAPE = 4;
  localparam int SUB_KERNEL = 5;
  localparam int SUB_OUT_SHAPE = 6;
  localparam int SUB_TYPE_RULE = 7;
  localparam int SUB_POOL = 8;
  localparam int SUB_OPTION = 9;
  localparam int SUB_ALIGN = 10;
  localparam int SUB_SPAD_BOUNDS = 11;
  localparam int SUB_XFER = 12;
  localparam int SUB_XFER_BOUNDS = 13;
  localparam int SUB_PAST_TAIL = 14;

  // LAYER ENCODINGS
  localparam int TYPE_CONV = 0;
  localparam int TYPE_DEPTHWISE = 1;
  localparam int TYPE_MATMUL = 2;
  localparam int TYPE_ADD = 3;
  localparam int PREC_INT4 = 0;
  localparam int PREC_INT8 = 1;
  localparam int PREC_INT16 = 2;
  localparam int POOL_NONE = 0;
  localparam int POOL_MAX = 1;
  localparam int POOL_AVERAGE = 2;

  localparam int SPAD_BYTES = 524288;
  localparam int SPAD_WORDS = 32768;
  localparam int SPAD_INIT_CYCLES = 2048;
  localparam int DRAIN_LIMIT = 2000;

  // OPERAND STYLES
  typedef enum int {
    STYLE_RANDOM,
    STYLE_DENSE,
    STYLE_HALF_ZERO,
    STYLE_SMALL,
    STYLE_EXTREME,
    STYLE_ZERO,
    STYLE_MOSTLY_ZERO  // zero 4 times in 5, otherwise uniform
  } style_e;

  typedef struct packed {
    logic        enable;
    logic        store;
    logic [39:0] ext_addr;
    logic [18:0] spad_addr;
    logic [15:0] size0;
    logic [15:0] count1;
    logic [15:0] count2;
    logic [15:0] count3;
    logic [31:0] ext_stride1;
    logic [31:0] ext_stride2;
    logic [31:0] ext_stride3;
    logic [18:0] spad_stride1;
    logic [18:0] spad_stride2;
    logic [18:0] spad_stride3;
  } xfer_t;

  typedef struct packed {
    logic [3:0]  layer_type;
    logic        last;
    logic [1:0]  act_prec;
    logic [1:0]  wgt_prec;
    logic [1:0]  out_prec;
    logic        fence_load_compute;
    logic        fence_load_store;
    logic        fence_compute_store;
    logic [1:0]  skip_mode;
    logic [1:0]  slice_order;
    logic        spec_en;
    logic        relu_en;
    logic        table_en;
    logic        bias_en;
    logic [1:0]  pool_mode;
    logic [1:0]  pool_size;
    logic [1:0]  pool_stride;
    logic [15:0] in_h;
    logic [15:0] in_w;
    logic [15:0] in_c;
    logic [15:0] out_c;
    logic [3:0]  kernel_h;
    logic [3:0]  kernel_w;
    logic [1:0]  stride;
    logic [3:0]  pad_top;
    logic [3:0]  pad_bottom;
    logic [3:0]  pad_left;
    logic [3:0]  pad_right;
    logic [15:0] out_h;
    logic [15:0] out_w;
    logic [18:0] act_base;
    logic [18:0] wgt_base;
    logic [18:0] out_base;
    logic [18:0] quant_base;
    logic [18:0] table_base;
    xfer_t [3:0] xfer;
  } layer_t;

  typedef logic [63:0][31:0] desc_t;



  // LAYOUT HELPERS
  function automatic int prec_bits(int prec);
    return prec == PREC_INT4 ? 4 : (prec == PREC_INT8 ? 8 : 16);
  endfunction

  function automatic int channel_words(int channels, int prec);
    int per_word = 128 / prec_bits(prec);
    return (channels + per_word - 1) / per_word;
  endfunction

  function automatic int axis_out(int size, int pad_low, int pad_high, int kernel, int stride);
    return (size + pad_low + pad_high - kernel) / stride + 1;
  endfunction

  function automatic int pooled_h(layer_t layer);
    if (layer.pool_mode == POOL_NONE) return int'(layer.out_h);
    return (int'(layer.out_h) - int'(layer.pool_size)) / int'(layer.pool_stride) + 1;
  endfunction

  function automatic int pooled_w(layer_t layer);
    if (layer.pool_mode == POOL_NONE) return int'(layer.out_w);
    return (int'(layer.out_w) - int'(layer.pool_size)) / int'(layer.pool_stride) + 1;
  endfunction

  function automatic int act_words(layer_t layer);
    return int'(layer.in_h) * int'(layer.in_w) * channel_words(layer.in_c, layer.act_prec);
  endfunction

  function automatic int wgt_vectors(layer_t layer);
    case (int'(layer.layer_type))
      TYPE_DEPTHWISE: return int'(layer.kernel_h) * int'(layer.kernel_w);
      TYPE_ADD: return int'(layer.in_h) * int'(layer.in_w);
      default: return int'(layer.out_c) * int'(layer.kernel_h) * int'(layer.kernel_w);
    endcase
  endfunction

  function automatic int wgt_words(layer_t layer);
    return wgt_vectors(layer) * channel_words(layer.in_c, layer.wgt_prec);
  endfunction

  function automatic int out_words(layer_t layer);
    return pooled_h(layer) * pooled_w(layer) * channel_words(layer.out_c, layer.out_prec);
  endfunction









  // REQUANTIZATION TABLE STYLES
  localparam int QUANT_SCALED = 0;
  localparam int QUANT_WIDE = 1;
  localparam int QUANT_UNIT = 2;
  localparam int QUANT_NEGATIVE = 3;  // biases far below the spread of the sums, for ReLU speculation

  // DESCRIPTORS AND LAYOUTS
  class layout;

    static function desc_t desc_pack(layer_t layer);
      desc_t words = '0;

      words[0] = {
        13'd0,
        layer.fence_compute_store,
        layer.fence_load_store,
        layer.fence_load_compute,
        2'd0,
        layer.out_prec,
        layer.wgt_prec,
        layer.act_prec,
        3'd0,
        layer.last,
        layer.layer_type
      };
      words[1] = {
        18'd0,
        layer.pool_stride,
        layer.pool_size,
        layer.pool_mode,
        layer.bias_en,
        layer.table_en,
        layer.relu_en,
        layer.spec_en,
        layer.slice_order,
        layer.skip_mode
      };
      words[2] = {layer.in_w, layer.in_h};
      words[3] = {layer.out_c, layer.in_c};
      words[4] = {
        4'd0,
        layer.pad_right,
        layer.pad_left,
        layer.pad_bottom,
        layer.pad_top,
        2'd0,
        layer.stride,
        layer.kernel_w,
        layer.kernel_h
      };
      words[5] = {layer.out_w, layer.out_h};
      words[6] = {13'd0, layer.act_base};
      words[7] = {13'd0, layer.wgt_base};
      words[8] = {13'd0, layer.out_base};
      words[9] = {13'd0, layer.quant_base};
      words[10] = {13'd0, layer.table_base};
      for (int slot = 0; slot < 4; slot++) begin
        xfer_t x = layer.xfer[slot];
        int base = 16 + 12 * slot;

        words[base] = {30'd0, x.store, x.enable};
        words[base+1] = x.ext_addr[31:0];
        words[base+2] = {24'd0, x.ext_addr[39:32]};
        words[base+3] = {13'd0, x.spad_addr};
        words[base+4] = {x.count1, x.size0};
        words[base+5] = {x.count3, x.count2};
        words[base+6] = x.ext_stride1;
        words[base+7] = x.ext_stride2;
        words[base+8] = x.ext_stride3;
        words[base+9] = {13'd0, x.spad_stride1};
        words[base+10] = {13'd0, x.spad_stride2};
        words[base+11] = {13'd0, x.spad_stride3};
      end
      return words;
    endfunction

    // A layer with every field valid and no transfers.
    static function layer_t conv_layer(int in_h, int in_w, int in_c, int out_c, int kernel,
                                       int stride, int pad);
      layer_t layer = '0;

      layer.layer_type = TYPE_CONV;
      layer.last = 1'b1;
      layer.act_prec = PREC_INT8;
      layer.wgt_prec = PREC_INT8;
      layer.out_prec = PREC_INT8;
      layer.in_h = in_h;
      layer.in_w = in_w;
      layer.in_c = in_c;
      layer.out_c = out_c;
      layer.kernel_h = kernel;
      layer.kernel_w = kernel;
      layer.stride = stride;
      layer.pad_top = pad;
      layer.pad_bottom = pad;
      layer.pad_left = pad;
      layer.pad_right = pad;
      layer.out_h = axis_out(in_h, pad, pad, kernel, stride);
      layer.out_w = axis_out(in_w, pad, pad, kernel, stride);
      return layer;
    endfunction

    static function void fix_out_shape(ref layer_t layer);
      layer.out_h =
          axis_out(layer.in_h, layer.pad_top, layer.pad_bottom, layer.kernel_h, layer.stride);
      layer.out_w =
          axis_out(layer.in_w, layer.pad_left, layer.pad_right, layer.kernel_w, layer.stride);
    endfunction

    // Splits a contiguous copy into rows that fit SIZE0.
    static function xfer_t contiguous_xfer(bit store, longint unsigned ext_addr, int spad_addr,
                                           int bytes);
      xfer_t x = '0;
      int row = bytes;

      if (bytes > 65535) begin
        for (row = 65535; row > 1; row--) if (bytes % row == 0) break;
      end
      x.enable = 1'b1;
      x.store = store;
      x.ext_addr = ext_addr[39:0];
      x.spad_addr = spad_addr;
      x.size0 = row;
      x.count1 = bytes / row;
      x.count2 = 1;
      x.count3 = 1;
      x.ext_stride1 = row;
      x.spad_stride1 = row;
      return x;
    endfunction

    // Signed-slice digits of a value of the given width.
    static function int zero_digits(int value, int bits);
      int count = 0;
      int carry = 0;

      for (int i = 0; i < bits / 4; i++) begin
        int nibble = (value >> (4 * i)) & 15;
        int signed_nibble = nibble >= 8 ? nibble - 16 : nibble;

        if (signed_nibble + carry == 0) count++;
        carry = nibble >= 8 ? 1 : 0;
      end
      return count;
    endfunction

  endclass

  // OPERAND GENERATION
  class stimulus;

    static function int gen_value(int bits, style_e style);
      int low = -(1 << (bits - 1));
      int high = (1 << (bits - 1)) - 1;
      int value;

      case (style)
        STYLE_ZERO: return 0;
        STYLE_MOSTLY_ZERO: begin
          if ($urandom_range(4) != 0) return 0;
          return $urandom_range(high - low) + low;
        end
        STYLE_SMALL: return $urandom_range(6) - 3;
        STYLE_EXTREME: begin
          case ($urandom_range(
              4
          ))
            0: return low;
            1: return high;
            2: return 0;
            3: return -1;
            default: return 1;
          endcase
        end
        STYLE_DENSE: begin
          do
          value = $urandom_range(high - low) + low;
          while (layout::zero_digits(
              value, bits
          ) != 0);
          return value;
        end
        STYLE_HALF_ZERO: begin
          do
          value = $urandom_range(high - low) + low;
          while (layout::zero_digits(
              value, bits
          ) != bits / 8 && bits > 4);
          if (bits == 4) return $urandom_range(1) ? 0 : ($urandom_range(1) ? 3 : -5);
          return value;
        end
        default: return $urandom_range(high - low) + low;
      endcase
    endfunction

    // Packs vectors of channel elements in the scratchpad layout; padding is random or zero.
    static function void pack_tensor(ref byte unsigned data[$], input int vectors,
                                     input int channels, input int prec, input style_e style,
                                     input bit random_padding);
      int bits = prec_bits(prec);
      int per_word = 128 / bits;
      int words = channel_words(channels, prec);

      for (int vector = 0; vector < vectors; vector++) begin
        for (int word = 0; word < words; word++) begin
          logic [127:0] packed_word = '0;

          for (int e = 0; e < per_word; e++) begin
            int c = word * per_word + e;
            int value;

            if (c < channels) value = gen_value(bits, style);
            else value = random_padding ? int'($urandom) : 0;
            case (bits)
              4: packed_word[4*e+:4] = value[3:0];
              8: packed_word[8*e+:8] = value[7:0];
              default: packed_word[16*e+:16] = value[15:0];
            endcase
          end
          for (int b = 0; b < 16; b++) data.push_back(packed_word[8*b+:8]);
        end
      end
    endfunction

    static function int clog2_int(longint value);
      int bits = 0;

      while ((longint'(1) << bits) < value) bits++;
      return bits;
    endfunction

    static function void pack_quant(ref byte unsigned data[$], input layer_t layer, input int mode);
      int terms;
      int spread_bits;
      int out_bits = prec_bits(layer.out_prec);

      case (int'(layer.layer_type))
        TYPE_DEPTHWISE: terms = int'(layer.kernel_h) * int'(layer.kernel_w);
        TYPE_ADD: terms = 2;
        default: terms = int'(layer.in_c) * int'(layer.kernel_h) * int'(layer.kernel_w);
      endcase
      spread_bits = (clog2_int(terms) + 1) / 2 + prec_bits(layer.act_prec) - 1 +
          prec_bits(layer.wgt_prec) - 1;
      for (int o = 0; o < int'(layer.out_c); o++) begin
        logic [31:0] bias;
        logic [31:0] multiplier;
        int shift;

        case (mode)
          QUANT_UNIT: begin
            bias = 0;
            multiplier = 1;
            shift = 0;
          end
          QUANT_WIDE: begin
            bias = $urandom;
            multiplier = $urandom;
            shift = $urandom_range(63);
          end
          QUANT_NEGATIVE: begin
            longint limit = longint'(1) << (spread_bits > 26 ? 26 : spread_bits);

            multiplier = $urandom_range(32767, 16384);
            shift = spread_bits + 15 - (out_bits - 1);
            if (shift < 0) shift = 0;
            if (shift > 63) shift = 63;
            bias = 32'(-(limit << $urandom_range(4, 2)));
          end
          default: begin
            longint limit = longint'(1) << (spread_bits > 30 ? 30 : spread_bits);

            multiplier = $urandom_range(32767, 16384);
            shift = spread_bits + 15 - (out_bits - 1) + $urandom_range(2) - 1;
            if (shift < 0) shift = 0;
            if (shift > 63) shift = 63;
            bias = 32'($urandom_range(32'(2 * limit)) - limit);
          end
        endcase
        for (int b = 0; b < 4; b++) data.push_back(bias[8*b+:8]);
        for (int b = 0; b < 4; b++) data.push_back(multiplier[8*b+:8]);
        data.push_back(8'(shift) | 8'($urandom_range(3) << 6));
        for (int b = 9; b < 16; b++) data.push_back(8'($urandom));
      end
      if (layer.table_en) begin
        int points[$];
        int scale = 1 << (out_bits - 1);

        for (int i = 0; i < 15; i++) points.push_back(int'($urandom_range(4 * scale)) - 2 * scale);
        points.sort();
        for (int segment = 0; segment < 16; segment++) begin
          logic [31:0] breakpoint = segment == 0 ? $urandom : points[segment-1];
          logic [15:0] slope = 16'($urandom_range(1024) - 512);
          logic [31:0] offset = 32'($urandom_range(scale) - scale / 2);

          for (int b = 0; b < 4; b++) data.push_back(breakpoint[8*b+:8]);
          data.push_back(slope[7:0]);
          data.push_back(slope[15:8]);
          data.push_back(8'($urandom));
          data.push_back(8'($urandom));
          for (int b = 0; b < 4; b++) data.push_back(offset[8*b+:8]);
          for (int b = 12; b < 16; b++) data.push_back(8'($urandom));
        end
      end
    endfunction

  endclass

  // ERROR REPORTING
  int error_count = 0;

  class check;

    static function void fail(string message);
      error_count++;
      $error("%s", message);
      if (error_count >= 200) $fatal(1, "stopped after %0d errors", error_count);
    endfunction

    static function void equal(string what, longint seen, longint expected);
      if (seen !== expected)
        fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    endfunction

  endclass

  // REGISTER ACCESS
  // A server process per instance in tb_top drives the host models, and tick fires on every clock edge.
  typedef struct packed {
    int          tag;
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_request_t;

  event tick;
  reg_request_t reg_requests[2][$];
  logic [33:0] reg_results[int];
  int next_tag = 0;

  class host;

    static task access (int inst, bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                        output logic [31:0] read_data, output logic [1:0] resp);
      int tag = next_tag++;

      reg_requests[inst].push_back('{tag: tag, write: write, addr: addr, data: data, strb: strb
                                   });
      forever begin
        @(tick);
        if (reg_results.exists(tag)) break;
      end
      {read_data, resp} = reg_results[tag];
      reg_results.delete(tag);
    endtask

    static task write(int inst, logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      logic [ 1:0] resp;

      access (inst, 1'b1, addr, data, 4'hF, unused, resp);
      if (resp !== 2'b00)
        check::fail($sformatf("instance %0d: write of 0x%03h answered %0d", inst + 1, addr, resp));
    endtask

    static task read(int inst, logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;

      access (inst, 1'b0, addr, '0, '0, data, resp);
      if (resp !== 2'b00)
        check::fail($sformatf("instance %0d: read of 0x%03h answered %0d", inst + 1, addr, resp));
    endtask

    static task expect_value(int inst, logic [11:0] addr, logic [31:0] expected, logic [31:0] mask);
      logic [31:0] data;

      read(inst, addr, data);
      if ((data & mask) !== (expected & mask))
        check::fail($sformatf(
                    "instance %0d: register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                    inst + 1,
                    addr,
                    data,
                    expected,
                    mask
                    ));
    endtask

  endclass

endpackage
