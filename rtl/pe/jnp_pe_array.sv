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

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DONE_W = PE_IDX_W + 1;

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
  logic [NUM_PE-1:0][DRAIN_LANES-1:0][ACC_W-1:0] pe_values;
  logic [NUM_PE-1:0][1:0] pe_lane_res;
  logic [NUM_PE-1:0][1:0] pe_wrap_res;
  logic [NUM_PE-1:0] pe_res_fault;
  logic [NUM_PE-1:0] pe_take;
  logic [NUM_PE-1:0] pe_idle;
  logic [NUM_PE-1:0] pe_drop;
  logic spec_decision;
  logic flush;

  // DRAIN ARBITER
  logic [NUM_PE-1:0] tile_done;  // PE already drained the current tile
  logic [NUM_PE-1:0] done_round;  // parity of the rounds each PE has drained
  logic round;  // parity of the current round
  logic [DONE_W-1:0] done_count;
  logic [NUM_PE-1:0] eligible;
  logic [PE_IDX_W-1:0] pick;
  logic [NUM_PE-1:0] pick_hot;  // lowest eligible PE
  logic [NUM_PE-1:0] eligible_below;
  logic pick_last;
  logic pick_upper;
  logic pick_top;
  logic pick_drop;
  logic [NUM_PE-1:0] take_hot;  // PE in flight
  logic grant;
  logic grant_tile_last;
  logic take_valid;
  logic [PE_IDX_W-1:0] take_pe;
  logic take_upper;
  logic take_pe_last;
  logic take_tile_last;
  drain_beat_t take_beat;

  typedef struct packed {
    logic                any;
    logic [PE_IDX_W-1:0] index;
    logic                last;
    logic                upper;
    logic                top;
    logic                drop;
  } pick_node_t;

  // SPECULATION
  logic decision_wait;  // top round drained, decision not yet in
  logic lower_round;  // lower round of a decided tile
  logic [NUM_PE-1:0] lower_drop;
  logic take_zero;  // beat of a dropped group drains as zeros

  // OUTPUT QUEUE
  logic [OUT_COUNT_W-1:0] out_count;

  // QUEUE WORD DECODE
  logic [QUEUE_LANES-1:0][LANES-1:0] lane_nonzero;
  logic [QUEUE_LANES-1:0][1:0] lane_row_live;
  logic [QUEUE_LANES-1:0][1:0] lane_row_multiple;
  logic [QUEUE_LANES-1:0] lane_fault;

  assign flush = ctl.flush;

  // QUEUE WORD DECODE
  // Each lane word is decoded once here rather than in each of the 64 PEs it may reach. In every
  // PE the decoded word meets its head register in the cycle it arrives, and behind the lane select
  // of the routing the PE's own decode missed the clock in the timing of the whole block.
  for (genvar l = 0; l < QUEUE_LANES; l++) begin : g_decode
    jnp_pe_decode u_decode (
        .word        (ring.q_word[l]),
        .nonzero     (lane_nonzero[l]),
        .row_live    (lane_row_live[l]),
        .row_multiple(lane_row_multiple[l]),
        .fault       (lane_fault[l])
    );
  end

  // QUEUE WORD ROUTING
  always_comb begin
    for (int p = 0; p < NUM_PE; p++) begin
      pe_q_valid[p]        = 1'b0;
      pe_q_word[p]         = ring.q_word[0];
      pe_q_nonzero[p]      = lane_nonzero[0];
      pe_q_row_live[p]     = lane_row_live[0];
      pe_q_row_multiple[p] = lane_row_multiple[0];
      pe_q_fault[p]        = lane_fault[0];
      for (int l = 0; l < QUEUE_LANES; l++) begin
        if (ring.q_valid[l] && ring.q_pe[l] == PE_IDX_W'(p)) begin
          pe_q_valid[p]        = 1'b1;
          pe_q_word[p]         = ring.q_word[l];
          pe_q_nonzero[p]      = lane_nonzero[l];
          pe_q_row_live[p]     = lane_row_live[l];
          pe_q_row_multiple[p] = lane_row_multiple[l];
          pe_q_fault[p]        = lane_fault[l];
        end
      end
    end
  end

  // PROCESSING ELEMENTS
  for (genvar p = 0; p < NUM_PE; p++) begin : g_pe
    jnp_pe u_pe (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .row_valid      (ring.row_valid),
        .row            (ring.row),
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
        .drain_values   (pe_values[p]),
        .drain_lane_res (pe_lane_res[p]),
        .drain_wrap_res (pe_wrap_res[p]),
        .drain_res_fault(pe_res_fault[p]),
        .drain_take     (pe_take[p]),
        .decision       (spec_decision),
        .drop           (pe_drop[p]),
        .idle           (pe_idle[p])
    );
  end

  // RING FLOW CONTROL
  // Registered, so rows sent while ring_ok is high must fit in the four rows every ring kept free.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) ring.ring_ok <= 1'b0;
    else ring.ring_ok <= &pe_room;
  end

  // DRAIN GRANT
  // The PE in flight is masked for one cycle because it advances its beat only when taken. Every
  // PE drains once a round, so a high-first tile drains in two rounds, the top pass and then the
  // rest, and each round ends with tile_last.
  // The pick is kept one-hot beside its index, and the PE in flight takes its beat from take_hot.
  // The index and the flags of the picked PE come from a tree of 2:1 steps, and the one-hot pick
  // from a prefix OR in six levels, because the priority loop and the per-bit reductions were
  // built as long chains that missed the clock in the timing of the whole block.
  // A PE has drained the round when its own parity differs from the round's. The last grant of a
  // round flips the round bit and the parity of the last PE, rather than clearing 64 flags behind
  // the late grant.
  assign tile_done = done_round ^ {NUM_PE{round}};
  assign eligible = pe_req & ~tile_done & ~take_hot;
  assign eligible_below = NUM_PE'(prefix_or(PREFIX_W'(eligible))) << 1;
  assign pick_hot = eligible & ~eligible_below;

  always_comb begin
    pick_node_t node[NUM_PE];
    for (int p = 0; p < NUM_PE; p++) begin
      node[p] = '{
          any: eligible[p],
          index: PE_IDX_W'(p),
          last: pe_last[p],
          upper: pe_upper[p],
          top: pe_top[p],
          drop: lower_drop[p]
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
    pick_drop  = node[0].drop;
  end

  assign grant = eligible != '0 && !decision_wait &&
      OUT_COUNT_W'(out_count) + OUT_COUNT_W'(take_valid) < OUT_COUNT_W'(OUT_DEPTH);

  // With one PE left in the round only that PE can be eligible, so the end of the round is known
  // without the pick.
  assign grant_tile_last = done_count == DONE_W'(NUM_PE - 1) && (eligible & pe_last) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      take_valid <= 1'b0;
      take_hot   <= '0;
      done_round <= '0;
      round      <= 1'b0;
      done_count <= '0;
    end else begin
      take_valid <= grant;
      take_hot   <= grant ? pick_hot : '0;
      if (grant) done_round <= done_round ^ (pick_hot & pe_last);
      if (grant && grant_tile_last) begin
        round      <= !round;
        done_count <= '0;
      end else if (grant && pick_last) begin
        done_count <= done_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      take_pe        <= pick;
      take_upper     <= pick_upper;
      take_pe_last   <= pick_last;
      take_tile_last <= grant_tile_last;
      take_zero      <= lower_round && pick_drop;
    end
  end

  // DRAIN CAPTURE
  always_comb begin
    pe_take             = take_hot;
    take_beat           = '0;
    take_beat.pe        = take_pe;
    take_beat.upper     = take_upper;
    take_beat.values    = pe_values[take_pe];
    take_beat.pe_last   = take_pe_last;
    take_beat.top_pass  = pe_top[take_pe];
    take_beat.tile_last = take_tile_last;
    if (take_pe_last) begin
      take_beat.lane_res  = pe_lane_res[take_pe];
      take_beat.wrap_res  = pe_wrap_res[take_pe];
      take_beat.res_fault = pe_res_fault[take_pe];
    end
    if (take_zero) begin
      take_beat.values    = '0;
      take_beat.lane_res  = '0;
      take_beat.wrap_res  = '0;
      take_beat.res_fault = 1'b0;
    end
  end

  // The grant is issued against the free entries, so the queue never refuses a beat.
  jnp_fifo #(
      .WIDTH($bits(drain_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (take_valid),
      .in_ready (),
      .in_data  (take_beat),
      .out_valid(drain.valid),
      .out_ready(drain.ready),
      .out_data (drain.beat),
      .count    (out_count)
  );

  // SPECULATION
  // The lower round of a high-first tile is held until the decision arrives, because a PE may
  // have finished the lower passes of a dropped group before it learns of the drop. The accumulator
  // unit decides on every high-first tile, so the hold always ends.
  //
  // A tile whose groups all drop is cut short by the sequencer, so a group that holds no output
  // and keeps its lower passes would see a broken stream. Every group of such a tile is dropped
  // here. Its zeros leave the combine and the residue sums consistent.
  assign spec_decision = spec.drop_valid;
  assign pe_drop = spec.drop | {NUM_PE{spec.tile_dropped}};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      decision_wait <= 1'b0;
      lower_round   <= 1'b0;
    end else if (spec.drop_valid) begin
      decision_wait <= 1'b0;
      lower_round   <= 1'b1;
    end else if (grant && grant_tile_last) begin
      decision_wait <= pick_top;
      lower_round   <= 1'b0;
    end
  end

  // The drop flags are read only in a lower round, so the end of a round leaves them as they are
  // and the grant does not fan out to them.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) lower_drop <= '0;
    else if (spec.drop_valid) lower_drop <= pe_drop;
  end

  // IDLE
  assign ctl.pe_idle = &pe_idle && !take_valid && out_count == '0;

endmodule
