`timescale 1ns / 1ps

package tb_mem_pkg;

  // REFERENCE MODEL
  import "DPI-C" function void jnp_dpi_init();
  import "DPI-C" function void jnp_dpi_spad_clear(input int inst);
  import "DPI-C" function void jnp_dpi_mem_write_beat(
    input longint addr,
    input bit [255:0] data,
    input bit [31:0] strb
  );
  import "DPI-C" function void jnp_dpi_mem_read_beat(
    input longint addr,
    output bit [255:0] data
  );
  import "DPI-C" function void jnp_dpi_mem_write_byte(
    input longint addr,
    input int value
  );
  import "DPI-C" function int jnp_dpi_mem_read_byte(input longint addr);
  import "DPI-C" function void jnp_dpi_spad_read_word(
    input int inst,
    input int waddr,
    output bit [127:0] data
  );
  import "DPI-C" function void jnp_dpi_spad_write_word(
    input int inst,
    input int waddr,
    input bit [127:0] data
  );
  import "DPI-C" function int jnp_dpi_run_job(
    input int inst,
    input longint ring_base,
    input int ring_size,
    input int head,
    input int tail,
    output int code,
    output int sub_code,
    output longint err_addr,
    output int new_head
  );
  import "DPI-C" function int jnp_dpi_desc_check(input bit [2047:0] words);
  import "DPI-C" function int jnp_dpi_layer_compute(
    input int inst,
    input bit [2047:0] words
  );
  import "DPI-C" function int jnp_dpi_acc_count(input int inst);
  import "DPI-C" function longint jnp_dpi_skip_act(input int inst);
  import "DPI-C" function int jnp_dpi_acc(
    input int inst,
    input int index
  );
  import "DPI-C" function int jnp_dpi_dirty_snapshot(input int inst);
  import "DPI-C" function longint jnp_dpi_dirty_addr(input int index);
  import "DPI-C" function void jnp_dpi_dirty_clear(input int inst);
  import "DPI-C" function longint jnp_dpi_spec_groups_dropped(
    input int inst,
    input bit [2047:0] words,
    input int mode_w,
    input int width_log2
  );
  import "DPI-C" function longint jnp_dpi_modes_dropped(input int inst);

  localparam longint unsigned ADDR_MASK = 64'hFF_FFFF_FFFF;

  // MEMORY SEEN BY THE DESIGN
  bit [255:0] beats[longint unsigned];

  typedef struct packed {
    logic [39:0] low;
    logic [39:0] high;
    logic [1:0]  resp;
  } window_t;

  window_t windows[$];

  // WHEN A PORT RAISES AWREADY
  localparam int AW_AT_ONCE = 0;
  localparam int AW_AFTER_FIRST_W = 1;  // the burst's first W beat has been taken
  localparam int AW_AFTER_LAST_W = 2;  // every W beat of the burst has been taken

  // PER-PORT CONFIGURATION AND CHECK STATE
  class port_state;
    int latency_min = 1;
    int latency_max = 48;
    int fixed_latency = 0;  // nonzero gives every burst this latency and removes backpressure
    int ar_ready_percent = 70;
    int aw_ready_percent = 70;
    int w_ready_percent = 70;
    int r_valid_percent = 75;
    int b_valid_percent = 75;
    bit interleave = 1'b1;
    bit hold = 1'b0;  // responses of bursts inside the hold window are kept back while set
    longint unsigned hold_low = 0;
    longint unsigned hold_high = 64'hFF_FFFF_FFFF;

    // orders that AXI4 allows a subordinate, all off unless a test turns them on
    int aw_wait = AW_AT_ONCE;
    int r_gap = 0;  // cycles from one R beat to the next, 0 or 1 for back to back
    bit r_newest_first = 1'b0;  // without interleaving, start the youngest ready burst first
    int b_delay = 0;  // cycles added to the latency of every B response
    int b_latency = 0;  // nonzero gives every B response this latency in place of the read latency
    int read_delay = 0;  // cycles added to the latency of every read burst that starts in the delay window
    longint unsigned delay_low = 0;
    longint unsigned delay_high = 0;
    bit commit_at_b = 1'b0;  // written bytes reach memory only when their B response is taken

    int protocol_errors = 0;
    int outstanding = 0;
    int reads_outstanding = 0;
    bit failed = 1'b0;
    longint first_error_cycle = -1;
    logic [39:0] first_error_addr = '0;
    bit first_error_write = 1'b0;
    longint last_ar_cycle = -1;
    longint last_aw_cycle = -1;
    longint last_data_cycle = -1;
    longint reads_done = 0;
    longint writes_done = 0;
    bit written[longint unsigned];
    logic [39:0] ar_log[$];
    longint read_end_cycle[longint unsigned];
    longint last_b_cycle = -1;
    longint last_aw_offer_cycle = -1;  // first cycle of the last AW offered
    int reads_at_first_error = 0;
    longint w_beats = 0;
    int early_w_beats = 0;  // W beats taken before their AW
    int reads_over_open_writes = 0;  // AR handshakes that overlap a write whose B is not yet taken
    longint first_read_over_open_write = -1;

    longint unsigned measure_low = 0;
    longint unsigned measure_high = 0;
    longint measure_first_ar = -1;
    longint measure_last_r = -1;
    longint measure_beats = 0;

    function bit held(longint unsigned addr);
      return hold && addr >= hold_low && addr <= hold_high;
    endfunction

    function bit delayed(longint unsigned addr);
      return read_delay > 0 && addr >= delay_low && addr <= delay_high;
    endfunction

    function void clear_job_state();
      failed = 1'b0;
      first_error_cycle = -1;
      last_ar_cycle = -1;
      last_aw_cycle = -1;
      last_data_cycle = -1;
      written.delete();
      ar_log.delete();
      read_end_cycle.delete();
      last_b_cycle = -1;
      last_aw_offer_cycle = -1;
      reads_at_first_error = 0;
      w_beats = 0;
      early_w_beats = 0;
      reads_over_open_writes = 0;
      first_read_over_open_write = -1;
    endfunction

    function void plain_orders();
      aw_wait = AW_AT_ONCE;
      r_gap = 0;
      r_newest_first = 1'b0;
      b_delay = 0;
      b_latency = 0;
      read_delay = 0;
      delay_low = 0;
      delay_high = 0;
      commit_at_b = 1'b0;
    endfunction

    function void random_mode();
      hold = 1'b0;
      hold_low = 0;
      hold_high = 64'hFF_FFFF_FFFF;
      fixed_latency = 0;
      latency_min = 1;
      latency_max = 48;
      ar_ready_percent = 70;
      aw_ready_percent = 70;
      w_ready_percent = 70;
      r_valid_percent = 75;
      b_valid_percent = 75;
      interleave = 1'b1;
      plain_orders();
    endfunction

    function void fixed_mode(int latency);
      hold = 1'b0;
      hold_low = 0;
      hold_high = 64'hFF_FFFF_FFFF;
      fixed_latency = latency;
      interleave = 1'b0;
      plain_orders();
    endfunction
  endclass

  port_state ports[2];

  function automatic port_state port(int index);
    if (ports[index] == null) ports[index] = new();
    return ports[index];
  endfunction

  // ACCESS FUNCTIONS
  class memory;

    static function bit [255:0] read_beat(longint unsigned addr);
      longint unsigned key = (addr & ADDR_MASK) >> 5;

      if (beats.exists(key)) return beats[key];
      return '0;
    endfunction

    static function void write_beat(longint unsigned addr, bit [255:0] data, bit [31:0] strb);
      longint unsigned key = (addr & ADDR_MASK) >> 5;
      bit [255:0] old = read_beat(addr);

      for (int b = 0; b < 32; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
      beats[key] = old;
    endfunction

    static function bit [1:0] window_resp(longint unsigned addr);
      foreach (windows[i]) begin
        if ((addr & ADDR_MASK) >= windows[i].low && (addr & ADDR_MASK) <= windows[i].high)
          return windows[i].resp;
      end
      return 2'b00;
    endfunction

    // Initial contents go to both the design memory and the model memory.
    static function void init_bytes(longint unsigned addr, byte unsigned data[$]);
      longint unsigned index = 0;

      while (index < data.size()) begin
        longint unsigned at = (addr + index) & ADDR_MASK;
        longint unsigned beat = at & ~longint'(31);
        bit [255:0] value = '0;
        bit [31:0] strb = '0;

        for (int b = int'(at - beat); b < 32 && index < data.size(); b++) begin
          value[8*b+:8] = data[index];
          strb[b] = 1'b1;
          index++;
        end
        write_beat(beat, value, strb);
        jnp_dpi_mem_write_beat(longint'(beat), value, strb);
      end
    endfunction

    static function void init_words(longint unsigned addr, bit [2047:0] words);
      byte unsigned data[$];

      for (int b = 0; b < 256; b++) data.push_back(words[8*b+:8]);
      init_bytes(addr, data);
    endfunction

    static function void init_word32(longint unsigned addr, logic [31:0] value);
      byte unsigned data[$];

      for (int b = 0; b < 4; b++) data.push_back(value[8*b+:8]);
      init_bytes(addr, data);
    endfunction

    static function byte unsigned read_byte(longint unsigned addr);
      bit [255:0] beat = read_beat(addr);
      return beat[8*(addr%32)+:8];
    endfunction

    // Copies the design memory into the model where a failed job left it undefined.
    static function void sync_beat_to_model(longint unsigned addr);
      jnp_dpi_mem_write_beat(longint'(addr & ~longint'(31)), read_beat(addr), '1);
    endfunction

  endclass

endpackage
