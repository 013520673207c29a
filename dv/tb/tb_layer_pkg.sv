`timescale 1ns / 1ps

package tb_layer_pkg;
  import tb_pkg::*;
  import tb_mem_pkg::*;

  localparam int POOL_BUFFER_ENTRIES = 640;

  // Pooled layers must keep their partial windows within the post-processor buffer.
  function automatic bit pool_buffer_fits(layer_t layer);
    int slots;

    if (layer.pool_stride == 2) slots = layer.pool_size == 3 ? 5 : 4;
    else slots = layer.pool_size == 3 ? 10 : 9;
    return slots * pooled_w(layer) * ((int'(layer.out_c) + 15) / 16) <= POOL_BUFFER_ENTRIES;
  endfunction

  typedef struct packed {
    style_e act_style;
    style_e wgt_style;
    int     quant_mode;
    bit     auto_spad;   // place the regions in the scratchpad one after the other
    bit     load_act;
    bit     load_wgt;
    bit     load_quant;
    bit     store_out;
    bit     misalign;
  } place_t;

  class placement;

    static longint unsigned next_ext[2];

    static function longint unsigned region_base(int inst);
      return 40'h40_0000_0000 + longint'(inst) * 40'h10_0000_0000;
    endfunction

    // Returns a fresh address with a random offset within its 4 KiB page so that rows cross page and beat edges.
    static function longint unsigned ext_alloc(int inst, longint unsigned bytes,
                                               bit misalign = 1'b1);
      longint unsigned addr;

      if (next_ext[inst] == 0) next_ext[inst] = region_base(inst) + 40'h10_0000;
      addr = next_ext[inst] + (misalign ? $urandom_range(4095) : 0);
      next_ext[inst] = ((addr + bytes + 4095) & ~longint'(4095)) + 4096;
      return addr;
    endfunction

    static function void put_tensor(longint unsigned addr, int vectors, int channels, int prec,
                                    style_e style, bit random_padding);
      byte unsigned data[$];

      stimulus::pack_tensor(data, vectors, channels, prec, style, random_padding);
      memory::init_bytes(addr, data);
    endfunction

    static function void put_random(longint unsigned addr, int bytes);
      byte unsigned data[$];

      for (int b = 0; b < bytes; b++) data.push_back(8'($urandom));
      memory::init_bytes(addr, data);
    endfunction

    static function place_t defaults();
      place_t place;

      place.act_style  = STYLE_RANDOM;
      place.wgt_style  = STYLE_RANDOM;
      place.quant_mode = QUANT_SCALED;
      place.auto_spad  = 1'b1;
      place.load_act   = 1'b1;
      place.load_wgt   = 1'b1;
      place.load_quant = 1'b1;
      place.store_out  = 1'b1;
      place.misalign   = 1'b1;
      return place;
    endfunction

    // Generates the operands of a layer in memory and fills its four transfer slots.
    static function void place_layer(int inst, ref layer_t layer, input place_t place);
      int act_bytes = 16 * act_words(layer);
      int wgt_bytes = 16 * wgt_words(layer);
      int quant_bytes = 16 * int'(layer.out_c) + (layer.table_en ? 256 : 0);
      int out_bytes = 16 * out_words(layer);
      longint unsigned addr;

      if (place.auto_spad) begin
        layer.act_base   = 0;
        layer.wgt_base   = layer.act_base + act_bytes;
        layer.quant_base = layer.wgt_base + wgt_bytes;
        layer.table_base = layer.table_en ? layer.quant_base + 16 * layer.out_c : 19'd0;
        layer.out_base   = layer.quant_base + quant_bytes;
        if (longint'(layer.out_base) + out_bytes > SPAD_BYTES)
          check::fail("layer does not fit in the scratchpad");
      end

      if (place.load_act) begin
        addr = ext_alloc(inst, act_bytes, place.misalign);
        put_tensor(addr, int'(layer.in_h) * int'(layer.in_w), layer.in_c, layer.act_prec,
                   place.act_style, 1'b1);
        layer.xfer[0] = layout::contiguous_xfer(1'b0, addr, layer.act_base, act_bytes);
      end
      if (place.load_wgt) begin
        addr = ext_alloc(inst, wgt_bytes, place.misalign);
        put_tensor(addr, wgt_vectors(layer), layer.in_c, layer.wgt_prec, place.wgt_style, 1'b0);
        layer.xfer[1] = layout::contiguous_xfer(1'b0, addr, layer.wgt_base, wgt_bytes);
      end
      if (place.load_quant) begin
        byte unsigned data[$];

        if (layer.table_en && layer.table_base != layer.quant_base + 16 * layer.out_c)
          check::fail("place_layer needs the table right after the requantization entries");
        stimulus::pack_quant(data, layer, place.quant_mode);
        addr = ext_alloc(inst, quant_bytes, place.misalign);
        memory::init_bytes(addr, data);
        layer.xfer[2] = layout::contiguous_xfer(1'b0, addr, layer.quant_base, quant_bytes);
      end
      if (place.store_out) begin
        addr = ext_alloc(inst, out_bytes, place.misalign);
        put_random(addr, out_bytes);
        layer.xfer[3] = layout::contiguous_xfer(1'b1, addr, layer.out_base, out_bytes);
      end
    endfunction

  endclass

endpackage
