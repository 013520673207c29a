// Assertions on the processing elements and the PE array.
module jnp_pe_sva
  import jnp_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear,            // the PE's registered clear
    input logic        [                  1:0] row_valid,
    input logic        [         RING_IDX_W:0] ring_count,
    input logic        [                  1:0] row_writes,
    input logic        [                  1:0] rows_freed,
    input logic                                q_valid,
    input logic        [$clog2(QUEUE_DEPTH):0] queue_count,
    input logic                                word_done,
    input logic                                pop,
    input logic                                head_valid,
    input logic        [            LANES-1:0] zero_map,
    input array_mode_t                         mode,
    input logic        [                  5:0] rows,
    input logic        [    $clog2(LANES)-1:0] slice_first,
    input logic                                acc_bank,
    input logic        [                  1:0] bank_held,
    input logic                                q_pop,
    input logic                                group_last,
    input logic                                top_pass,
    input logic                                skip,
    input logic                                rows_ended,
    input logic                                decision,
    input logic        [                  1:0] undecided,
    input logic        [            LANES-1:0] remaining,
    input logic        [            LANES-1:0] first_row_mask,
    input logic        [            LANES-1:0] second_row_mask,
    input logic                                first_live,
    input logic                                second_live,
    input logic                                first_multiple,
    input logic                                second_multiple,
    input logic        [                  1:0] queue_lg,
    input logic        [                  1:0] mode_lg           // decoded from the head's mode
);

  localparam int CREDIT_W = $clog2(QUEUE_DEPTH) + 2;

  logic [CREDIT_W-1:0] outstanding;  // words received and not yet credited

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // HEAD WORD
  a_queue_lg :
  assert property (head_valid |-> queue_lg == mode_lg)
  else begin
    jnp_sva_pkg::failures++;
    $error("registered element size %0d differs from the head's mode (%0d)", queue_lg, mode_lg);
  end

  // RING
  a_rows_in_order :
  assert property (row_valid[1] |-> row_valid[0])
  else begin
    jnp_sva_pkg::failures++;
    $error("row[1] sent without row[0]");
  end

  a_ring_no_overflow :
  assert property (
      (RING_IDX_W + 2)'(ring_count) + (RING_IDX_W + 2)'(row_writes) <=
      (RING_IDX_W + 2)'(RING_DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("ring overflow: %0d rows held, %0d written", ring_count, row_writes);
  end

  a_ring_no_underflow :
  assert property ((RING_IDX_W + 1)'(rows_freed) <= ring_count)
  else begin
    jnp_sva_pkg::failures++;
    $error("ring freed a row it did not hold");
  end

  // QUEUE
  a_queue_no_overflow :
  assert property (q_valid |-> queue_count < ($clog2(QUEUE_DEPTH) + 1)'(QUEUE_DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("queue word sent to a full queue");
  end

  a_queue_no_underflow :
  assert property (word_done |-> head_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("queue word finished from an empty queue");
  end

  // SKIPPING
  a_zero_never_popped :
  assert property (pop && !mode.diagonal |-> !zero_map[slice_first])
  else begin
    jnp_sva_pkg::failures++;
    $error("slice %0d popped although marked zero", slice_first);
  end

  // WORD FORMAT
  // A diagonal word pairs one row of its own precision, and depthwise layers run in merged order.
  a_high_first_plain :
  assert property (head_valid && mode.high_first |-> !mode.diagonal)
  else begin
    jnp_sva_pkg::failures++;
    $error("diagonal queue word in high-first order");
  end

  a_word_rows :
  assert property (head_valid |-> (mode.high_first ? rows != '0 && rows <= 6'(LANES) :
      rows == (mode.diagonal ? 6'd1 : 6'(LANES >> prec_lg(
      mode.queue_prec
  )))))
  else begin
    jnp_sva_pkg::failures++;
    $error("queue word spans %0d rows", rows);
  end

  a_diagonal_precision :
  assert property (head_valid && mode.diagonal |-> mode.row_prec == mode.queue_prec)
  else begin
    jnp_sva_pkg::failures++;
    $error("diagonal word with different row and queue precisions");
  end

  // The window occupancy flops must always equal the reduction of the map they replace.
  logic [1:0] expect_live;
  logic [1:0] expect_multiple;

  always_comb begin
    expect_live[0] = (remaining & first_row_mask) != '0;
    expect_live[1] = (remaining & second_row_mask) != '0;
    expect_multiple[0] = $countones(remaining & first_row_mask) >= 2;
    expect_multiple[1] = $countones(remaining & second_row_mask) >= 2;
  end

  a_window_occupancy :
  assert property (head_valid |-> {second_live, first_live} == expect_live &&
      {second_multiple, first_multiple} == expect_multiple)
  else begin
    jnp_sva_pkg::failures++;
    $error("window occupancy flops disagree with the remaining map");
  end

  a_pop_into_free_bank :
  assert property (pop |-> !bank_held[acc_bank])
  else begin
    jnp_sva_pkg::failures++;
    $error("slice popped into a held accumulator bank");
  end

  // CREDITS
  // A word returns its credit one cycle after it enters the head, freed words of a dropped group
  // included, so every word received is either waiting or being credited.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) outstanding <= '0;
    else outstanding <= outstanding + CREDIT_W'(q_valid) - CREDIT_W'(q_pop);
  end

  a_credit_balance :
  assert property (outstanding == CREDIT_W'(queue_count) + CREDIT_W'(q_pop))
  else begin
    jnp_sva_pkg::failures++;
    $error("credits returned do not match the words taken: %0d outstanding, %0d waiting",
           outstanding, queue_count);
  end

  // DROPPED GROUP
  a_drop_no_work :
  assert property (skip |-> !pop)
  else begin
    jnp_sva_pkg::failures++;
    $error("slice of a dropped group popped after the drop");
  end

  a_decision_pending :
  assert property (decision |-> undecided != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("drop decision without a group past its top pass");
  end

  a_undecided_bound :
  assert property (undecided <= 2'd2)
  else begin
    jnp_sva_pkg::failures++;
    $error("more than two groups wait for a drop decision");
  end

  a_drop_in_lower_passes :
  assert property (skip |-> !top_pass)
  else begin
    jnp_sva_pkg::failures++;
    $error("dropped group still marked in its top pass");
  end

  a_rows_ended_skipping :
  assert property (rows_ended |-> skip)
  else begin
    jnp_sva_pkg::failures++;
    $error("last row of a group marked freed outside a dropped group");
  end

  a_last_word_after_last_row :
  assert property (skip && word_done |-> !group_last || rows_ended)
  else begin
    jnp_sva_pkg::failures++;
    $error("dropped group closed before its last row was freed");
  end

  function automatic int prec_lg(input prec_e prec);
    return prec == PREC_INT4 ? 0 : prec == PREC_INT8 ? 1 : 2;
  endfunction

endmodule

module jnp_pe_mac_sva
  import jnp_pkg::*;
(
    input logic                        clk,
    input logic                        clear,
    input logic                        add_valid,
    input logic                        add_bank,
    input logic [LANES-1:0][ACC_W-1:0] addend,
    input logic [      1:0]            add_res,
    input logic [      1:0]            bank_final,
    input logic                        copy,         // top-pass sums written to both banks
    input logic                        close_final,  // a closed bank turns final
    input logic                        final_bank,
    input logic                        drain_req,
    input logic                        drain_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (clear); a_no_add_after_final :
  assert property (add_valid |-> !bank_final[add_bank])
  else begin
    jnp_sva_pkg::failures++;
    $error("accumulate into a bank that is already final");
  end

  a_copy_into_free :
  assert property (copy |-> bank_final == '0 || bank_final == 2'(1 << add_bank))
  else begin
    jnp_sva_pkg::failures++;
    $error("top-pass copy into bank %0d, which is final", !add_bank);
  end

  a_final_once :
  assert property (close_final |-> !bank_final[final_bank])
  else begin
    jnp_sva_pkg::failures++;
    $error("bank %0d closed again before it drained", final_bank);
  end

  // The multipliers read the ring macros in every cycle, read or not, so a stage without a pop
  // computes on unknown rows. Only the added values must be known.
  a_addend_known :
  assert property (add_valid |-> !$isunknown({addend, add_res}))
  else begin
    jnp_sva_pkg::failures++;
    $error("unknown value added into accumulator bank %0d: %h", add_bank, addend);
  end

  a_take_requested :
  assert property (drain_take |-> drain_req)
  else begin
    jnp_sva_pkg::failures++;
    $error("drain beat taken from a PE without a final bank");
  end

endmodule

module jnp_pe_array_sva
  import jnp_pkg::*;
#(
    parameter int OUT_DEPTH   = 5,
    parameter int OUT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [1:0] row_valid,
    input logic ring_ok,
    input logic [QUEUE_LANES-1:0] q_valid,
    input logic [QUEUE_LANES-1:0][PE_IDX_W-1:0] q_pe,
    input logic drain_valid,
    input logic drain_ready,
    input drain_beat_t drain_beat,
    input logic drop_valid,
    input logic pe_idle,
    input logic pes_idle,  // every PE idle
    input logic idle_request,  // an idle PE requests a drain
    input logic [QUEUE_LANES:0] stage_valid,  // input stage, rows of any column and lanes
    input logic take_valid,
    input logic column_valid,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic [NUM_PE-1:0] drain_req,  // outputs of the PEs
    input logic [NUM_PE-1:0] drain_last,
    input logic [NUM_PE-1:0] drain_upper,
    input logic [NUM_PE-1:0] drain_top,
    input logic [NUM_PE-1:0] drain_take,
    input logic [NUM_PE-1:0] request_flops,
    input logic [PE_IDX_W-1:0] take_pe,
    input logic take_pe_last,
    input logic take_upper
);

  localparam int LANE_W = $clog2(QUEUE_LANES);

  logic [NUM_PE-1:0] drained;  // PEs whose group of the current tile has fully drained
  logic [NUM_PE-1:0] upper_due;
  logic [NUM_PE-1:0] drained_next;
  logic              accept;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // RING AND QUEUE PROTOCOL
  a_rows_need_ring_ok :
  assert property (row_valid != '0 |-> ring_ok)
  else begin
    jnp_sva_pkg::failures++;
    $error("rows sent while ring_ok is low");
  end

  // The word of PE p travels only on lane p mod 8, because the array routes each lane to the PEs
  // of its own column.
  for (genvar l = 0; l < QUEUE_LANES; l++) begin : g_lane
    a_lane_column :
    assert property (q_valid[l] |-> q_pe[l][LANE_W-1:0] == LANE_W'(l))
    else begin
      jnp_sva_pkg::failures++;
      $error("queue word of PE %0d on lane %0d", q_pe[l], l);
    end
  end

  // STAGE ROOM AND IDLE
  // The beats of both select stages are granted against the free entries of the output queue.
  a_out_room :
  assert property (column_valid |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("drain beat reaches a full output queue");
  end

  // The idle flag leaves the drain pick out, because an idle PE never requests.
  a_idle_no_request :
  assert property (!idle_request)
  else begin
    jnp_sva_pkg::failures++;
    $error("idle PE requests a drain");
  end

  a_idle_empty :
  assert property (pe_idle |-> pes_idle && stage_valid == '0 && !take_valid && !column_valid &&
      out_count == '0 && request_flops == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("pe_idle high with work in the array");
  end

  // DRAIN REQUESTS
  // The pick reads the request flags a cycle late, so a PE may lower its request or change its
  // flags only when its beat is taken.
  logic [NUM_PE-1:0] request_kept;  // requested and not taken in the cycle before
  logic [NUM_PE-1:0] last_kept;
  logic [NUM_PE-1:0] upper_kept;
  logic [NUM_PE-1:0] top_kept;
  logic [NUM_PE-1:0] flags_moved;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) request_kept <= '0;
    else request_kept <= drain_req & ~drain_take;
    last_kept  <= drain_last;
    upper_kept <= drain_upper;
    top_kept   <= drain_top;
  end

  a_request_held :
  assert property ((request_kept & ~drain_req) == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("drain request lowered without a take: %h", request_kept & ~drain_req);
  end

  assign flags_moved = request_kept & ((drain_last ^ last_kept) | (drain_upper ^ upper_kept) |
      (drain_top ^ top_kept));

  a_request_flags_held :
  assert property (flags_moved == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("drain flags changed without a take: %h", flags_moved);
  end

  a_take_matches_pick :
  assert property (take_valid |-> drain_req[take_pe] && drain_last[take_pe] == take_pe_last &&
      drain_upper[take_pe] == take_upper)
  else begin
    jnp_sva_pkg::failures++;
    $error("PE %0d taken on a beat other than the one picked", take_pe);
  end

  // DRAIN HANDSHAKE
  a_drain_held :
  assert property (drain_valid && !drain_ready |=> drain_valid)
  else begin
    jnp_sva_pkg::failures++;
    $error("drain beat withdrawn before ready");
  end

  a_drain_stable :
  assert property (drain_valid && !drain_ready |=> $stable(drain_beat))
  else begin
    jnp_sva_pkg::failures++;
    $error("drain beat changed while waiting for ready");
  end

  // TILE ORDER
  // Each PE drains its group once per tile, the upper beat after the lower one, and tile_last
  // closes the tile on the 64th group. The top-pass round of a high-first tile counts as a tile
  // of its own, and every beat of a round carries the same top_pass.
  logic round_top;

  always_ff @(posedge clk) begin
    if (accept && drained == '0) round_top <= drain_beat.top_pass;
  end

  a_round_top :
  assert property (accept && drained != '0 |-> drain_beat.top_pass == round_top)
  else begin
    jnp_sva_pkg::failures++;
    $error("top-pass and final beats mixed in one drain round");
  end

  assign accept = drain_valid && drain_ready;
  assign drained_next = drained | (NUM_PE'(drain_beat.pe_last) << drain_beat.pe);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drained   <= '0;
      upper_due <= '0;
    end else if (accept) begin
      upper_due[drain_beat.pe] <= !drain_beat.pe_last;
      drained <= drain_beat.tile_last ? '0 : drained_next;
    end
  end

  a_group_once :
  assert property (accept |-> !drained[drain_beat.pe])
  else begin
    jnp_sva_pkg::failures++;
    $error("PE %0d drained twice in one tile", drain_beat.pe);
  end

  a_upper_order :
  assert property (accept |-> drain_beat.upper == upper_due[drain_beat.pe])
  else begin
    jnp_sva_pkg::failures++;
    $error("PE %0d drained its beats out of order", drain_beat.pe);
  end

  a_tile_last :
  assert property (accept |-> drain_beat.tile_last == (drained_next == '1))
  else begin
    jnp_sva_pkg::failures++;
    $error("tile_last does not match the 64th drained group");
  end

  // SPECULATION
  // The decision follows the top round of a high-first tile, and the lower round waits for it.
  logic await_decision;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) await_decision <= 1'b0;
    else if (drop_valid) await_decision <= 1'b0;
    else if (accept && drain_beat.tile_last) await_decision <= drain_beat.top_pass;
  end

  a_decision_after_top :
  assert property (drop_valid |-> await_decision)
  else begin
    jnp_sva_pkg::failures++;
    $error("drop decision outside the gap after a top round");
  end

  a_lower_after_decision :
  assert property (accept |-> !await_decision)
  else begin
    jnp_sva_pkg::failures++;
    $error("beat of PE %0d drained before the decision on the top round", drain_beat.pe);
  end

endmodule

// PROCESSING ELEMENT
bind jnp_pe jnp_pe_sva u_pe_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .row_valid      (row_valid),
    .ring_count     (ring_count),
    .row_writes     (row_writes),
    .rows_freed     (rows_freed),
    .q_valid        (q_valid),
    .queue_count    (queue_count),
    .word_done      (word_done),
    .pop            (pop),
    .head_valid     (head_valid),
    .zero_map       (head.zero_map),
    .mode           (head.mode),
    .rows           (head.rows),
    .slice_first    (slice_first),
    .acc_bank       (acc_bank),
    .bank_held      (bank_held),
    .q_pop          (q_pop),
    .group_last     (head.group_last),
    .top_pass       (top_pass),
    .skip           (skip),
    .rows_ended     (rows_ended),
    .decision       (decision),
    .undecided      (undecided),
    .remaining      (remaining),
    .first_row_mask (first_row_mask),
    .second_row_mask(second_row_mask),
    .first_live     (first_live),
    .second_live    (second_live),
    .first_multiple (first_multiple),
    .second_multiple(second_multiple),
    .queue_lg       (queue_lg),
    .mode_lg        (queue_log(head.mode.high_first, head.mode.queue_prec))
);

bind jnp_pe_mac jnp_pe_mac_sva u_mac_sva (
    .clk        (clk),
    .clear      (clear),
    .add_valid  (s3_valid),
    .add_bank   (s3_bank),
    .addend     (addend),
    .add_res    (s3_res),
    .bank_final (bank_final),
    .copy       (s3_close && s3_top),
    .close_final(s6_close),
    .final_bank (final_bank),
    .drain_req  (drain_req),
    .drain_take (drain_take)
);

// PE ARRAY
bind jnp_pe_array jnp_pe_array_sva #(
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_array_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .row_valid    (ring.row_valid),
    .ring_ok      (ring.ring_ok),
    .q_valid      (ring.q_valid),
    .q_pe         (ring.q_pe),
    .drain_valid  (drain.valid),
    .drain_ready  (drain.ready),
    .drain_beat   (drain.beat),
    .drop_valid   (spec.drop_valid),
    .pe_idle      (ctl.pe_idle),
    .pes_idle     (&pe_idle),
    .idle_request ((pe_idle & pe_req) != '0),
    .stage_valid  ({|stage_row_valid, stage_lane_valid}),
    .take_valid   (take_valid),
    .column_valid (column_valid),
    .out_count    (out_count),
    .drain_req    (pe_req),
    .drain_last   (pe_last),
    .drain_upper  (pe_upper),
    .drain_top    (pe_top),
    .drain_take   (pe_take),
    .request_flops(req_q),
    .take_pe      (take_pe),
    .take_pe_last (take_pe_last),
    .take_upper   (take_upper)
);

// CREDIT LEAK
// An idle PE holds no word, so every credit the distribution network spent on it has come back.
module jnp_pe_credit_sva
  import jnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic q_valid,
    input logic q_pop,
    input logic idle
);

  localparam int CREDIT_W = $clog2(QUEUE_DEPTH) + 2;

  logic [CREDIT_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) outstanding <= '0;
    else outstanding <= outstanding + CREDIT_W'(q_valid) - CREDIT_W'(q_pop);
  end

  idle_no_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n || clear) idle |-> outstanding == '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("idle PE still owes %0d credits", outstanding);
  end

  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      outstanding <= CREDIT_W'(QUEUE_DEPTH))
  else begin
    jnp_sva_pkg::failures++;
    $error("%0d words sent against %0d credits", outstanding, QUEUE_DEPTH);
  end

endmodule

bind jnp_pe jnp_pe_credit_sva u_credit_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .q_valid(q_valid),
    .q_pop  (q_pop),
    .idle   (idle)
);
