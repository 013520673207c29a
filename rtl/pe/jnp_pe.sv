// Processing element: queue, ring and the zero-slice scheduler in front of the multipliers.
module jnp_pe
  import jnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // RING AND QUEUE FILL
    input  logic        [      1:0] row_valid,
    input  ring_row_t   [      1:0] row,
    input  logic                    q_valid,
    input  queue_word_t             q_word,
    input  logic        [LANES-1:0] q_nonzero,       // decoded from q_word by jnp_pe_decode
    input  logic        [      1:0] q_row_live,
    input  logic        [      1:0] q_row_multiple,
    input  logic                    q_fault,
    output logic                    q_pop,
    output logic                    ring_room,       // eight free rows ahead of this cycle's writes

    // DRAIN
    output logic                              drain_req,
    output logic                              drain_upper,
    output logic                              drain_last,
    output logic                              drain_top,        // partial sums of a top pass
    output logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_values,
    output logic [            1:0]            drain_lane_res,
    output logic [            1:0]            drain_wrap_res,
    output logic                              drain_res_fault,
    input  logic                              drain_take,

    // SPECULATION
    // verilator lint_off UNUSEDSIGNAL
    // Read only with speculation built.
    input logic decision,  // drop decision on the oldest undecided group
    input logic drop,
    // verilator lint_on UNUSEDSIGNAL

    output logic idle
);

  localparam int ROW_W = $bits(ring_row_t);
  localparam int BANK_ROWS = RING_DEPTH / 2;
  localparam int BANK_AW = $clog2(BANK_ROWS);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = RING_IDX_W + 1;
  localparam int ROOM_MIN = 8;
  localparam int SLICE_IDX_W = $clog2(LANES);
  localparam int CURSOR_W = SLICE_IDX_W + 1;

  // A queue word with its skip map, the occupancy of its first two rows and its residue fault, all
  // decoded before the word is routed to its PE.
  typedef struct packed {
    queue_word_t      word;
    logic [LANES-1:0] nonzero;
    logic [1:0]       row_live;      // row 0 and row 1 hold a nonzero slice
    logic [1:0]       row_multiple;  // and hold two or more
    logic             fault;
  } queue_entry_t;

  // CLEAR
  logic clear;  // reset or flush of the cycle before

  // QUEUE
  queue_entry_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_front;
  logic [QUEUE_PTR_W-1:0] queue_tail;
  logic [QUEUE_PTR_W:0] queue_count;  // words waiting behind the head
  queue_entry_t in_entry;
  queue_entry_t next_entry;  // word the head loads next
  logic bypass;  // the incoming word goes straight into the head
  logic head_take;
  queue_word_t head;
  logic head_fault;
  logic head_valid;

  // RING POINTERS
  logic [RING_IDX_W-1:0] ring_wptr;
  logic [RING_IDX_W-1:0] ring_rptr;
  logic [COUNT_W-1:0] ring_count;
  logic [1:0] row_writes;
  logic [RING_DEPTH-1:0] pass_ends;  // pass_last of every row in the ring

  // SCHEDULER STATE
  logic [LANES-1:0] remaining;  // nonzero slices of the head word not yet popped
  logic [CURSOR_W-1:0] word_row;  // rows of the head word already freed
  logic acc_bank;  // bank the open group accumulates into
  logic [1:0] bank_held;  // closed, waiting for the pipeline and the drain
  logic group_open;
  logic top_pass;  // a high-first group is still in its top pass
  logic snap_wait;  // top pass ended, its copy waits for the other bank
  logic skip;  // lower passes of a dropped group, freed without work
  logic rows_ended;  // a skipping group has freed its last row
  logic [1:0] undecided;  // groups past their top pass without a decision
  logic [1:0] bank_release;

  // SCHEDULER DECISION
  logic [1:0] queue_lg;  // log2 of slices per queue element in the head word
  logic [1:0] next_lg;  // the same for the word the head loads next
  logic [1:0] row_lg;
  logic [1:0] step_mask;
  logic high_first;
  logic [LANES-1:0] remaining_after;
  logic [LANES-1:0] remaining_kept;  // remaining map after this cycle's pop
  logic [SLICE_IDX_W-1:0] slice_first;
  logic [LANES-1:0] first_row_mask;  // slices of row word_row of the head word
  logic [LANES-1:0] second_row_mask;
  logic [LANES-1:0] third_row_mask;
  logic [LANES-1:0] fourth_row_mask;
  logic [LANES-1:0] load_first_mask;  // slices of rows 0 and 1 of the next head word
  logic [LANES-1:0] load_second_mask;
  logic first_live;  // remaining slices in the two window rows, kept in flops
  logic second_live;
  logic first_multiple;
  logic second_multiple;
  logic [3:0] kept_live;  // the same for four rows from word_row after this cycle's pop
  logic [3:0] kept_multiple;
  logic in_first;  // a remaining slice lies in the first row of the window
  logic in_second;
  logic left_first;  // and is still there after this cycle's pop
  logic left_second;
  logic can_run;
  logic pop;
  logic pop_ahead;  // popped slice belongs to the second row of the window
  logic run_first;  // rows freed by a working group
  logic run_second;
  logic skip_first;  // rows freed by a skipping group
  logic skip_second;
  logic free_first;
  logic free_second;
  logic [1:0] rows_freed;
  logic word_done;
  logic close;
  logic pass_end;  // the head word ends a pass over the reduction
  logic close_top;
  logic snap;  // the top-pass sums are copied into the other bank
  logic [RING_IDX_W-1:0] read_index;
  slice_t [LANES-1:0] operand_next;
  logic [LANES-1:0][1:0] res_next;

  // STAGE 1
  logic s1_valid;
  logic s1_bank;
  logic s1_ring_bank;
  logic [1:0] s1_shift;
  slice_t [LANES-1:0] s1_operand;
  logic [LANES-1:0][1:0] s1_res;
  logic [1:0] s1_row_lg;
  logic s1_close;
  logic s1_top;
  logic s1_fault;
  logic mac_busy;

  // RING BANKS
  logic write_on;
  logic even_we;
  logic odd_we;
  logic [BANK_AW-1:0] even_waddr;
  logic [BANK_AW-1:0] odd_waddr;
  ring_row_t even_wdata;
  ring_row_t odd_wdata;
  logic [BANK_AW-1:0] write_next;  // bank row after the write pointer's
  ring_row_t even_rdata;
  ring_row_t odd_rdata;

  // REGISTERED CLEAR
  // Reset and flush arrive late through the buffers across the array and fan out to thousands of
  // flops here, so they are registered once at the PE's pin.
  // The PE therefore enters and leaves reset and flush a cycle after the array. That is safe
  // because the array's input stage clears with the array, so no row or queue word arrives while
  // the PE still clears, and because a flush lasts at least four cycles and a reset two, so the
  // network's credit reset drops the credits the PE returns late, and the array's request flops
  // ignore its late requests. The PE is idle from the third cycle of a flush and the array's idle
  // flag from the fourth, the first in which the command processor trusts it.
  always_ff @(posedge clk) clear <= !rst_n || flush;

  // QUEUE STORAGE
  // The head word sits in its own register in front of QUEUE_DEPTH waiting words. A word returns
  // its credit when it enters the head, so the credits count only the waiting words.
  assign in_entry.word = q_word;
  assign in_entry.nonzero = q_nonzero;
  assign in_entry.row_live = q_row_live;
  assign in_entry.row_multiple = q_row_multiple;
  assign in_entry.fault = q_fault;
  assign next_entry = queue_count != '0 ? queue[queue_front] : in_entry;
  assign head_take = (!head_valid || word_done) && (queue_count != '0 || q_valid);
  assign bypass = (!head_valid || word_done) && queue_count == '0;

  always_ff @(posedge clk) begin
    if (q_valid && !bypass && !clear) queue[queue_tail] <= in_entry;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      queue_front <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (q_valid && !bypass) queue_tail <= queue_tail + 1'b1;
      if (head_take && queue_count != '0) queue_front <= queue_front + 1'b1;
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(q_valid && !bypass)
          - (QUEUE_PTR_W + 1)'(head_take && queue_count != '0);
    end
  end

  // HEAD REGISTER
  // The scheduler reads a register rather than a queue mux, and the late word_done only enables
  // the load. The skip map of the head word is the remaining map further down. The element size
  // of the word is registered with it, because its decode from the mode fields selects every lane
  // and missed the clock by 106 ps in the whole block.
  always_ff @(posedge clk) begin
    if (head_take) begin
      head       <= next_entry.word;
      head_fault <= next_entry.fault;
      queue_lg   <= next_lg;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) head_valid <= 1'b0;
    else if (head_take) head_valid <= 1'b1;
    else if (word_done) head_valid <= 1'b0;
  end

  // The credit is returned from a register to keep the scheduler off the credit counters of the
  // distribution network. The head register makes up for the cycle it costs.
  always_ff @(posedge clk) begin
    if (clear) q_pop <= 1'b0;
    else q_pop <= head_take;
  end

  // RING WRITE
  // Consecutive rows always fall into different banks, so both rows of a cycle are written at once.
  assign write_next = ring_wptr[RING_IDX_W-1:1] + 1'b1;
  assign row_writes = 2'(row_valid[0]) + 2'(row_valid[1]);

  // The clear gates only the write enables, because a term in the data select would fan out to
  // every ring bit.
  assign write_on   = !clear && row_valid[0];

  always_comb begin
    if (ring_wptr[0]) begin
      even_we    = write_on && row_valid[1];
      odd_we     = write_on;
      even_waddr = write_next;
      odd_waddr  = ring_wptr[RING_IDX_W-1:1];
      even_wdata = row[1];
      odd_wdata  = row[0];
    end else begin
      even_we    = write_on;
      odd_we     = write_on && row_valid[1];
      even_waddr = ring_wptr[RING_IDX_W-1:1];
      odd_waddr  = ring_wptr[RING_IDX_W-1:1];
      even_wdata = row[0];
      odd_wdata  = row[1];
    end
  end

  // The room is formed from the count alone, because row_valid reaches the PE late across the array.
  // It becomes ring_ok in the array a cycle later, and the rows sent on it pass the array's input
  // stage, so they are written two cycles after the room was seen. The rows written in this cycle
  // and the next were sent on earlier rooms and are not in the count either. With two rows a cycle
  // that is at most six rows, so keeping eight free leaves two rows spare.
  assign ring_room = ring_count <= COUNT_W'(RING_DEPTH - ROOM_MIN);

  // The pass flags stay in flops beside the ring, because a pass can end on a row that is never
  // read when its slices are all zero.
  always_ff @(posedge clk) begin
    if (!clear && row_valid[0]) begin
      pass_ends[ring_wptr] <= row[0].pass_last;
      if (row_valid[1]) pass_ends[ring_wptr+1'b1] <= row[1].pass_last;
    end
  end

  // The multipliers take the ring row straight from the macros in the cycle after the read, so the
  // wrappers keep no copy of it.
  jnp_ram_1r1w #(
      .WIDTH    (ROW_W),
      .DEPTH    (BANK_ROWS),
      .READ_HOLD(1'b0)
  ) u_ring_even (
      .clk  (clk),
      .we   (even_we),
      .waddr(even_waddr),
      .wdata(even_wdata),
      .re   (pop && !read_index[0]),
      .raddr(read_index[RING_IDX_W-1:1]),
      .rdata(even_rdata)
  );

  jnp_ram_1r1w #(
      .WIDTH    (ROW_W),
      .DEPTH    (BANK_ROWS),
      .READ_HOLD(1'b0)
  ) u_ring_odd (
      .clk  (clk),
      .we   (odd_we),
      .waddr(odd_waddr),
      .wdata(odd_wdata),
      .re   (pop && read_index[0]),
      .raddr(read_index[RING_IDX_W-1:1]),
      .rdata(odd_rdata)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      ring_wptr  <= '0;
      ring_rptr  <= '0;
      ring_count <= '0;
    end else begin
      ring_wptr  <= ring_wptr + RING_IDX_W'(row_writes);
      ring_rptr  <= ring_rptr + RING_IDX_W'(rows_freed);
      ring_count <= ring_count + COUNT_W'(row_writes) - COUNT_W'(rows_freed);
    end
  end

  // HEAD WORD FORMAT
  assign high_first = head.mode.high_first;
  assign row_lg = prec_log(head.mode.row_prec);
  assign step_mask = {queue_lg == 2'd2, queue_lg != 2'd0};

  // SLICE SELECTION
  // Rows before word_row hold no remaining slice, so the window of two rows is tested with masks
  // of their slices rather than by comparing slice indices. The popped slice is the lowest one,
  // so it comes from the first row whenever that row holds one.
  assign remaining_after = remaining & (LANES'(prefix_or(PREFIX_W'(remaining))) << 1);
  assign slice_first = first_set(remaining);

  assign in_first = !skip && first_live;
  assign in_second = !skip && second_live;

  // Rows are freed in order, at most two a cycle, and only after they have arrived.
  // The clear is left out, because it clears every register that a pop or a finished word sets.
  assign can_run = head_valid && !bank_held[acc_bank] && !snap_wait;
  assign pop_ahead = !in_first;
  assign pop = can_run && (in_first ? ring_count >= COUNT_W'(1) :
      in_second && ring_count >= COUNT_W'(2));

  assign left_first = in_first && (!pop || first_multiple);
  assign left_second = in_second && (!pop || in_first || second_multiple);

  assign run_first = can_run && !skip && word_row < CURSOR_W'(head.rows) &&
      ring_count >= COUNT_W'(1) && !left_first;
  assign run_second = run_first && word_row + 1'b1 < CURSOR_W'(head.rows) &&
      ring_count >= COUNT_W'(2) && !left_second;
  assign free_first = run_first || skip_first;
  assign free_second = run_second || skip_second;
  assign rows_freed = 2'(free_first) + 2'(free_second);

  // The three possible ends are compared ahead of the late row frees.
  always_comb begin
    if (skip) word_done = can_run && (!head.group_last || rows_ended);
    else if (run_second) word_done = can_run && word_row + CURSOR_W'(2) == CURSOR_W'(head.rows);
    else if (run_first) word_done = can_run && word_row + 1'b1 == CURSOR_W'(head.rows);
    else word_done = can_run && word_row == CURSOR_W'(head.rows);
  end
  assign close = word_done && head.group_last;
  assign read_index = ring_rptr + RING_IDX_W'(pop_ahead);

  // TOP PASS
  // The end of the top pass copies the bank into the other one, which drains the partial sums
  // while the lower passes go on adding to the same bank. The copy needs the other bank free, so
  // the group stops at the end of its top pass until the bank has drained.
  always_comb begin
    if (free_second) pass_end = pass_ends[ring_rptr+1'b1];
    else if (free_first) pass_end = pass_ends[ring_rptr];
    else pass_end = pass_ends[ring_rptr-1'b1];
  end
  assign close_top = word_done && high_first && top_pass && pass_end && !head.group_last;
  assign snap = (close_top || snap_wait) && !bank_held[!acc_bank];

  // DROPPED GROUP
  // A dropped group pops no slice, but its words still pass the head register to return their
  // credits, and its rows are freed as they arrive. The group end closes the bank as usual, and
  // the array drains it as zeros. The next group can finish its top pass before the decision on
  // this one arrives, so a decision stops the lower passes only when it is for the open group.
  //
  // The sequencer may cut the lower passes of a dropped tile short, so words and rows are
  // discarded apart, each up to the one that carries group_last, and the last word waits for the
  // last row. Their counts need not match.
  logic [RING_DEPTH-1:0] group_ends;  // group_last of every row in the ring

  always_ff @(posedge clk) begin
    if (!clear && row_valid[0]) begin
      group_ends[ring_wptr] <= row[0].group_last;
      if (row_valid[1]) group_ends[ring_wptr+1'b1] <= row[1].group_last;
    end
  end

  assign skip_first  = skip && !rows_ended && ring_count >= COUNT_W'(1);
  assign skip_second = skip_first && !group_ends[ring_rptr] && ring_count >= COUNT_W'(2);

  always_ff @(posedge clk) begin
    if (clear) begin
      skip       <= 1'b0;
      rows_ended <= 1'b0;
      undecided  <= '0;
    end else begin
      if (close) skip <= 1'b0;
      else if (decision && drop && !top_pass && undecided == 2'd1) skip <= 1'b1;
      if (close) rows_ended <= 1'b0;
      else if (skip_second) rows_ended <= group_ends[ring_rptr+1'b1];
      else if (skip_first) rows_ended <= group_ends[ring_rptr];
      undecided <= undecided + 2'(close_top) - 2'(decision);
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      word_row   <= '0;
      acc_bank   <= 1'b0;
      bank_held  <= '0;
      group_open <= 1'b0;
      top_pass   <= 1'b1;
      snap_wait  <= 1'b0;
    end else begin
      if (word_done) word_row <= '0;
      else word_row <= word_row + CURSOR_W'(rows_freed);
      if (close) acc_bank <= ~acc_bank;
      snap_wait <= (close_top || snap_wait) && !snap;
      if (word_done) group_open <= !head.group_last;
      if (close) top_pass <= 1'b1;
      else if (close_top) top_pass <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        if (close && acc_bank == 1'(b) || snap && acc_bank != 1'(b)) bank_held[b] <= 1'b1;
        else if (bank_release[b]) bank_held[b] <= 1'b0;
      end
    end
  end

  // A popped slice leaves the map. A new head brings its own map.
  assign remaining_kept = pop ? remaining_after : remaining;

  always_ff @(posedge clk) begin
    if (head_take) remaining <= next_entry.nonzero;
    else remaining <= remaining_kept;
  end

  // ROW MASKS
  // The masks of the two window rows move with word_row, so no shift by word_row is needed.
  assign next_lg = queue_log(next_entry.word.mode.high_first, next_entry.word.mode.queue_prec);

  always_comb begin
    load_first_mask  = ~(LANES'('1) << (1 << next_lg));
    load_second_mask = load_first_mask << (1 << next_lg);
  end

  assign third_row_mask  = second_row_mask << (1 << queue_lg);
  assign fourth_row_mask = second_row_mask << (2 << queue_lg);

  always_ff @(posedge clk) begin
    if (head_take) begin
      first_row_mask  <= load_first_mask;
      second_row_mask <= load_second_mask;
    end else if (free_second) begin
      first_row_mask  <= third_row_mask;
      second_row_mask <= fourth_row_mask;
    end else if (free_first) begin
      first_row_mask  <= second_row_mask;
      second_row_mask <= third_row_mask;
    end
  end

  // WINDOW OCCUPANCY
  // The occupancy of the window rows is kept in flops and its next value is formed for every
  // number of freed rows at once, so the map reduction runs beside the free and load decisions
  // instead of in front of them.
  always_comb begin
    logic [3:0][LANES-1:0] masks;
    masks = {fourth_row_mask, third_row_mask, second_row_mask, first_row_mask};
    for (int r = 0; r < 4; r++) begin
      kept_live[r]     = (remaining_kept & masks[r]) != '0;
      kept_multiple[r] = several(remaining_kept & masks[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      {second_live, first_live}         <= next_entry.row_live;
      {second_multiple, first_multiple} <= next_entry.row_multiple;
    end else if (free_second) begin
      {second_live, first_live}         <= kept_live[3:2];
      {second_multiple, first_multiple} <= kept_multiple[3:2];
    end else if (free_first) begin
      {second_live, first_live}         <= kept_live[2:1];
      {second_multiple, first_multiple} <= kept_multiple[2:1];
    end else begin
      {second_live, first_live}         <= kept_live[1:0];
      {second_multiple, first_multiple} <= kept_multiple[1:0];
    end
  end

  // STAGE 1 OPERANDS
  always_ff @(posedge clk) begin
    if (clear) begin
      s1_valid <= 1'b0;
      s1_close <= 1'b0;
      s1_top   <= 1'b0;
      s1_fault <= 1'b0;
    end else begin
      s1_valid <= pop;
      s1_close <= close || snap;
      s1_top   <= snap;
      s1_fault <= word_done && head_fault;
    end
  end

  // Diagonal lanes take the same digit of their own channel, ordinary lanes share the popped slice.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [SLICE_IDX_W-1:0] source;
      logic [SLICE_IDX_W-1:0] res_source;
      source = (SLICE_IDX_W'(l) & ~SLICE_IDX_W'(step_mask)) | SLICE_IDX_W'(slice_first[1:0]);
      res_source = SLICE_IDX_W'(l << queue_lg) | SLICE_IDX_W'(slice_first[1:0]);
      if (head.mode.diagonal) begin
        operand_next[l] = head.zero_map[source] ? slice_t'(0) : head.slices[source];
        res_next[l]     = head.slice_res[res_source];
      end else begin
        operand_next[l] = head.slices[slice_first];
        res_next[l]     = head.slice_res[slice_first];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop || word_done || snap) begin
      s1_bank      <= acc_bank;
      s1_ring_bank <= read_index[0];
      s1_shift     <= high_first ? head.position : slice_first[1:0] & step_mask;
      s1_row_lg    <= row_lg;
      s1_operand   <= operand_next;
      s1_res       <= res_next;
    end
  end

  // MULTIPLY AND ACCUMULATE
  jnp_pe_mac u_mac (
      .clk            (clk),
      .clear          (clear),
      .in_valid       (s1_valid),
      .in_bank        (s1_bank),
      .in_ring_bank   (s1_ring_bank),
      .in_shift       (s1_shift),
      .in_operand     (s1_operand),
      .in_res         (s1_res),
      .in_row_lg      (s1_row_lg),
      .in_close       (s1_close),
      .in_top         (s1_top),
      .in_fault       (s1_fault),
      .even_rdata     (even_rdata),
      .odd_rdata      (odd_rdata),
      .bank_release   (bank_release),
      .drain_req      (drain_req),
      .drain_upper    (drain_upper),
      .drain_last     (drain_last),
      .drain_top      (drain_top),
      .drain_values   (drain_values),
      .drain_lane_res (drain_lane_res),
      .drain_wrap_res (drain_wrap_res),
      .drain_res_fault(drain_res_fault),
      .drain_take     (drain_take),
      .busy           (mac_busy)
  );

  assign idle = queue_count == '0 && !head_valid && ring_count == '0 && !group_open &&
      bank_held == '0 && !s1_valid && !s1_close && !mac_busy;

  function automatic logic [1:0] prec_log(input prec_e prec);
    case (prec)
      PREC_INT4: return 2'd0;
      PREC_INT8: return 2'd1;
      default:   return 2'd2;
    endcase
  endfunction

  // Lowest set bit by a tree of 2:1 steps, because a priority loop maps to a chain.
  function automatic logic [SLICE_IDX_W-1:0] first_set(input logic [LANES-1:0] bits);
    logic [LANES-1:0] any_level;
    logic [LANES-1:0][SLICE_IDX_W-1:0] index_level;
    any_level   = bits;
    index_level = '0;
    for (int level = 0; level < SLICE_IDX_W; level++) begin
      for (int i = 0; i < (LANES >> (level + 1)); i++) begin
        index_level[i] = any_level[2*i] ? index_level[2*i] :
            index_level[2*i+1] | SLICE_IDX_W'(1 << level);
        any_level[i] = any_level[2*i] || any_level[2*i+1];
      end
    end
    return index_level[0];
  endfunction

  // Two or more bits set, by a tree that carries any and several per node.
  function automatic logic several(input logic [LANES-1:0] bits);
    logic [LANES-1:0] any_level;
    logic [LANES-1:0] several_level;
    any_level = bits;
    several_level = '0;
    for (int level = 0; level < SLICE_IDX_W; level++) begin
      for (int i = 0; i < (LANES >> (level + 1)); i++) begin
        several_level[i] = several_level[2*i] || several_level[2*i+1] ||
            (any_level[2*i] && any_level[2*i+1]);
        any_level[i] = any_level[2*i] || any_level[2*i+1];
      end
    end
    return several_level[0];
  endfunction

  // A high-first word holds one slice per entry, all of the same position.
  function automatic logic [1:0] queue_log(input logic word_high_first, input prec_e queue_prec);
    return word_high_first ? 2'd0 : prec_log(queue_prec);
  endfunction

endmodule
