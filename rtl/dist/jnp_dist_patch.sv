// Patch buffer of the streamed activations, and queue-word delivery of either streamed operand.
module jnp_dist_patch
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       plan_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The plan and the layer serve every walker, and each reads its own fields.
    input feed_plan_t plan,
    input layer_t     cfg,
    // verilator lint_on UNUSEDSIGNAL

    jnp_slice_if.dst word_in,

    // ODD PATCH ROWS of a split depthwise patch, from the row port
    input  logic        odd_valid,
    output logic        odd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The patch keeps the slices, zero map and slice residues of a word.
    input  slice_word_t odd_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        odd_last,

    // QUEUE FILL
    output logic [QUEUE_LANES-1:0] q_valid,
    output logic [QUEUE_LANES-1:0][PE_IDX_W-1:0] q_pe,
    output queue_word_t [QUEUE_LANES-1:0] q_word,
    output logic [QUEUE_LANES-1:0] q_active,  // the lane's pixel or channel is in the layer
    output logic q_mode_w,  // the lanes of this cycle carry weights
    input logic [NUM_PE-1:0] q_pop,

    output logic idle
);

  localparam int GROUPS = NUM_PE / QUEUE_LANES;
  localparam int BANK_DEPTH = 2 * PATCH_WORDS / PATCH_BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0]      zero_map;
    logic [LANES-1:0][1:0] slice_res;
  } entry_t;

  typedef struct packed {
    logic       new_block;
    logic       tile_end;
    logic       high_first;
    logic [1:0] position;
    logic       hold;        // the half holds every block and serves every tile of the super-tile
    logic       last_chunk;
  } patch_info_t;

  localparam int ENTRY_W = $bits(entry_t);

  // PATCH BANKS
  // copies of pipe_valid[0], one per bank
  (* dont_touch *)logic   [PATCH_BANKS-1:0]                  bank_re;

  logic   [PATCH_BANKS-1:0]                  bank_we;
  logic   [PATCH_BANKS-1:0]                  bank_odd;  // the bank writes the odd-row word
  logic   [BANK_ADDR_W-1:0]                  bank_waddr;
  entry_t                                    bank_wdata;
  logic   [BANK_ADDR_W-1:0]                  odd_waddr;
  logic   [    ENTRY_W-1:0]                  odd_wdata;
  logic   [PATCH_BANKS-1:0][BANK_ADDR_W-1:0] bank_raddr;
  entry_t [PATCH_BANKS-1:0]                  bank_rdata;

  for (genvar k = 0; k < PATCH_BANKS; k++) begin : g_bank
    jnp_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we[k] || bank_odd[k]),
        .waddr(bank_odd[k] ? odd_waddr : bank_waddr),
        .wdata(bank_odd[k] ? entry_t'(odd_wdata) : bank_wdata),
        .re   (bank_re[k]),
        .raddr(bank_raddr[k]),
        .rdata(bank_rdata[k])
    );
  end

  // WEIGHT BUFFER SIDE
  logic                                weights_ready;
  logic                                weights_idle;
  logic [     NUM_PE-1:0]              weights_spend;
  logic                                weights_valid;
  logic [            2:0]              weights_group;
  logic [PATCH_BANKS-1:0][ENTRY_W-1:0] weights_entry;
  logic [PATCH_BANKS-1:0]              weights_active;
  logic                                weights_last;
  logic                                weights_high_first;
  logic [            1:0]              weights_position;

  // HIGH-FIRST REPACKING
  // A high-first word holds digit p of each element of the streamed word, element i in
  // slice i, and marks the slices past the last element as zero.
  function automatic entry_t digits(input entry_t entry, input logic [2:0] elements_log2,
                                    input logic [1:0] position);
    entry_t picked;
    logic [1:0] slices_log2;
    slices_log2 = 2'(3'd5 - elements_log2);
    picked = '{slices: '0, zero_map: '1, slice_res: '0};
    for (int i = 0; i < LANES; i++) begin
      logic [4:0] source;
      source = 5'((i << slices_log2) | int'(position));
      if (i < (1 << elements_log2)) begin
        picked.slices[i] = entry.slices[source];
        picked.zero_map[i] = entry.zero_map[source];
        picked.slice_res[i] = entry.slice_res[source];
      end
    end
    return picked;
  endfunction

  // HALVES
  // The side that fills or empties a half moves to the other half at its last word,
  // and the full flag follows once that word is in or out of the RAM. A split patch fills
  // a half from both write paths, and the half is full once both have written their last
  // word.
  logic        [1:0] half_full;
  patch_info_t       half_info       [2];
  logic              write_half;
  logic              read_half;
  logic              filled_half;
  logic              write_done;
  logic              read_done;
  logic              issue_half;
  logic              split;
  logic              odd_half;
  logic              odd_filled_half;
  logic              odd_write_done;

  // A path that has written its rows of a half waits here for the other one.
  logic        [1:0] word_written;
  logic        [1:0] odd_written;
  logic        [1:0] word_in_half;
  logic        [1:0] odd_in_half;

  assign split = split_patch(plan.depthwise, plan.rows_even);

  assign word_in_half = word_written | (write_done ? 2'b01 << filled_half : 2'b00);
  assign odd_in_half = odd_written | (odd_write_done ? 2'b01 << odd_filled_half : 2'b00);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      half_full <= '0;
      word_written <= '0;
      odd_written <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (word_in_half[h] && (odd_in_half[h] || !split)) begin
          half_full[h] <= 1'b1;
          word_written[h] <= 1'b0;
          odd_written[h] <= 1'b0;
        end else begin
          word_written[h] <= word_in_half[h];
          odd_written[h]  <= odd_in_half[h];
        end
      end
      if (read_done) half_full[issue_half] <= 1'b0;
    end
  end

  // WRITE ADDRESS
  logic [PATCH_ADDR_W-1:0] word_addr;
  logic [             1:0] next_plane;
  logic                    row_end;
  logic                    block_start;
  logic                    take;
  logic                    live;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Mode W words bypass the patch and go straight to their PE, or into the weight buffer
  // when they are held, but only once every word of the earlier mode A tiles has left, so
  // each queue keeps tile order.
  logic                word_mode_w;
  logic                word_held;
  logic                word_marker;
  logic                marker_ready;
  logic                direct_ok;
  logic                direct_take;
  logic                fill_ok;
  logic                mode_w_take;
  logic [PE_IDX_W-1:0] direct_pe;
  logic                patch_empty;

  assign word_mode_w = word_in.meta.operand;
  assign word_held = word_in.meta.tag[TAG_HOLD_WEIGHTS];
  assign word_in.ready = live && (flush || (plan_ready && (word_mode_w ? (word_held ? fill_ok
      : direct_ok) : word_marker ? marker_ready
      : !half_full[write_half] && !word_written[write_half])));
  assign take = word_in.valid && word_in.ready && !flush && !word_mode_w && !word_marker;
  assign mode_w_take = word_in.valid && word_in.ready && !flush && word_mode_w;
  assign direct_take = mode_w_take && !word_held;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) write_half <= 1'b0;
    else if (take && word_in.meta.last) write_half <= !write_half;
  end

  // PASS MARKERS
  // A high-first tile of a layer that holds its patch fills a half with its top pass and
  // then sends one marker for each pass and block it walks after that. The half issues the
  // block of each marker again, repacked to the marker's position, and is released after the
  // marker that ends the tile. The queue takes every marker of a tile, so the next tile's top
  // pass is fetched while the lower passes of this one are issued.
  localparam int MARKER_DEPTH = 32;

  typedef struct packed {
    logic [1:0] position;
    logic       tile_end;
  } marker_t;

  logic    marker_valid;
  logic    marker_pop;
  marker_t marker_in;
  marker_t marker;

  logic    [1:0] top_pass;

  assign top_pass = top_position(plan.act_elems_log2);
  assign word_marker = !word_mode_w && word_in.meta.high_first && word_in.meta.tag[TAG_HOLD]
      && word_in.meta.position != top_pass;
  assign marker_in.position = word_in.meta.position;
  assign marker_in.tile_end = word_in.meta.tag[TAG_TILE_END];

  jnp_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(MARKER_DEPTH)
  ) u_markers (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (word_in.valid && word_marker && plan_ready && live && !flush),
      .in_ready (marker_ready),
      .in_data  (marker_in),
      .out_valid(marker_valid),
      .out_ready(marker_pop),
      .out_data (marker),
      .count    ()
  );

  jnp_dist_walker #(
      .ODD_ROWS(1'b0)
  ) u_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .plan       (plan),
      .split      (split),
      .take       (take),
      .last       (word_in.meta.last),
      .addr       (word_addr),
      .next_plane (next_plane),
      .row_end    (row_end),
      .block_start(block_start)
  );

  always_ff @(posedge clk) begin
    if (take && word_in.meta.first) begin
      half_info[write_half] <= '{
          new_block: word_in.meta.tag[TAG_NEW_BLOCK],
          tile_end: word_in.meta.tag[TAG_TILE_END],
          high_first: word_in.meta.high_first,
          position: word_in.meta.position,
          hold: word_in.meta.tag[TAG_HOLD],
          last_chunk: word_in.meta.tag[TAG_LAST_CHUNK]
      };
    end
  end

  // ODD ROW WRITE PATH
  logic odd_take;
  logic odd_idle;

  jnp_dist_patch_odd #(
      .ENTRY_W    (ENTRY_W),
      .BANK_ADDR_W(BANK_ADDR_W)
  ) u_odd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .plan       (plan),
      .split      (split),
      .open       (live && plan_ready),
      .half_busy  (half_full | odd_written),
      .word_half  (write_half),
      .word_take  (take),
      .word_bank  (word_addr[PATCH_BANK_W-1:0]),
      .in_valid   (odd_valid),
      .in_ready   (odd_ready),
      .in_entry   ({odd_word.slices, odd_word.zero_map, odd_word.slice_res}),
      .in_last    (odd_last),
      .take       (odd_take),
      .half       (odd_half),
      .filled_half(odd_filled_half),
      .write_done (odd_write_done),
      .bank_we    (bank_odd),
      .waddr      (odd_waddr),
      .wdata      (odd_wdata),
      .idle       (odd_idle)
  );

  // WRITE PORTS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_we <= '0;
      write_done <= 1'b0;
    end else begin
      bank_we <= take ? PATCH_BANKS'(1) << word_addr[PATCH_BANK_W-1:0] : '0;
      write_done <= take && word_in.meta.last;
    end
  end

  // BLOCKS OF A HELD HALF
  // A held half is read while it fills, one block behind the write side, so the first tile
  // of a super-tile does not wait for the patches of all blocks.
  logic                    block_end;
  logic                    streaming;  // a held half is being filled
  logic [PATCH_ADDR_W-1:0] blocks_written;

  assign block_end = take && next_plane == '0 && row_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      streaming <= 1'b0;
      blocks_written <= '0;
    end else begin
      if (take)
        streaming <= !word_in.meta.last && (word_in.meta.first ? word_in.meta.tag[TAG_HOLD]
          : streaming);
      if (take && word_in.meta.first) blocks_written <= PATCH_ADDR_W'(block_end);
      else if (block_end) blocks_written <= blocks_written + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      filled_half <= write_half;
      bank_waddr <= {write_half, word_addr[PATCH_ADDR_W-1:PATCH_BANK_W]};
      bank_wdata <= '{
          slices: word_in.word.slices,
          zero_map: word_in.word.zero_map,
          slice_res: word_in.word.slice_res
      };
    end
  end

  // PIXEL BLOCK OF THE TILE
  logic [NUM_PE-1:0] active;
  logic              block_step;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_BLOCK,
    READ_MASK,
    READ_ISSUE,
    READ_UNIT
  } read_state_e;

  read_state_e       state;
  logic              issue;
  logic              last_issue;
  logic              chain;  // the last issue of a half goes straight on to the next one
  logic              half_end;  // the last issue of a half, after every pass it serves
  logic              pass_held;  // the half holds the top pass of a high-first tile
  logic              replaying;  // a lower-pass block of such a half is being issued
  logic              unit_end;  // and its marker ends the tile
  logic        [1:0] unit_position;

  // A full half that is not held follows the last issue of the half before without the two
  // setup states, which would cost 3 of the 72 cycles of an 8x8 depthwise 3x3 tile. The
  // masks of the present and the next block position are kept ready for it.
  assign chain = half_full[!read_half] && weights_idle && !half_info[!read_half].hold;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= READ_IDLE;
    end else begin
      case (state)
        READ_IDLE: begin
          if ((half_full[read_half] || streaming && write_half == read_half) && weights_idle) begin
            state <= READ_BLOCK;
          end
        end
        READ_BLOCK: state <= READ_MASK;
        READ_MASK:  state <= READ_ISSUE;
        READ_ISSUE: begin
          if (issue && last_issue && !half_end) state <= READ_UNIT;
          else if (issue && half_end && !chain) state <= READ_IDLE;
        end
        READ_UNIT:  if (marker_valid) state <= READ_ISSUE;
        default:    state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_half <= 1'b0;
    else if (issue && half_end) read_half <= !read_half;
  end

  assign block_step = state == READ_BLOCK && half_info[read_half].new_block
      || issue && half_end && chain && half_info[!read_half].new_block
      || mode_w_take && word_in.meta.first && word_in.meta.tag[TAG_NEW_BLOCK];

  jnp_dist_pixels u_pixels (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .plan      (plan),
      .cfg       (cfg),
      .step      (block_step),
      .load      (state == READ_MASK),
      .chain     (issue && half_end && chain),
      .chain_step(half_info[!read_half].new_block),
      .active    (active)
  );

  // TAP AND GROUP
  logic [             3:0] kernel_y;
  logic [             3:0] kernel_x;
  logic [             5:0] tap;
  logic [             2:0] group;
  logic [PATCH_ADDR_W-1:0] tap_row;  // patch rows of the tap, times the pitch
  logic [PATCH_ADDR_W-1:0] tap_base;
  logic [      NUM_PE-1:0] has_credit;
  logic [      NUM_PE-1:0] spend;
  logic                    last_tap;
  logic [PATCH_ADDR_W-1:0] read_block;  // block of a held half
  logic [PATCH_ADDR_W-1:0] read_base;
  logic [             3:0] replay;  // tile of the super-tile served by a held half
  logic [             3:0] replays;
  logic                    held;
  logic                    last_read_block;
  logic                    block_at_end;
  logic [PATCH_ADDR_W-1:0] final_base;  // first word of the last block
  logic                    last_replay;
  logic                    block_ready;  // the block to read is in the RAM

  assign held = half_info[read_half].hold;
  assign pass_held = held && half_info[read_half].high_first;
  assign last_tap = tap == plan.taps - 1'b1;
  assign block_at_end = read_block == PATCH_ADDR_W'(plan.blocks - 1'b1);
  assign last_read_block = !held || replaying || block_at_end;
  assign last_replay = !held || replay == replays;
  assign last_issue = last_tap && group == 3'(GROUPS - 1) && last_read_block && last_replay;
  assign half_end = last_issue && (!pass_held || replaying && unit_end);
  assign marker_pop = state == READ_UNIT && marker_valid;

  assign block_ready = half_full[read_half] || blocks_written > read_block;
  assign issue = state == READ_ISSUE && block_ready
      && &has_credit[int'(group)*QUEUE_LANES+:QUEUE_LANES];
  assign spend = issue ? NUM_PE'({QUEUE_LANES{1'b1}}) << (int'(group) * QUEUE_LANES)
      : direct_take ? NUM_PE'(1) << direct_pe : weights_spend;

  // the odd rows and columns of a stride-2 patch live in their own planes
  assign tap_base = read_base
      + plan.plane_base[{kernel_y[0] & plan.stride2, kernel_x[0] & plan.stride2}]
      + tap_row + PATCH_ADDR_W'(kernel_x >> plan.stride2);

  // A held half is issued once for every tile of the super-tile, the last channel range
  // having fewer of them, and a held top pass once for its own tile.
  always_ff @(posedge clk) begin
    if (state == READ_MASK) begin
      replays <= half_info[read_half].high_first ? '0 : half_info[read_half].last_chunk ?
          4'(((plan.channels - 1'b1) & DIM_W'(NUM_PE - 1)) >> plan.wgt_elems_log2)
          : 4'((NUM_PE >> plan.wgt_elems_log2) - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (state == READ_MASK) begin
      kernel_y <= '0;
      kernel_x <= '0;
      tap <= '0;
      group <= '0;
      tap_row <= '0;
      read_block <= '0;
      read_base <= '0;
      replay <= '0;
    end else if (marker_pop) begin
      // a tile cut by its decision skips to the last block of pass 0
      if (marker.tile_end) begin
        read_block <= PATCH_ADDR_W'(plan.blocks - 1'b1);
        read_base  <= final_base;
      end
    end else if (issue) begin
      group <= group + 1'b1;
      if (group == 3'(GROUPS - 1) && last_tap) begin
        kernel_y <= '0;
        kernel_x <= '0;
        tap <= '0;
        tap_row <= '0;
        if (held && !block_at_end) begin
          read_block <= read_block + 1'b1;
          read_base  <= read_base + plan.block_words;
        end else begin
          read_block <= '0;
          read_base  <= '0;
        end
        if (last_read_block && !replaying) begin
          replay <= half_end && chain || pass_held ? '0 : replay + 1'b1;
        end
      end else if (group == 3'(GROUPS - 1)) begin
        tap <= tap + 1'b1;
        if (kernel_x == cfg.kernel_w - 1'b1) begin
          kernel_x <= '0;
          kernel_y <= kernel_y + 1'b1;
          if (!plan.stride2 || kernel_y[0]) tap_row <= tap_row + PATCH_ADDR_W'(plan.pitch);
        end else begin
          kernel_x <= kernel_x + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && block_at_end) final_base <= read_base;
    if (marker_pop) begin
      unit_position <= marker.position;
      unit_end <= marker.tile_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) replaying <= 1'b0;
    else if (marker_pop) replaying <= 1'b1;
    else if (state == READ_MASK || issue && half_end) replaying <= 1'b0;
  end

  // CREDITS
  jnp_dist_credits u_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .spend     (spend),
      .q_pop     (q_pop),
      .has_credit(has_credit)
  );

  // READ PIPELINE
  // Issue, bank addresses and RAM read, RAM output register, lane assembly.
  logic [2:0] issue_group;
  logic issue_last;
  logic issue_high_first;
  logic [1:0] issue_position;
  logic read_last;
  logic [1:0] pipe_valid;
  logic [2:0] pipe_group[2];
  logic [2:0] pipe_rotate[2];
  logic pipe_last[2];
  logic pipe_high_first[2];
  logic [1:0] pipe_position[2];
  logic [QUEUE_LANES-1:0] issue_pixels;
  logic [QUEUE_LANES-1:0] pipe_pixels[2];
  logic [PATCH_ADDR_W-1:0] group_word;  // first word of the group being issued
  logic [PATCH_ADDR_W-1:0] first_word;
  logic [PATCH_BANKS-1:0][PATCH_ADDR_W-1:0] bank_offset;  // lane offset read by each bank
  entry_t [PATCH_BANKS-1:0] read_data;
  logic data_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[0], issue};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) data_valid <= 1'b0;
    else data_valid <= pipe_valid[1];
  end

  // Lane l of a group reads word first_word + lane_offset[l], which sits in bank
  // (first_word + l) mod 8 by the choice of pitch. The first word and the offset that each
  // bank reads are formed at the issue, so the read cycle holds a single add before the RAM.
  assign group_word = tap_base + plan.group_offset[group];

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_group  <= group;
      issue_pixels <= active[int'(group)*QUEUE_LANES+:QUEUE_LANES];
      first_word   <= group_word;
      for (int k = 0; k < PATCH_BANKS; k++) begin
        bank_offset[k] <= plan.lane_offset[PATCH_BANK_W'(k)-group_word[PATCH_BANK_W-1:0]];
      end
      issue_last <= (replaying ? unit_end : half_info[read_half].tile_end) && last_tap
          && last_read_block;
      issue_high_first <= half_info[read_half].high_first;
      issue_position <= replaying ? unit_position : half_info[read_half].position;
      issue_half <= read_half;
      read_last <= half_end;
    end
  end

  // Every bank takes its read enable from its own copy of the issue stage flag. With the one flag
  // on the enables of all the bank macros, the issue and credit logic saw it more than 1 ns late
  // in the timing of the whole block.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) bank_re <= '0;
    else bank_re <= {PATCH_BANKS{issue}};
  end

  logic [PATCH_BANKS-1:0][PATCH_ADDR_W-1:0] lane_word;

  always_comb begin
    for (int k = 0; k < PATCH_BANKS; k++) begin
      lane_word[k]  = first_word + bank_offset[k];
      bank_raddr[k] = {issue_half, lane_word[k][PATCH_ADDR_W-1:PATCH_BANK_W]};
    end
  end

  // the half is released once its last words are being read
  assign read_done = pipe_valid[0] && read_last;

  always_ff @(posedge clk) begin
    pipe_group[0] <= issue_group;
    pipe_pixels[0] <= issue_pixels;
    pipe_pixels[1] <= pipe_pixels[0];
    pipe_rotate[0] <= first_word[PATCH_BANK_W-1:0];
    pipe_last[0] <= issue_last;
    pipe_high_first[0] <= issue_high_first;
    pipe_position[0] <= issue_position;
    pipe_high_first[1] <= pipe_high_first[0];
    pipe_position[1] <= pipe_position[0];
    pipe_group[1] <= pipe_group[0];
    pipe_rotate[1] <= pipe_rotate[0];
    pipe_last[1] <= pipe_last[0];
    if (pipe_valid[1]) read_data <= bank_rdata;
  end

  // LANE ASSEMBLY
  queue_word_t base_word;

  always_comb begin
    base_word = '0;
    base_word.rows = plan.depthwise ? 6'd1 : 6'd1 << plan.act_elems_log2;
    base_word.position = '0;
    base_word.mode.row_prec = plan.wgt_prec;
    base_word.mode.queue_prec = plan.act_prec;
    base_word.mode.diagonal = plan.depthwise;
    base_word.mode.high_first = pipe_high_first[1];
    base_word.position = pipe_position[1];
    base_word.group_last = pipe_last[1];
  end

  // DIRECT WORDS
  // patch_empty is registered from the next state of the read side: no issue, no word in the
  // read pipeline, no half about to fill and the read side staying idle.
  logic patch_empty_next;

  assign patch_empty_next = state == READ_IDLE && half_full == '0 && !write_done
      && pipe_valid == '0 && !(streaming && write_half == read_half && weights_idle)
      && !(take && word_in.meta.last) && word_written == '0 && odd_written == '0 && odd_idle
      && !(odd_take && odd_last) && !marker_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) patch_empty <= 1'b1;
    else patch_empty <= patch_empty_next;
  end

  assign direct_ok = patch_empty && weights_idle && has_credit[direct_pe];
  assign fill_ok   = patch_empty && weights_ready;

  // HELD WEIGHTS
  // The buffer issues only while no mode A word is on its way, and the patch waits for the
  // buffer to drain, so mode A and mode W words reach every queue in tile order.
  jnp_dist_weights #(
      .ENTRY_W(ENTRY_W)
  ) u_weights (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .plan(plan),
      .fill_valid  (word_in.valid && word_mode_w && word_held && patch_empty && plan_ready
          && live && !flush),
      .fill_ready(weights_ready),
      .fill_entry({word_in.word.slices, word_in.word.zero_map, word_in.word.slice_res}),
      .fill_channel(word_in.meta.tag[TAG_CHANNEL]),
      .fill_high_first(word_in.meta.high_first),
      .allowed(state == READ_IDLE && pipe_valid == '0 && !data_valid),
      .has_credit(has_credit),
      .spend(weights_spend),
      .out_valid(weights_valid),
      .out_group(weights_group),
      .out_entry(weights_entry),
      .out_active(weights_active),
      .out_last(weights_last),
      .out_high_first(weights_high_first),
      .out_position(weights_position),
      .idle(weights_idle)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) direct_pe <= '0;
    else if (direct_take) direct_pe <= word_in.meta.last ? '0 : direct_pe + 1'b1;
  end

  queue_word_t direct_word;

  always_comb begin
    entry_t packed_entry;
    packed_entry = '{
        slices: word_in.word.slices,
        zero_map: word_in.word.zero_map,
        slice_res: word_in.word.slice_res
    };
    if (word_in.meta.high_first) begin
      packed_entry = digits(packed_entry, plan.wgt_elems_log2, word_in.meta.position);
    end
    direct_word = '0;
    direct_word.slices = packed_entry.slices;
    direct_word.zero_map = packed_entry.zero_map;
    direct_word.slice_res = packed_entry.slice_res;
    direct_word.mode.high_first = word_in.meta.high_first;
    direct_word.position = word_in.meta.position;
    direct_word.rows = 6'd1 << plan.wgt_elems_log2;
    direct_word.mode.row_prec = plan.act_prec;
    direct_word.mode.queue_prec = plan.wgt_prec;
    direct_word.group_last = word_in.meta.tag[TAG_TILE_END];
  end

  queue_word_t held_word;

  always_comb begin
    held_word = '0;
    held_word.rows = 6'd1 << plan.wgt_elems_log2;
    held_word.mode.row_prec = plan.act_prec;
    held_word.mode.queue_prec = plan.wgt_prec;
    held_word.group_last = weights_last;
    held_word.mode.high_first = weights_high_first;
    held_word.position = weights_position;
  end

  // A direct word waits a cycle in its own register, which is loaded every cycle, so the take
  // steers only the lane flags on its way to the queue words. Mode A and held words reach the
  // lanes at least three cycles after the patch was last empty, so the slot is free.
  logic        [QUEUE_LANES-1:0] direct_lanes;  // lane of the waiting direct word
  logic                          direct_valid;
  logic        [   PE_IDX_W-1:0] direct_word_pe;
  logic                          direct_active;
  queue_word_t                   direct_word_held;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) direct_lanes <= '0;
    else direct_lanes <= direct_take ? QUEUE_LANES'(1) << direct_pe[PATCH_BANK_W-1:0] : '0;
  end

  assign direct_valid = direct_lanes != '0;

  always_ff @(posedge clk) begin
    direct_word_pe <= direct_pe;
    direct_active <= word_in.meta.tag[TAG_CHANNEL];
    direct_word_held <= direct_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) q_valid <= '0;
    else if (direct_valid) q_valid <= direct_lanes;
    else q_valid <= {QUEUE_LANES{data_valid || weights_valid}};
  end

  always_ff @(posedge clk) begin
    if (direct_valid || weights_valid) q_mode_w <= 1'b1;
    else if (data_valid) q_mode_w <= 1'b0;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < QUEUE_LANES; l++) begin
      entry_t      entry;
      queue_word_t word;
      logic        pixel;
      if (direct_lanes[l]) begin
        q_pe[l] <= direct_word_pe;
        q_active[l] <= direct_active;
        q_word[l] <= direct_word_held;
      end else if (weights_valid) begin
        entry = weights_entry[l];
        if (weights_high_first) entry = digits(entry, plan.wgt_elems_log2, weights_position);
        word = held_word;
        word.slices = entry.slices;
        word.zero_map = entry.zero_map;
        word.slice_res = entry.slice_res;
        q_pe[l] <= PE_IDX_W'(int'(weights_group) * QUEUE_LANES + l);
        q_active[l] <= weights_active[l];
        q_word[l] <= word;
      end else if (data_valid) begin
        entry = read_data[PATCH_BANK_W'(l)+pipe_rotate[1]];
        pixel = pipe_pixels[1][l];
        if (pipe_high_first[1]) entry = digits(entry, plan.act_elems_log2, pipe_position[1]);
        word = base_word;
        word.slices = pixel ? entry.slices : '0;
        word.zero_map = pixel ? entry.zero_map : '1;
        word.slice_res = pixel ? entry.slice_res : '0;
        q_pe[l] <= PE_IDX_W'(int'(pipe_group[1]) * QUEUE_LANES + l);
        q_active[l] <= pixel;
        q_word[l] <= word;
      end
    end
  end

  assign idle = half_full == '0 && state == READ_IDLE && pipe_valid == '0 && !data_valid
      && !direct_valid && q_valid == '0 && block_start && weights_idle
      && word_written == '0 && odd_written == '0 && odd_idle && !marker_valid;

endmodule
