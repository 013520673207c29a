// Flush-to-idle bounds of the feed units and the monitor against free neighbours for the proof.
module jnp_drain_formal
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
#(
    parameter string UNIT = "monitor"  // seq, act, wgt, upper, recoder, dist or monitor
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic [1:0] valid,  // offers from the unit upstream
    input logic [1:0] ready   // readies from the network or the scratchpad
);

  localparam int RUN_W = 6;
  localparam int SEQ_LIMIT = 39;  // a read still waiting for its bank, then its answer
  localparam int SEQ_OUT_LIMIT = 1;  // no word offered to the recoders
  localparam int RECODER_LIMIT = 7;  // no slice word offered to the network
  localparam int DIST_LIMIT = 16;
  localparam int MONITOR_LIMIT = 2;

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  m_reset :
  assume property (@(posedge clk) started || !rst_n);

  // FLUSH
  // The command processor starts no layer while it flushes.
  logic [RUN_W-1:0] flush_run;  // cycles since flush rose, saturating

  always_ff @(posedge clk) begin
    if (!rst_n || !flush) flush_run <= '0;
    else if (flush_run != '1) flush_run <= flush_run + 1'b1;
  end

  m_no_start :
  assume property (@(posedge clk) !flush || !start);

  // The wrapper drives every interface signal that an assumption or the scratchpad model reads
  // from its own inputs. The front end reads an undriven interface variable as a free value for
  // each use, which would let the unit and the assumption see different values.
  jnp_ctl_if ctl ();

  assign ctl.flush = flush;
  assign ctl.start = start;

  if (UNIT == "seq") begin : g_seq
    jnp_stats_if stats ();
    jnp_choice_if choice ();
    jnp_spad_if spad_row ();
    jnp_spad_if spad_word ();
    jnp_word_if row_out ();
    jnp_word_if word_out ();
    jnp_tile_if tile ();
    jnp_spec_if spec ();

    jnp_seq u_seq (
        .clk      (clk),
        .rst_n    (rst_n),
        .ctl      (ctl.seq),
        .stats    (stats.seq),
        .choice   (choice.seq),
        .spad_row (spad_row.client),
        .spad_word(spad_word.client),
        .row_out  (row_out.src),
        .word_out (word_out.src),
        .tile     (tile.seq),
        .spec     (spec.seq)
    );

    // The scratchpad answers every accepted read exactly SPAD_RD_LATENCY cycles later.
    assign spad_row.req_ready  = ready[0];
    assign spad_word.req_ready = ready[1];

    logic [SPAD_RD_LATENCY-1:0] row_pipe;
    logic [SPAD_RD_LATENCY-1:0] word_pipe;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_pipe  <= '0;
        word_pipe <= '0;
      end else begin
        row_pipe  <= {row_pipe[SPAD_RD_LATENCY-2:0], spad_row.req_valid && spad_row.req_ready};
        word_pipe <= {word_pipe[SPAD_RD_LATENCY-2:0], spad_word.req_valid && spad_word.req_ready};
      end
    end

    assign spad_row.rsp_valid  = row_pipe[SPAD_RD_LATENCY-1];
    assign spad_word.rsp_valid = word_pipe[SPAD_RD_LATENCY-1];

    // A waiting read is taken within the client wait of 32 cycles that jnp_spad_arb.client
    // proves. The fetch units keep a read offered across a flush until it is taken.
    logic [5:0] row_wait;
    logic [5:0] word_wait;

    always_ff @(posedge clk) begin
      if (!rst_n || !spad_row.req_valid || spad_row.req_ready) row_wait <= '0;
      else row_wait <= row_wait + 1'b1;
      if (!rst_n || !spad_word.req_valid || spad_word.req_ready) word_wait <= '0;
      else word_wait <= word_wait + 1'b1;
    end

    m_row_wait :
    assume property (@(posedge clk) row_wait < 6'd31 || spad_row.req_ready);
    m_word_wait :
    assume property (@(posedge clk) word_wait < 6'd31 || spad_word.req_ready);

    a_seq_out :
    assert property (@(posedge clk) !rst_n || !flush || flush_run < RUN_W'(SEQ_OUT_LIMIT) ||
                     !row_out.valid && !word_out.valid);
    a_seq_drain :
    assert property (@(posedge clk) !rst_n || !flush || flush_run < RUN_W'(SEQ_LIMIT) ||
                     ctl.seq_idle);
  end

  if (UNIT == "act") begin : g_act
    wire layer_t free_cfg;
    wire feed_plan_t free_plan;
    wire free_tile_valid;
    wire tile_rec_t free_tile;
    wire free_item_ready;
    wire free_odd_ready;
    wire free_cut;
    wire [UNIT_W-1:0] free_cut_target;
    wire free_decided;
    wire free_dropped;
    logic item_valid;
    logic odd_valid;
    logic idle;
    logic drained;  // reset or flush in the previous cycle

    jnp_seq_act u_act (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .cfg       (free_cfg),
        .plan      (free_plan),
        .tile_valid(free_tile_valid),
        .tile_pop  (),
        .tile      (free_tile),
        .item_valid(item_valid),
        .item_ready(free_item_ready),
        .item      (),
        .odd_valid (odd_valid),
        .odd_ready (free_odd_ready),
        .odd       (),
        .cut       (free_cut),
        .cut_target(free_cut_target),
        .unit      (),
        .decided   (free_decided),
        .dropped   (free_dropped),
        .waiting   (),
        .idle      (idle)
    );

    always_ff @(posedge clk) drained <= !rst_n || flush;

    a_act_drain :
    assert property (@(posedge clk) !rst_n || !drained || idle && !item_valid && !odd_valid);
  end

  // The upper walker is the same module with UPPER set, so it has a task of its own.
  if (UNIT == "wgt" || UNIT == "upper") begin : g_wgt
    wire layer_t free_cfg;
    wire feed_plan_t free_plan;
    wire free_tile_valid;
    wire tile_rec_t free_tile;
    wire free_item_ready;
    wire free_cut;
    wire [UNIT_W-1:0] free_cut_target;
    wire free_decided;
    wire free_dropped;
    logic item_valid;
    logic idle;
    logic drained;  // reset or flush in the previous cycle

    jnp_seq_wgt #(
        .UPPER(UNIT == "upper")
    ) u_wgt (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .cfg       (free_cfg),
        .plan      (free_plan),
        .tile_valid(free_tile_valid),
        .tile_pop  (),
        .tile      (free_tile),
        .item_valid(item_valid),
        .item_ready(free_item_ready),
        .item      (),
        .cut       (free_cut),
        .cut_target(free_cut_target),
        .unit      (),
        .decided   (free_decided),
        .dropped   (free_dropped),
        .waiting   (),
        .idle      (idle)
    );

    always_ff @(posedge clk) drained <= !rst_n || flush;

    a_wgt_drain :
    assert property (@(posedge clk) !rst_n || !drained || idle && !item_valid);
  end

  if (UNIT == "recoder") begin : g_recoder
    jnp_word_if word_in ();
    jnp_slice_if slice_out ();

    assign word_in.valid   = valid[0];
    assign slice_out.ready = ready[0];

    jnp_recoder u_recoder (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (word_in.dst),
        .out  (slice_out.src)
    );

    // The sequencer offers no word after the first flush cycle, and the network takes every
    // slice word while it flushes.
    m_seq_quiet :
    assume property (@(posedge clk) !flush || flush_run < RUN_W'(SEQ_OUT_LIMIT) || !word_in.valid);
    m_net_ready :
    assume property (@(posedge clk) !flush || slice_out.ready);

    a_recoder_drain :
    assert property (@(posedge clk) !rst_n || !flush || flush_run < RUN_W'(RECODER_LIMIT) ||
                     !slice_out.valid);
  end

  if (UNIT == "dist") begin : g_dist
    jnp_stats_if stats ();
    jnp_slice_if row_in ();
    jnp_slice_if word_in ();
    jnp_ring_if ring ();
    jnp_mag_if mag ();

    assign row_in.valid  = valid[0];
    assign word_in.valid = valid[1];

    jnp_dist u_dist (
        .clk    (clk),
        .rst_n  (rst_n),
        .ctl    (ctl.net),
        .stats  (stats.net),
        .row_in (row_in.dst),
        .word_in(word_in.dst),
        .ring   (ring.net),
        .mag    (mag.net)
    );

    // Both recoders offer no slice word from cycle RECODER_LIMIT of a flush on.
    m_recoder_quiet :
    assume property (@(posedge clk) !flush || flush_run < RUN_W'(RECODER_LIMIT) || valid == 2'b00);

    a_dist_drain :
    assert property (@(posedge clk) !rst_n || !flush || flush_run < RUN_W'(DIST_LIMIT) ||
                     ctl.dist_idle);
  end

  if (UNIT == "monitor") begin : g_monitor
    jnp_csr_if csr ();
    jnp_slice_if row_mon ();
    jnp_slice_if word_mon ();
    jnp_choice_if choice ();
    jnp_stats_if stats ();

    jnp_monitor u_monitor (
        .clk     (clk),
        .rst_n   (rst_n),
        .ctl     (ctl.monitor),
        .csr     (csr.monitor),
        .row_mon (row_mon.mon),
        .word_mon(word_mon.mon),
        .choice  (choice.monitor),
        .stats   (stats.monitor)
    );

    a_monitor_drain :
    assert property (@(posedge clk) !rst_n || !flush || flush_run < RUN_W'(MONITOR_LIMIT) ||
                     ctl.monitor_idle);
  end

endmodule
