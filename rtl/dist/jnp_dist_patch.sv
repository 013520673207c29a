// Patch buffer of the streamed operand and queue-word multicast into the PE queues.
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

    // QUEUE FILL
    output logic [QUEUE_LANES-1:0] q_valid,
    output logic [QUEUE_LANES-1:0][PE_IDX_W-1:0] q_pe,
    output queue_word_t [QUEUE_LANES-1:0] q_word,
    output logic [QUEUE_LANES-1:0] q_active,  // the lane's pixel is in the tile
    input logic [NUM_PE-1:0] q_pop,

    output logic idle
);

  localparam int GROUPS = NUM_PE / QUEUE_LANES;
  localparam int BANK_DEPTH = 2 * PATCH_WORDS / PATCH_BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int CREDIT_W = 3;

  typedef struct packed {
    slice_t [LANES-1:0]    slices;
    logic [LANES-1:0]      zero_map;
    logic [LANES-1:0][1:0] slice_res;
  } entry_t;

  typedef struct packed {
    logic new_block;
    logic tile_end;
  } patch_info_t;

  localparam int ENTRY_W = $bits(entry_t);

  // PATCH BANKS
  logic   [PATCH_BANKS-1:0]                  bank_we;
  logic   [BANK_ADDR_W-1:0]                  bank_waddr;
  entry_t                                    bank_wdata;
  logic                                      bank_re;
  logic   [PATCH_BANKS-1:0][BANK_ADDR_W-1:0] bank_raddr;
  entry_t [PATCH_BANKS-1:0]                  bank_rdata;

  for (genvar k = 0; k < PATCH_BANKS; k++) begin : g_bank
    jnp_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we[k]),
        .waddr(bank_waddr),
        .wdata(bank_wdata),
        .re   (bank_re),
        .raddr(bank_raddr[k]),
        .rdata(bank_rdata[k])
    );
  end

  // HALVES
  // The side that fills or empties a half moves to the other half at its last word,
  // and the full flag follows once that word is in or out of the RAM.
  logic        [1:0] half_full;
  patch_info_t       half_info   [2];
  logic              write_half;
  logic              read_half;
  logic              filled_half;
  logic              write_done;
  logic              read_done;
  logic              issue_half;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      half_full <= '0;
    end else begin
      if (write_done) half_full[filled_half] <= 1'b1;
      if (read_done) half_full[issue_half] <= 1'b0;
    end
  end

  // WRITE ADDRESS
  // Words arrive plane by plane, row by row, and each plane row starts a pitch apart.
  logic [             1:0] plane;
  logic [ PATCH_DIM_W-1:0] row;
  logic [ PATCH_DIM_W-1:0] col;
  logic [PATCH_ADDR_W-1:0] row_start;
  logic [PATCH_ADDR_W-1:0] word_addr;
  logic [ PATCH_DIM_W-1:0] plane_rows;
  logic [ PATCH_DIM_W-1:0] plane_cols;
  logic                    take;
  logic                    live;
  logic [             1:0] next_plane;

  assign plane_rows = plane[1] ? plan.rows_odd : plan.rows_even;
  assign plane_cols = plane[0] ? plan.cols_odd : plan.cols_even;

  assign next_plane = following_plane(plan.stride2, plan.rows_odd, plan.cols_odd, plane);

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign word_in.ready = live && (flush || (plan_ready && !half_full[write_half]));
  assign take = word_in.valid && word_in.ready && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) write_half <= 1'b0;
    else if (take && word_in.meta.last) write_half <= !write_half;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      plane <= '0;
      row <= '0;
      col <= '0;
      row_start <= '0;
      word_addr <= '0;
    end else if (take) begin
      if (word_in.meta.last) begin
        plane <= '0;
        row <= '0;
        col <= '0;
        row_start <= '0;
        word_addr <= '0;
      end else if (col != plane_cols - 1'b1) begin
        col <= col + 1'b1;
        word_addr <= word_addr + 1'b1;
      end else if (row != plane_rows - 1'b1) begin
        col <= '0;
        row <= row + 1'b1;
        row_start <= row_start + PATCH_ADDR_W'(plan.pitch);
        word_addr <= row_start + PATCH_ADDR_W'(plan.pitch);
      end else begin
        col <= '0;
        row <= '0;
        plane <= next_plane;
        row_start <= plan.plane_base[next_plane];
        word_addr <= plan.plane_base[next_plane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && word_in.meta.first) begin
      half_info[write_half] <= '{
          new_block: word_in.meta.tag[TAG_NEW_BLOCK],
          tile_end: word_in.meta.tag[TAG_TILE_END]
      };
    end
  end

  // WRITE PORT
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_we <= '0;
      write_done <= 1'b0;
    end else begin
      bank_we <= take ? PATCH_BANKS'(1) << word_addr[PATCH_BANK_W-1:0] : '0;
      write_done <= take && word_in.meta.last;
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
  logic [ DIM_W-1:0] block_y;
  logic [ DIM_W-1:0] block_x;
  logic              block_seen;
  logic [NUM_PE-1:0] active;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_BLOCK,
    READ_MASK,
    READ_ISSUE
  } read_state_e;

  read_state_e state;
  logic        issue;
  logic        last_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= READ_IDLE;
    end else begin
      case (state)
        READ_IDLE:  if (half_full[read_half]) state <= READ_BLOCK;
        READ_BLOCK: state <= READ_MASK;
        READ_MASK:  state <= READ_ISSUE;
        READ_ISSUE: if (issue && last_issue) state <= READ_IDLE;
        default:    state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_half <= 1'b0;
    else if (issue && last_issue) read_half <= !read_half;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      block_y <= '0;
      block_x <= '0;
      block_seen <= 1'b0;
    end else if (state == READ_BLOCK && half_info[read_half].new_block) begin
      block_seen <= 1'b1;
      if (block_seen) begin
        if (block_x + (DIM_W'(1) << plan.width_log2) >= cfg.out_w) begin
          block_x <= '0;
          block_y <= block_y + (DIM_W'(NUM_PE) >> plan.width_log2);
        end else begin
          block_x <= block_x + (DIM_W'(1) << plan.width_log2);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == READ_MASK) begin
      active <=
          pixel_mask(plan.width_log2, clip_left(cfg.out_h, block_y), clip_left(cfg.out_w, block_x));
    end
  end

  // TAP AND GROUP
  logic [             3:0] kernel_y;
  logic [             3:0] kernel_x;
  logic [             5:0] tap;
  logic [             2:0] group;
  logic [PATCH_ADDR_W-1:0] tap_row;  // patch rows of the tap, times the pitch
  logic [PATCH_ADDR_W-1:0] tap_base;
  logic [    CREDIT_W-1:0] credit                                             [NUM_PE];
  logic [      NUM_PE-1:0] has_credit;
  logic [      NUM_PE-1:0] spend;
  logic                    last_tap;

  assign last_tap   = tap == plan.taps - 1'b1;
  assign last_issue = last_tap && group == 3'(GROUPS - 1);

  always_comb begin
    for (int p = 0; p < NUM_PE; p++) has_credit[p] = credit[p] != '0;
  end

  assign issue = state == READ_ISSUE && &has_credit[int'(group)*QUEUE_LANES+:QUEUE_LANES];
  assign spend = issue ? NUM_PE'({QUEUE_LANES{1'b1}}) << (int'(group) * QUEUE_LANES) : '0;

  // the odd rows and columns of a stride-2 patch live in their own planes
  assign tap_base = plan.plane_base[{kernel_y[0] & plan.stride2, kernel_x[0] & plan.stride2}]
      + tap_row + PATCH_ADDR_W'(kernel_x >> plan.stride2);

  always_ff @(posedge clk) begin
    if (state == READ_MASK) begin
      kernel_y <= '0;
      kernel_x <= '0;
      tap <= '0;
      group <= '0;
      tap_row <= '0;
    end else if (issue) begin
      group <= group + 1'b1;
      if (group == 3'(GROUPS - 1)) begin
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

  // CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PE; p++) credit[p] <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      for (int p = 0; p < NUM_PE; p++) begin
        credit[p] <= credit[p] - CREDIT_W'(spend[p]) + CREDIT_W'(q_pop[p]);
      end
    end
  end

  // READ PIPELINE
  // Issue, bank addresses and RAM read, RAM output register, lane assembly.
  logic   [             2:0] issue_group;
  logic   [PATCH_ADDR_W-1:0] issue_base;
  logic                      issue_last;
  logic                      read_last;
  logic   [             1:0] pipe_valid;
  logic   [             2:0] pipe_group  [2];
  logic   [             2:0] pipe_rotate [2];
  logic                      pipe_last   [2];
  logic   [PATCH_ADDR_W-1:0] first_word;
  entry_t [ PATCH_BANKS-1:0] read_data;
  logic                      data_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[0], issue};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) data_valid <= 1'b0;
    else data_valid <= pipe_valid[1];
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_group <= group;
      issue_base  <= tap_base;
      issue_last  <= half_info[read_half].tile_end && last_tap;
      issue_half  <= read_half;
      read_last   <= last_issue;
    end
  end

  assign first_word = issue_base + plan.group_offset[issue_group];
  assign bank_re = pipe_valid[0];

  // Lane l of a group reads word first_word + lane_offset[l], which sits in bank
  // (first_word + l) mod 8 by the choice of pitch.
  logic [PATCH_BANKS-1:0][PATCH_ADDR_W-1:0] lane_word;

  always_comb begin
    for (int k = 0; k < PATCH_BANKS; k++) begin
      lane_word[k]  = first_word + plan.lane_offset[PATCH_BANK_W'(k)-first_word[PATCH_BANK_W-1:0]];
      bank_raddr[k] = {issue_half, lane_word[k][PATCH_ADDR_W-1:PATCH_BANK_W]};
    end
  end

  // the half is released once its last words are being read
  assign read_done = pipe_valid[0] && read_last;

  always_ff @(posedge clk) begin
    pipe_group[0]  <= issue_group;
    pipe_rotate[0] <= first_word[PATCH_BANK_W-1:0];
    pipe_last[0]   <= issue_last;
    pipe_group[1]  <= pipe_group[0];
    pipe_rotate[1] <= pipe_rotate[0];
    pipe_last[1]   <= pipe_last[0];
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
    base_word.mode.high_first = 1'b0;
    base_word.group_last = pipe_last[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) q_valid <= '0;
    else q_valid <= {QUEUE_LANES{data_valid}};
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      for (int l = 0; l < QUEUE_LANES; l++) begin
        entry_t      entry;
        queue_word_t word;
        logic        pixel;
        entry = read_data[PATCH_BANK_W'(l)+pipe_rotate[1]];
        pixel = active[int'(pipe_group[1])*QUEUE_LANES+l];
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
      && q_valid == '0 && plane == '0 && row == '0 && col == '0;

endmodule
