// Recoder testbench against the recoding rule computed here.
module tb_recoder;
  import jnp_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  jnp_word_if word_if ();
  jnp_slice_if slice_if ();

  jnp_recoder u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (word_if.dst),
      .out  (slice_if.src)
  );

  // STIMULUS LIST
  typedef struct {
    logic [SPAD_WORD_W-1:0] data;
    prec_e                  prec;
    word_meta_t             meta;
  } stim_t;

  stim_t stimuli[$];
  stim_t expected[$];
  int    errors = 0;
  int    checked = 0;
  bit    taken = 1'b0;  // word accepted on the last rising edge

  function automatic void add_word(input logic [SPAD_WORD_W-1:0] data, input prec_e prec);
    stim_t item;
    item.data = data;
    item.prec = prec;
    item.meta = word_meta_t'($urandom);
    stimuli.push_back(item);
  endfunction

  function automatic int bits_of(input prec_e prec);
    return prec == PREC_INT4 ? 4 : prec == PREC_INT8 ? 8 : 16;
  endfunction

  function automatic int element(input logic [SPAD_WORD_W-1:0] data, input prec_e prec,
                                 input int e);
    int b;
    longint raw;
    b   = bits_of(prec);
    raw = 0;
    for (int i = 0; i < b; i++) raw[i] = data[e*b+i];
    if (raw[b-1]) raw = raw - (longint'(1) << b);
    return int'(raw);
  endfunction

  // REFERENCE CHECK
  task automatic check_word(input stim_t item, input slice_word_t got, input word_meta_t got_meta);
    int b;
    int k;
    int elems;
    int mag;
    b = bits_of(item.prec);
    k = b / 4;
    elems = 128 / b;
    mag = 0;
    if (got_meta !== item.meta) begin
      errors++;
      $error("meta %h, expected %h", got_meta, item.meta);
    end
    if (got.prec !== item.prec) begin
      errors++;
      $error("prec %0d, expected %0d", got.prec, item.prec);
    end
    for (int e = 0; e < 32; e++) begin
      int value;
      int rebuilt;
      int carry;
      int want_res;
      if (e < elems) begin
        value = element(item.data, item.prec, e);
        mag += value < 0 ? -value : value;
        rebuilt = 0;
        carry   = 0;
        for (int i = 0; i < k; i++) begin
          int nibble;
          int digit;
          int s;
          s = e * k + i;
          nibble = int'(item.data[s*4+:4]);
          if (nibble >= 8) nibble -= 16;
          digit = nibble + carry;
          carry = int'(item.data[s*4+3]);
          rebuilt += digit * (1 << (4 * i));
          if (int'(got.slices[s]) !== digit) begin
            errors++;
            $error("prec %0d element %0d value %0d digit %0d: slice %0d, expected %0d", item.prec,
                   e, value, i, $signed(got.slices[s]), digit);
          end
          if (got.zero_map[s] !== (digit == 0)) begin
            errors++;
            $error("zero map bit %0d is %b for digit %0d", s, got.zero_map[s], digit);
          end
          if (int'(got.slice_res[s]) !== ((digit % 3) + 3) % 3) begin
            errors++;
            $error("slice residue %0d is %0d for digit %0d", s, got.slice_res[s], digit);
          end
        end
        if (rebuilt !== value) begin
          errors++;
          $error("digits of %0d rebuild %0d", value, rebuilt);
        end
        want_res = ((value % 3) + 3) % 3;
      end else begin
        want_res = 0;
      end
      if (int'(got.elem_res[e]) !== want_res) begin
        errors++;
        $error("prec %0d element %0d residue %0d, expected %0d", item.prec, e, got.elem_res[e],
               want_res);
      end
    end
    if (int'(got.mag_sum) !== mag) begin
      errors++;
      $error("magnitude sum %0d, expected %0d", got.mag_sum, mag);
    end
    checked++;
  endtask

  // DRIVER
  initial begin
    logic [SPAD_WORD_W-1:0] data;

    // every INT4 value in every position
    for (int w = 0; w < 16; w++) begin
      for (int e = 0; e < 32; e++) data[e*4+:4] = 4'(w + e);
      add_word(data, PREC_INT4);
    end

    // every INT8 value, twice in shifted positions
    for (int w = 0; w < 32; w++) begin
      for (int e = 0; e < 16; e++) data[e*8+:8] = 8'(w * 16 + e + (w / 16) * 7 * e);
      add_word(data, PREC_INT8);
    end

    // INT16 corners in every position, then random values
    for (int w = 0; w < 8; w++) begin
      for (int e = 0; e < 8; e++) data[e*16+:16] = (e + w) % 2 == 0 ? 16'h8000 : 16'h7fff;
      add_word(data, PREC_INT16);
    end
    for (int w = 0; w < 200; w++) begin
      for (int e = 0; e < 4; e++) data[e*32+:32] = $urandom;
      add_word(data, PREC_INT16);
    end

    // random words of every precision
    for (int w = 0; w < 300; w++) begin
      for (int e = 0; e < 4; e++) data[e*32+:32] = $urandom;
      add_word(data, prec_e'($urandom_range(0, 2)));
    end

    // Drive on the falling edge and take handshakes on the rising edge. With the driver, sink and
    // checker all on the rising edge, Verilator ordered them differently and skewed the queue.
    word_if.valid = 1'b0;
    word_if.data  = '0;
    word_if.prec  = PREC_INT4;
    word_if.meta  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (stimuli.size() > 0) begin
      @(negedge clk);
      if (!word_if.valid || taken) begin
        taken = 1'b0;
        word_if.valid = stimuli.size() > 0 && $urandom_range(0, 3) != 0;
        if (word_if.valid) begin
          word_if.data = stimuli[0].data;
          word_if.prec = stimuli[0].prec;
          word_if.meta = stimuli[0].meta;
        end
      end
    end
  end

  // INPUT MONITOR
  always @(posedge clk) begin
    if (rst_n && word_if.valid && word_if.ready) begin
      expected.push_back(stimuli.pop_front());
      taken = 1'b1;
    end
  end

  // SINK
  initial begin
    slice_if.ready = 1'b0;
    forever begin
      @(negedge clk);
      slice_if.ready = $urandom_range(0, 3) != 0;
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n && slice_if.valid && slice_if.ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("output word without an input word");
      end else begin
        check_word(expected.pop_front(), slice_if.word, slice_if.meta);
      end
    end
  end

  // END OF TEST
  initial begin
    int cycles;
    cycles = 0;
    wait (rst_n);
    while (stimuli.size() > 0 || expected.size() > 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycles);
    end
    repeat (10) @(posedge clk);
    if (slice_if.valid) begin
      errors++;
      $error("output word left over");
    end
    if (errors == 0 && checked == 556 && jnp_sva_pkg::failures == 0) begin
      $display("TEST PASSED recoder");
    end else begin
      $display("TEST FAILED recoder: %0d errors, %0d words checked, %0d assertion failures",
               errors, checked, jnp_sva_pkg::failures);
    end
    $finish;
  end

endmodule
