// Buffers broadcast-operand words, transposes them into ring rows and sums their magnitudes.
module jnp_dist_rows
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       plan_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The plan serves every walker, and each reads its own fields.
    input feed_plan_t plan,
    // verilator lint_on UNUSEDSIGNAL

    jnp_slice_if.dst buffer_in,
    jnp_slice_if.dst upper_in,   // upper lanes of split weight groups

    // RING ROWS
    output logic      [1:0] row_valid,
    output ring_row_t [1:0] row,
    input  logic            ring_ok,

    // MAGNITUDE SUMS
    output logic        mag_valid,
    output logic [ 5:0] mag_index,
    output logic [31:0] mag_value,
    output logic        mag_last,
    input  logic        mag_ready,

    output logic idle
);

  localparam int ROWS_W = 6;
  localparam int BUFFER_WORDS = 32;
  localparam int BUFFER_ADDR_W = 5;
  localparam int HEAD_WORDS = 2;

  // WORD BUFFER
  // Broadcast words wait here ahead of the transposer, so the last words of a super-tile pass
  // the monitor while the ring still holds the tile before them. The words sit in a register
  // file, and only the fields that the transposer reads are kept. A read takes a cycle, so
  // reads run ahead into two head words in flops, and a word that finds the buffer empty goes
  // to the head at once, as in a flop FIFO.
  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0][1:0] elem_res;
    logic [MAG_W-1:0]      mag_sum;
    word_meta_t            meta;
  } buffered_t;

  jnp_slice_if row_in ();

  buffered_t                     in_entry;
  buffered_t                     ram_entry;
  buffered_t                     head_entry;
  logic      [  BUFFER_ADDR_W:0] stored;  // words in the buffer, head flops included
  logic      [  BUFFER_ADDR_W:0] ram_words;  // words in the register file, not yet read
  logic      [BUFFER_ADDR_W-1:0] write_addr;
  logic      [BUFFER_ADDR_W-1:0] read_addr;
  logic      [              1:0] head_words;
  logic                          push;
  logic                          pop;
  logic                          bypass;
  logic                          ram_write;
  logic                          ram_read;
  logic                          reading;

  assign in_entry = '{
          slices: buffer_in.word.slices,
          elem_res: buffer_in.word.elem_res,
          mag_sum: buffer_in.word.mag_sum,
          meta: buffer_in.meta
      };

  assign buffer_in.ready = flush || (rst_n && stored != (BUFFER_ADDR_W + 1)'(BUFFER_WORDS));
  assign push = buffer_in.valid && buffer_in.ready && !flush;
  assign pop = row_in.valid && row_in.ready;
  assign bypass = push && ram_words == '0 && !reading && head_words != 2'(HEAD_WORDS);
  assign ram_write = push && !bypass;
  assign ram_read = !flush && ram_words != '0
      && 3'(head_words) + 3'(reading) - 3'(pop) < 3'(HEAD_WORDS);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stored <= '0;
      ram_words <= '0;
      write_addr <= '0;
      read_addr <= '0;
      reading <= 1'b0;
    end else begin
      stored <= stored + (BUFFER_ADDR_W + 1)'(push) - (BUFFER_ADDR_W + 1)'(pop);
      ram_words <= ram_words + (BUFFER_ADDR_W + 1)'(ram_write) - (BUFFER_ADDR_W + 1)'(ram_read);
      if (ram_write) write_addr <= write_addr + 1'b1;
      if (ram_read) read_addr <= read_addr + 1'b1;
      reading <= ram_read;
    end
  end

  jnp_ram_1r1w #(
      .WIDTH($bits(buffered_t)),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .clk  (clk),
      .we   (ram_write),
      .waddr(write_addr),
      .wdata(in_entry),
      .re   (ram_read),
      .raddr(read_addr),
      .rdata(ram_entry)
  );

  jnp_fifo #(
      .WIDTH($bits(buffered_t)),
      .DEPTH(HEAD_WORDS)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (bypass || reading),
      .in_ready (),
      .in_data  (reading ? ram_entry : in_entry),
      .out_valid(row_in.valid),
      .out_ready(row_in.ready),
      .out_data (head_entry),
      .count    (head_words)
  );

  always_comb begin
    row_in.word = '0;
    row_in.word.slices = head_entry.slices;
    row_in.word.elem_res = head_entry.elem_res;
    row_in.word.mag_sum = head_entry.mag_sum;
    row_in.meta = head_entry.meta;
  end

  // UPPER LANES
  // The upper half of a split weight group comes from the word port. It is written only into
  // a buffer whose lower half has started, so the groups of both ports keep their order.
  localparam int HALF = LANES / 2;
  localparam logic [5:0] HALF_LANES = 6'(HALF);

  buffered_t upper_in_entry;
  buffered_t upper_entry;
  logic      upper_valid;
  logic      upper_ready;
  logic      upper_fifo_ready;

  assign upper_in_entry = '{
          slices: upper_in.word.slices,
          elem_res: upper_in.word.elem_res,
          mag_sum: upper_in.word.mag_sum,
          meta: upper_in.meta
      };

  jnp_fifo #(
      .WIDTH($bits(buffered_t)),
      .DEPTH(2)
  ) u_upper (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (upper_in.valid),
      .in_ready (upper_fifo_ready),
      .in_data  (upper_in_entry),
      .out_valid(upper_valid),
      .out_ready(upper_ready),
      .out_data (upper_entry),
      .count    ()
  );

  assign upper_in.ready = flush || upper_fifo_ready;

  typedef struct packed {
    logic                  mode_w;
    logic [TAG_PART_W-1:0] part;
    logic                  pass_end;
    logic                  tile_end;
  } group_info_t;

  // TRANSPOSER STORAGE
  // A word is written as one column of every row, so a row is read out whole.
  logic        [1:0] full;
  group_info_t       info                                                           [2];
  logic              write_buf;
  logic              read_buf;
  logic        [4:0] read_row;
  logic        [5:0] lane;

  // Mode A broadcasts weights and mode W activations, and the operand bit of a word tells
  // which one it is.
  logic              word_mode_w;
  logic        [2:0] word_elems_log2;  // lanes of the incoming group
  logic        [1:0] slice_log2;  // slices per broadcast element
  logic        [5:0] group_size;
  logic        [5:0] row_lanes;  // lanes that this port writes
  logic              row_split;  // the word is a lower half of a split weight group

  assign word_mode_w = !row_in.meta.operand;
  assign row_split = row_in.meta.operand && !row_in.meta.high_first
      && row_in.meta.position == POSITION_LOWER;
  assign row_lanes = row_split ? HALF_LANES : group_size;
  assign word_elems_log2 = word_mode_w ? plan.act_elems_log2 : plan.wgt_elems_log2;
  assign slice_log2 = 2'(3'd5 - word_elems_log2);
  assign group_size = 6'd1 << word_elems_log2;

  // MAGNITUDES
  logic [31:0] mag_acc                                                                [LANES];
  logic [31:0] mag_out                                                                [LANES];
  logic        mag_uniform;  // every sum of the set is the one in mag_out[0]
  logic        mag_busy;
  logic [ 5:0] mag_count;
  logic [ 5:0] mag_base;
  logic [ 5:0] mag_size;  // sums of the tile
  logic [ 5:0] tile_in_super;
  logic [ 3:0] last_super;

  // WRITE SIDE
  logic        live;
  logic        take;
  logic        sums_end;  // the word closes the pass that is summed
  logic        count_mag;
  logic        room;
  logic [ 1:0] lower_done;  // the lower half of a split group is written
  logic [ 1:0] upper_done;
  logic        upper_sums;  // the upper sums of the tile are complete
  logic        upper_take;
  logic [ 5:0] upper_lane;
  logic        pending_valid;  // buffers whose upper half is still owed, oldest first
  logic        pending_buf;
  logic        pending_next_valid;
  logic        pending_next_buf;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // A word shared by several blocks is summed once, on its first block, and a high-first
  // tile only on its first pass.
  logic first_pass;

  assign first_pass = !row_in.meta.high_first || row_in.meta.position == top_position(
      word_mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2
  );
  assign count_mag = first_pass && (plan.depthwise || row_in.meta.tag[TAG_PART_W-1:0] == '0);

  // The sums of a high-first tile leave after its top pass, so the accumulator unit has them
  // before the first drain round. The stream stalls on the next pass end while a set waits.
  assign sums_end = row_in.meta.last && row_in.meta.pass_end && first_pass;
  assign room = plan_ready && !full[write_buf] && !lower_done[write_buf]
      && !(sums_end && (mag_busy || row_split && !upper_sums));
  assign row_in.ready = live && (flush || room);
  assign take = row_in.valid && row_in.ready && !flush;

  // The upper sums stay put until the lower half of the tile's last group takes them.
  assign upper_ready = flush || pending_valid && !upper_sums;
  assign upper_take = upper_valid && upper_ready && !flush;

  // column of every row that the incoming word fills, by slices per weight element
  slice_t [LANES-1:0]      column_slices[LANES];
  logic   [LANES-1:0]      column_enable[LANES];
  logic   [LANES-1:0][1:0] column_res   [LANES];
  logic   [LANES-1:0]      res_enable   [LANES];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      for (int s = 0; s < LANES; s++) begin
        column_slices[j][s] = row_in.word.slices[j];
        column_enable[j][s] = s == int'(lane);
        if (slice_log2 == 2'd1) begin
          column_slices[j][s] = row_in.word.slices[(2*j+s%2)%LANES];
          column_enable[j][s] = s / 2 == int'(lane) && j < LANES / 2;
        end
        if (slice_log2 == 2'd2) begin
          column_slices[j][s] = row_in.word.slices[(4*j+s%4)%LANES];
          column_enable[j][s] = s / 4 == int'(lane) && j < LANES / 4;
        end

        // The first word of a group clears the residues of the row beyond its own column.
        column_res[j][s] = s == int'(lane[4:0]) ? row_in.word.elem_res[j] : '0;
        res_enable[j][s] = lane == '0 || s == int'(lane[4:0]);

        // depthwise word fills row 0 whole
        if (plan.depthwise) begin
          column_enable[j][s] = j == 0;
          res_enable[j][s] = j == 0;
          if (j == 0) begin
            column_slices[j][s] = row_in.word.slices[s];
            column_res[j][s] = row_in.word.elem_res[s];
          end
        end
      end
    end
  end

  // Upper halves hold one slice per element, so word element j lands in row j.
  logic [LANES-1:0] upper_enable;

  always_comb begin
    for (int s = 0; s < LANES; s++) upper_enable[s] = s == int'(upper_lane);
  end

  // Each buffer is plain flops with static indices. Only the write enable depends on write_buf,
  // because a dynamic buffer index makes synthesis build one memory of both buffers.
  slice_t [1:0][1:0][LANES-1:0]      buffer_slices;  // rows read_row and read_row + 1
  logic   [1:0][1:0][LANES-1:0][1:0] buffer_res;

  for (genvar b = 0; b < 2; b++) begin : gen_buffer
    slice_t [LANES-1:0][LANES-1:0]      store_slices;
    logic   [LANES-1:0][LANES-1:0][1:0] store_res;
    logic                               write;
    logic                               write_upper;

    assign write = take && write_buf == 1'(b);
    assign write_upper = upper_take && pending_buf == 1'(b);

    always_ff @(posedge clk) begin
      for (int j = 0; j < LANES; j++) begin
        for (int s = 0; s < LANES; s++) begin
          if (write && column_enable[j][s]) store_slices[j][s] <= column_slices[j][s];
          if (write && res_enable[j][s]) store_res[j][s] <= column_res[j][s];
          if (write_upper && upper_enable[s]) begin
            store_slices[j][s] <= upper_entry.slices[j];
            store_res[j][s] <= upper_entry.elem_res[j];
          end
        end
      end
    end

    // ROW READ
    for (genvar r = 0; r < 2; r++) begin : gen_read
      assign buffer_slices[b][r] = store_slices[read_row+5'(r)];
      assign buffer_res[b][r] = store_res[read_row+5'(r)];
    end
  end

  always_ff @(posedge clk) begin
    if (take && row_in.meta.last) begin
      info[write_buf] <= '{
          mode_w: word_mode_w,
          part: row_in.meta.tag[TAG_PART_W-1:0],
          pass_end: row_in.meta.pass_end,
          tile_end: row_in.meta.tag[TAG_TILE_END]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_buf <= 1'b0;
      lane <= '0;
    end else if (take) begin
      lane <= row_in.meta.last ? '0 : lane + 1'b1;
      if (row_in.meta.last) write_buf <= !write_buf;
    end
  end

  // OWED UPPER HALVES
  // A lower half that starts owes its buffer an upper half. Each buffer owes at most one,
  // because its next lower half waits until the buffer is complete and read.
  logic owe;
  logic paid;

  assign owe  = take && row_split && lane == '0;
  assign paid = upper_take && upper_entry.meta.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_valid <= 1'b0;
      pending_next_valid <= 1'b0;
    end else if (paid) begin
      pending_valid <= pending_next_valid || owe;
      pending_next_valid <= pending_next_valid && owe;
    end else if (owe) begin
      pending_valid <= 1'b1;
      pending_next_valid <= pending_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (paid) begin
      pending_buf <= pending_next_valid ? pending_next_buf : write_buf;
      pending_next_buf <= write_buf;
    end else if (owe) begin
      if (!pending_valid) pending_buf <= write_buf;
      pending_next_buf <= write_buf;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) upper_lane <= HALF_LANES;
    else if (upper_take) upper_lane <= upper_entry.meta.last ? HALF_LANES : upper_lane + 1'b1;
  end

  // READ SIDE
  logic [       1:0] held;
  logic [ROWS_W-1:0] first_row;
  logic [ROWS_W-1:0] row_count;
  logic [ROWS_W-1:0] offset;
  logic              load;
  logic              two;
  logic [ROWS_W-1:0] advance;
  logic              buffer_done;
  logic [       2:0] common_log2;

  assign common_log2 = plan.act_elems_log2 < plan.wgt_elems_log2 ? plan.act_elems_log2
      : plan.wgt_elems_log2;
  assign row_count = plan.depthwise ? ROWS_W'(1) : ROWS_W'(1) << common_log2;
  assign first_row = plan.depthwise ? '0 : ROWS_W'(info[read_buf].part)
      << (info[read_buf].mode_w ? plan.wgt_elems_log2 : plan.act_elems_log2);
  assign read_row = 5'(first_row + offset);
  assign load = held == 2'b00 || ring_ok;
  assign two = row_count - offset >= ROWS_W'(2);
  assign advance = two ? ROWS_W'(2) : ROWS_W'(1);
  assign buffer_done = load && full[read_buf] && offset + advance == row_count;

  // A split group is complete once both halves are written.
  logic [1:0] lower_end;
  logic [1:0] upper_end;
  logic [1:0] complete;

  for (genvar b = 0; b < 2; b++) begin : gen_halves
    assign lower_end[b] = take && row_in.meta.last && row_split && write_buf == 1'(b);
    assign upper_end[b] = paid && pending_buf == 1'(b);
    assign complete[b]  = (lower_done[b] || lower_end[b]) && (upper_done[b] || upper_end[b]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lower_done <= '0;
      upper_done <= '0;
    end else begin
      lower_done <= (lower_done | lower_end) & ~complete;
      upper_done <= (upper_done | upper_end) & ~complete;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      full <= '0;
      read_buf <= 1'b0;
      offset <= '0;
    end else begin
      full <= full | complete | (take && row_in.meta.last && !row_split ? 2'b01 << write_buf
          : 2'b00);
      if (buffer_done) begin
        full[read_buf] <= 1'b0;
        read_buf <= !read_buf;
        offset <= '0;
      end else if (load && full[read_buf]) begin
        offset <= offset + advance;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) held <= 2'b00;
    else if (load) held <= full[read_buf] ? (two ? 2'b11 : 2'b01) : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (load && full[read_buf]) begin
      for (int r = 0; r < 2; r++) begin
        row[r].slices <= read_buf ? buffer_slices[1][r] : buffer_slices[0][r];
        row[r].elem_res <= read_buf ? buffer_res[1][r] : buffer_res[0][r];
        row[r].group_last <= info[read_buf].tile_end && offset + ROWS_W'(r) + 1'b1 == row_count;
        row[r].pass_last <= info[read_buf].pass_end && offset + ROWS_W'(r) + 1'b1 == row_count;
      end
    end
  end

  assign row_valid = held & {2{ring_ok}};

  // MAGNITUDE SUMS
  // Sums saturate at 2^32-1, which only makes the bound looser.
  function automatic logic [31:0] saturating_add(input logic [31:0] sum,
                                                 input logic [MAG_W-1:0] word_sum);
    logic [32:0] total;
    total = 33'(sum) + 33'(word_sum);
    return total[32] ? '1 : total[31:0];
  endfunction

  logic super_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      tile_in_super <= '0;
      last_super <= '0;
      super_seen <= 1'b0;
    end else if (take && row_in.meta.first && row_in.meta.tag[TAG_FIRST_GROUP]) begin
      super_seen <= 1'b1;
      last_super <= row_in.meta.tag[7:TAG_SUPER_LSB];
      tile_in_super <= super_seen && row_in.meta.tag[7:TAG_SUPER_LSB] == last_super ?
          tile_in_super + 1'b1 : '0;
    end
  end

  // The sums rotate by one place on every word, within the first group_size places, so the sum
  // of the current lane is always at the head. This keeps the lane mux off the adder and feeds
  // the new sum to a few fixed places only. The word is added before count_mag selects the
  // result, which keeps the plan fields off the carry chain.
  logic [5:0] rotate_size;
  logic [31:0] mag_final;
  logic [31:0] mag_next[LANES];

  assign rotate_size = plan.depthwise ? 6'd1 : row_lanes;
  assign mag_final   = !count_mag ? mag_acc[0] : saturating_add(mag_acc[0], row_in.word.mag_sum);

  always_comb begin
    for (int g = 0; g < LANES; g++) begin
      if (g == int'(rotate_size) - 1) mag_next[g] = mag_final;
      else if (g < LANES - 1) mag_next[g] = mag_acc[(g+1)%LANES];
      else mag_next[g] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int g = 0; g < LANES; g++) mag_acc[g] <= '0;
    end else if (take) begin
      for (int g = 0; g < LANES; g++) mag_acc[g] <= sums_end ? '0 : mag_next[g];
    end
  end

  // UPPER SUMS
  // The upper lanes rotate through their own sums in the same way, and the lower half of the
  // tile's last group waits for them.
  logic [31:0] upper_acc[HALF];

  always_ff @(posedge clk) begin
    if (!rst_n || flush || take && sums_end) begin
      for (int g = 0; g < HALF; g++) upper_acc[g] <= '0;
    end else if (upper_take) begin
      for (int g = 0; g < HALF - 1; g++) upper_acc[g] <= upper_acc[g+1];
      upper_acc[HALF-1] <= saturating_add(upper_acc[0], upper_entry.mag_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || take && sums_end) upper_sums <= 1'b0;
    else if (paid && upper_entry.meta.pass_end) upper_sums <= 1'b1;
  end

  // The set closes on the last lane, so the rotated sums are in lane order. A depthwise word
  // holds one tap of every channel of the group, so its sum bounds each of them and every
  // channel gets the group's total from mag_out[0].
  always_ff @(posedge clk) begin
    if (take && sums_end) begin
      for (int g = 0; g < LANES; g++) begin
        mag_out[g] <= row_split && g >= HALF ? upper_acc[g%HALF] : mag_next[g];
      end
      mag_base <= 6'(tile_in_super << word_elems_log2);
      mag_size <= group_size;
    end else if (mag_busy && mag_ready && !mag_uniform) begin
      for (int g = 0; g < LANES; g++) mag_out[g] <= mag_out[(g+1)%LANES];
    end
  end

  // SUM OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mag_busy <= 1'b0;
      mag_uniform <= 1'b0;
      mag_count <= '0;
    end else if (take && sums_end) begin
      mag_busy <= 1'b1;
      mag_uniform <= plan.depthwise;
      mag_count <= '0;
    end else if (mag_busy && mag_ready) begin
      mag_count <= mag_count + 1'b1;
      if (mag_count == mag_size - 1'b1) mag_busy <= 1'b0;
    end
  end

  assign mag_valid = mag_busy;
  assign mag_index = mag_base + mag_count;
  assign mag_value = mag_out[0];
  assign mag_last = mag_busy && mag_count == mag_size - 1'b1;

  assign idle = stored == '0 && full == '0 && held == '0 && !mag_busy && lane == '0
      && !upper_valid && !pending_valid && lower_done == '0 && upper_done == '0 && !upper_sums;

endmodule
