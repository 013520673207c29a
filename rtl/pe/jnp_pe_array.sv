// Array of 64 processing elements with ring flow control and the drain arbiter.
module jnp_pe_array
  import jnp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          jnp_ctl_if.pe   ctl,
          jnp_ring_if.pe  ring,
          jnp_drain_if.pe drain,
          jnp_spec_if.pe  spec
);

  localparam int OUT_DEPTH = 5;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DONE_W = PE_IDX_W + 1;
  localparam int COLUMNS = QUEUE_LANES;  // lane l feeds the PEs of column l
  localparam int ROWS = NUM_PE / COLUMNS;
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int ROW_IDX_W = $clog2(ROWS);

  // A queue word with its decode, as the PE takes it.
  typedef struct packed {
    queue_word_t      word;
    logic [LANES-1:0] nonzero;
    logic [1:0]       row_live;
    logic [1:0]       row_multiple;
    logic             fault;
  } lane_entry_t;

  // What a PE drains besides the meta of the grant.
  typedef struct packed {
    logic [DRAIN_LANES-1:0][ACC_W-1:0] values;
    logic [1:0]                        lane_res;
    logic [1:0]                        wrap_res;
    logic                              res_fault;
    logic                              top;
  } pe_drain_t;

  // INPUT STAGE
  logic [COLUMNS-1:0][1:0] stage_row_valid;  // one copy a column
  ring_row_t [COLUMNS-1:0][1:0] stage_row;
  lane_entry_t [QUEUE_LANES-1:0] lane_entry;
  logic [QUEUE_LANES-1:0] stage_lane_valid;
  logic [QUEUE_LANES-1:0][ROW_IDX_W-1:0] stage_lane_row;  // row of the addressed PE, q_pe / 8
  lane_entry_t [QUEUE_LANES-1:0] stage_lane;

  // PE SIDE
  logic [NUM_PE-1:0] pe_q_valid;
  queue_word_t [NUM_PE-1:0] pe_q_word;
  logic [NUM_PE-1:0][LANES-1:0] pe_q_nonzero;
  logic [NUM_PE-1:0][1:0] pe_q_row_live;
  logic [NUM_PE-1:0][1:0] pe_q_row_multiple;
  logic [NUM_PE-1:0] pe_q_fault;
  logic [NUM_PE-1:0] pe_room;
  logic [NUM_PE-1:0] pe_req;
  logic [NUM_PE-1:0] pe_upper;
  logic [NUM_PE-1:0] pe_last;
  logic [NUM_PE-1:0] pe_top;
  logic [NUM_PE-1:0] pe_take;
  logic [NUM_PE-1:0] pe_idle;
  logic [NUM_PE-1:0] pe_drop;
  logic flush;

  // DRAIN ARBITER
  logic [NUM_PE-1:0] tile_done;  // PE already drained the current tile
  logic [NUM_PE-1:0] done_round;  // parity of the rounds each PE has drained
  logic [NUM_PE-1:0] req_q;
  logic [NUM_PE-1:0] last_q;
  logic [NUM_PE-1:0] upper_q;
  logic [NUM_PE-1:0] top_q;
  logic round;  // parity of the current round
  logic [DONE_W-1:0] done_count;
  logic [NUM_PE-1:0] eligible;
  logic [PE_IDX_W-1:0] pick;
  logic [NUM_PE-1:0] pick_hot;  // lowest eligible PE
  logic [NUM_PE-1:0] eligible_below;
  logic pick_last;
  logic pick_upper;
  logic pick_top;
  logic [NUM_PE-1:0] take_hot;  // PE in flight
  logic [NUM_PE-1:0] take_hot_q;  // PE taken in the cycle before
  logic [NUM_PE-1:0] take_pin;  // copy of take_hot for the PE's pin
  logic grant;
  logic grant_tile_last;
  logic take_valid;
  logic [PE_IDX_W-1:0] take_pe;
  logic take_upper;
  logic take_pe_last;
  logic take_tile_last;
  pe_drain_t [NUM_PE-1:0] pe_drain;

  // COLUMN STAGE
  pe_drain_t [COLUMNS-1:0] column_next;
  pe_drain_t [COLUMNS-1:0] column_drain;
  logic column_valid;
  logic [PE_IDX_W-1:0] column_pe;
  logic column_upper;
  logic column_pe_last;
  logic column_tile_last;
  pe_drain_t column_pick;
  drain_beat_t out_beat;

  typedef struct packed {
    logic                any;
    logic [PE_IDX_W-1:0] index;
    logic                last;
    logic                upper;
    logic                top;
  } pick_node_t;

  // SPECULATION
  logic drop_valid_q;
  logic [NUM_PE-1:0] decision_q;  // one copy a PE
  logic [NUM_PE-1:0] drop_q;
  logic decision_wait;  // top round drained, decision not yet in

  // OUTPUT QUEUE
  logic [OUT_COUNT_W-1:0] out_count;

  // IDLE
  logic [COLUMNS-1:0] column_idle;  // every PE of the column idle in the cycle before
  logic stage_busy_q;  // the input stage held work in the cycle before
  logic idle_next;
  logic idle_q;

  assign flush = ctl.flush;

  // INPUT STAGE
  // Rows and queue words are registered before they fan out across the array, and each lane word
  // is decoded once in front of its register rather than in each PE. The network puts the word of
  // PE p only on lane p mod 8, so a lane reaches only the eight PEs of its column.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) stage_lane_valid <= '0;
    else stage_lane_valid <= ring.q_valid;
  end

  // Each column of eight PEs takes the rows from a copy of the row stage of its own, because one
  // register driving all 64 PEs took 2.3 ns across the array. The copies are kept, since synthesis
  // joins registers that are equal from reset on.
  for (genvar c = 0; c < COLUMNS; c++) begin : g_row_stage
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || flush) stage_row_valid[c] <= '0;
      else stage_row_valid[c] <= ring.row_valid;
    end

    // The rows load in every cycle, because row_valid as an enable reached the 3,616 flops late.
    (* keep *)
    always_ff @(posedge clk) stage_row[c] <= ring.row;
  end

  for (genvar l = 0; l < QUEUE_LANES; l++) begin : g_lane
    jnp_pe_decode u_decode (
        .word        (ring.q_word[l]),
        .nonzero     (lane_entry[l].nonzero),
        .row_live    (lane_entry[l].row_live),
        .row_multiple(lane_entry[l].row_multiple),
        .fault       (lane_entry[l].fault)
    );

    assign lane_entry[l].word = ring.q_word[l];

    always_ff @(posedge clk) begin
      if (ring.q_valid[l]) begin
        stage_lane[l]     <= lane_entry[l];
        stage_lane_row[l] <= ring.q_pe[l][PE_IDX_W-1:COLUMN_W];
      end
    end
  end

  // QUEUE WORD ROUTING
  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_q_valid[p]        = 1'b0;
      pe_q_word[p]         = stage_lane[p%COLUMNS].word;
      pe_q_nonzero[p]      = stage_lane[p%COLUMNS].nonzero;
      pe_q_row_live[p]     = stage_lane[p%COLUMNS].row_live;
      pe_q_row_multiple[p] = stage_lane[p%COLUMNS].row_multiple;
      pe_q_fault[p]        = stage_lane[p%COLUMNS].fault;
      if (stage_lane_valid[p%COLUMNS] && stage_lane_row[p%COLUMNS] == ROW_IDX_W'(p / COLUMNS)) begin
        pe_q_valid[p] = 1'b1;
      end
    end
  end

  // PROCESSING ELEMENTS
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    jnp_pe u_pe (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .row_valid      (stage_row_valid[p%COLUMNS]),
        .row            (stage_row[p%COLUMNS]),
        .q_valid        (pe_q_valid[p]),
        .q_word         (pe_q_word[p]),
        .q_nonzero      (pe_q_nonzero[p]),
        .q_row_live     (pe_q_row_live[p]),
        .q_row_multiple (pe_q_row_multiple[p]),
        .q_fault        (pe_q_fault[p]),
        .q_pop          (ring.q_pop[p]),
        .ring_room      (pe_room[p]),
        .drain_req      (pe_req[p]),
        .drain_upper    (pe_upper[p]),
        .drain_last     (pe_last[p]),
        .drain_top      (pe_top[p]),
        .drain_values   (pe_drain[p].values),
        .drain_lane_res (pe_drain[p].lane_res),
        .drain_wrap_res (pe_drain[p].wrap_res),
        .drain_res_fault(pe_drain[p].res_fault),
        .drain_take     (pe_take[p]),
        .decision       (decision_q[p]),
        .drop           (drop_q[p]),
        .idle           (pe_idle[p])
    );

    assign pe_drain[p].top = pe_top[p];
  end

  // RING FLOW CONTROL
  // Registered, so with the input stage a room seen in one cycle sends rows that reach the PEs two
  // cycles later. The PEs keep enough rows free for that loop.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) ring.ring_ok <= 1'b0;
    else ring.ring_ok <= &pe_room;
  end

  // REQUEST FLAGS
  // The pick reads registered copies of the drain flags, so that no path goes from the PEs to
  // the pick and back to the taken PE in one cycle. They hold a valid request only because a PE
  // lowers its request at a take and nowhere else.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_q   <= '0;
      last_q  <= '0;
      upper_q <= '0;
      top_q   <= '0;
    end else begin
      req_q   <= pe_req;
      last_q  <= pe_last;
      upper_q <= pe_upper;
      top_q   <= pe_top;
    end
  end

  // DRAIN GRANT
  // A taken PE shows its next beat in the cycle after the take and its flags one cycle later, so
  // it is masked while it is in flight and for one cycle after. Every PE drains once a round, so a
  // high-first tile drains in two rounds, the top pass and then the rest, and each round ends with
  // tile_last.
  // The pick is kept one-hot beside its index, and the PE in flight takes its beat from take_hot.
  // The index and the flags of the picked PE come from a tree of 2:1 steps, and the one-hot pick
  // from a prefix OR in six levels, because the priority loop and the per-bit reductions were
  // built as long chains that missed the clock in the timing of the whole block.
  // A PE has drained the round when its own parity differs from the round's. The last grant of a
  // round flips the round bit and the parity of the last PE, rather than clearing 64 flags behind
  // the late grant.
  assign tile_done = done_round ^ {NUM_PE{round}};
  assign eligible = req_q & ~tile_done & ~take_hot & ~take_hot_q;
  assign eligible_below = NUM_PE'(prefix_or(PREFIX_W'(eligible))) << 1;
  assign pick_hot = eligible & ~eligible_below;

  always_comb begin
    pick_node_t node[NUM_PE];
    for (int p = 0; p < NUM_PE; p++) begin
      node[p] = '{
          any: eligible[p],
          index: PE_IDX_W'(p),
          last: last_q[p],
          upper: upper_q[p],
          top: top_q[p]
      };
    end
    for (int level = 0; level < PE_IDX_W; level++) begin
      for (int i = 0; i < (NUM_PE >> (level + 1)); i++) begin
        logic any;
        any = node[2*i].any || node[2*i+1].any;
        node[i] = node[2*i].any ? node[2*i] : node[2*i+1];
        node[i].any = any;
      end
    end
    pick       = node[0].index;
    pick_last  = node[0].last;
    pick_upper = node[0].upper;
    pick_top   = node[0].top;
  end

  assign grant = eligible != '0 && !decision_wait &&
      OUT_COUNT_W'(out_count) + OUT_COUNT_W'(take_valid) + OUT_COUNT_W'(column_valid) <
      OUT_COUNT_W'(OUT_DEPTH);

  // With one PE left in the round only that PE can be eligible, so the end of the round is known
  // without the pick.
  assign grant_tile_last = done_count == DONE_W'(NUM_PE - 1) && (eligible & last_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      take_valid <= 1'b0;
      take_hot   <= '0;
      take_hot_q <= '0;
      done_round <= '0;
      round      <= 1'b0;
      done_count <= '0;
    end else begin
      take_valid <= grant;
      take_hot   <= grant ? pick_hot : '0;
      take_hot_q <= take_hot;
      if (grant) done_round <= done_round ^ (pick_hot & last_q);
      if (grant && grant_tile_last) begin
        round      <= !round;
        done_count <= '0;
      end else if (grant && pick_last) begin
        done_count <= done_count + 1'b1;
      end
    end
  end

  // The PE's pin has a copy of the take of its own, which lies beside the PE, while take_hot
  // stays beside the pick and the column selects.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) take_pin <= '0;
    else take_pin <= grant ? pick_hot : '0;
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      take_pe        <= pick;
      take_upper     <= pick_upper;
      take_pe_last   <= pick_last;
      take_tile_last <= grant_tile_last;
    end
  end

  // DRAIN SELECT
  // The beat is selected in two registered steps so that no path converges from all 64 PEs in
  // one cycle. In the cycle after the grant each column of eight PEs (PE p in column p mod 8)
  // gives the values of its taken PE by AND-OR with take_hot, and in the next cycle the column of
  // the taken PE is picked.
  assign pe_take = take_pin;

  always_comb begin
    for (int c = 0; c < COLUMNS; c++) begin
      column_next[c] = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (take_hot[r*COLUMNS+c]) column_next[c] |= pe_drain[r*COLUMNS+c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) column_valid <= 1'b0;
    else column_valid <= take_valid;
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      column_drain     <= column_next;
      column_pe        <= take_pe;
      column_upper     <= take_upper;
      column_pe_last   <= take_pe_last;
      column_tile_last <= take_tile_last;
    end
  end

  // OUTPUT BEAT
  assign column_pick = column_drain[column_pe[COLUMN_W-1:0]];

  always_comb begin
    out_beat           = '0;
    out_beat.pe        = column_pe;
    out_beat.upper     = column_upper;
    out_beat.values    = column_pick.values;
    out_beat.pe_last   = column_pe_last;
    out_beat.top_pass  = column_pick.top;
    out_beat.tile_last = column_tile_last;
    if (column_pe_last) begin
      out_beat.lane_res  = column_pick.lane_res;
      out_beat.wrap_res  = column_pick.wrap_res;
      out_beat.res_fault = column_pick.res_fault;
    end
  end

  // The grant counts the beats of both select stages against the free entries, so the queue never
  // refuses a beat.
  jnp_fifo #(
      .WIDTH($bits(drain_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (column_valid),
      .in_ready (),
      .in_data  (out_beat),
      .out_valid(drain.valid),
      .out_ready(drain.ready),
      .out_data (drain.beat),
      .count    (out_count)
  );

  // SPECULATION
  // The lower round of a high-first tile is held until the decision arrives, because the end of
  // the tile frees the magnitude sums and the bias window that the decision reads. The
  // accumulator unit decides on every high-first tile, so the hold always ends.
  //
  // A tile whose groups all drop is cut short by the sequencer, so a group that holds no output
  // and keeps its lower passes would see a broken stream. Every group of such a tile is dropped
  // here, and each drains the sums it has reached.
  //
  // The decision is registered at the array's input, each PE's copy beside it, because it reaches
  // all 64 PEs. The hold of the lower round reads the registered decision too, so the PEs and the
  // drain see it in the same cycle, as if the accumulator unit had sent it a cycle later.
  assign pe_drop = spec.drop | {NUM_PE{spec.tile_dropped}};

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) decision_q <= '0;
    else decision_q <= {NUM_PE{spec.drop_valid}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) drop_valid_q <= 1'b0;
    else drop_valid_q <= spec.drop_valid;
  end

  always_ff @(posedge clk) drop_q <= pe_drop;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) decision_wait <= 1'b0;
    else if (drop_valid_q) decision_wait <= 1'b0;
    else if (grant && grant_tile_last) decision_wait <= pick_top;
  end

  // IDLE
  // The PEs of each column are ANDed into a register beside the column, and the flag is a register
  // behind those, so it lags the PEs by two cycles and the rest of the array by one. It is never
  // high while work is in the array. A PE that was idle two cycles before can only hold work if
  // the input stage held some in the cycle before, which stage_busy_q keeps, and the stage and the
  // queues of the cycle before are checked directly. A PE holding a drain request is never idle,
  // but its request flop stays set for a cycle after its last take, so the flops count as work.
  always_ff @(posedge clk) begin
    for (int c = 0; c < COLUMNS; c++) begin
      column_idle[c] <= 1'b1;
      for (int r = 0; r < ROWS; r++) begin
        if (rst_n && (!pe_idle[r*COLUMNS+c] || req_q[r*COLUMNS+c])) column_idle[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stage_busy_q <= 1'b0;
    else stage_busy_q <= stage_row_valid != '0 || stage_lane_valid != '0;
  end

  assign idle_next = &column_idle && !stage_busy_q && stage_row_valid == '0 &&
      stage_lane_valid == '0 && ring.row_valid == '0 && ring.q_valid == '0 && !take_valid &&
      !column_valid && out_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) idle_q <= 1'b1;
    else idle_q <= idle_next;
  end

  assign ctl.pe_idle = idle_q;

endmodule
